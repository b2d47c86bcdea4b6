+incdir+dv/gcl
dv/gcl/sdr_gcl_tb_pkg.sv
dv/gcl/sdr_gcl_tb.sv
