rtl/sdr_pkg.sv
rtl/sdr_ram_sp.sv
rtl/sdr_gate_cc.sv
