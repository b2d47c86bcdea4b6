dv/sched/sdr_sched_tb_pkg.sv
dv/sched/sdr_sched_tb.sv
