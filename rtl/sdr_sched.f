rtl/sdr_pkg.sv
rtl/sdr_fifo.sv
rtl/sdr_rr_arb.sv
rtl/sdr_sched_txtime.sv
rtl/sdr_sched_cbs.sv
rtl/sdr_sched_guard.sv
rtl/sdr_sched_window.sv
rtl/sdr_sched_port.sv
rtl/sdr_sched.sv
