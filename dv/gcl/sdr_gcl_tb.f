dv/gcl/sdr_gcl_tb.sv
