dv/frer/sdr_frer_tb_pkg.sv
dv/frer/sdr_frer_tb.sv
