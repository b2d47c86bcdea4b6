+incdir+dv/tb
dv/tb/sdr_tb_if.sv
dv/frer/sdr_frer_tb_pkg.sv
dv/tb/sdr_tb_pkg.sv
dv/tb/sdr_tb_top.sv
dv/tb/sdr_tb_gate_probe.sv
dv/tb/sdr_tb_release_probe.sv
dv/tb/sdr_tb_commit_probe.sv
