dv/regs/sdr_regs_tb.sv
