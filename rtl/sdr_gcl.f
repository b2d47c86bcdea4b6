rtl/sdr_pkg.sv
rtl/sdr_gcl_pkg.sv
rtl/sdr_ram_sp.sv
rtl/sdr_ram_1r1w.sv
rtl/sdr_fifo_ram.sv
rtl/macros/sdr_fakeram.sv
rtl/sdr_gate_cc.sv
rtl/sdr_gcl_due.sv
rtl/sdr_gcl_walk.sv
rtl/sdr_gcl_close.sv
rtl/sdr_gcl_seek.sv
rtl/sdr_gcl_list.sv
rtl/sdr_gcl_window.sv
rtl/sdr_gcl_host.sv
rtl/sdr_gcl_change.sv
rtl/sdr_gcl_gate.sv
rtl/sdr_gcl_hold.sv
rtl/sdr_gcl_port.sv
rtl/sdr_gcl.sv
