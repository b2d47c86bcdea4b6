dv/cnt/sdr_cnt_tb.sv
