dv/buf/sdr_buf_tb_if.sv
dv/buf/sdr_buf_tb_pkg.sv
dv/buf/sdr_buf_tb_model.sv
dv/buf/sdr_buf_tb_env.sv
dv/buf/sdr_buf_tb_tests.sv
dv/buf/sdr_buf_tb.sv
