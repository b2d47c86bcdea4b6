dv/egress/sdr_egress_tb_pkg.sv
dv/egress/sdr_egress_tb.sv
