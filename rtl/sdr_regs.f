rtl/sdr_pkg.sv
rtl/sdr_fifo.sv
rtl/sdr_fifo_ram.sv
rtl/sdr_rr_arb.sv
rtl/sdr_ram_sp.sv
rtl/sdr_ram_1r1w.sv
rtl/macros/sdr_fakeram.sv
rtl/sdr_regs_axil.sv
rtl/sdr_regs_cnt_bank.sv
rtl/sdr_regs_cnt.sv
rtl/sdr_regs_commit.sv
rtl/sdr_regs_file.sv
rtl/sdr_regs_ts.sv
rtl/sdr_regs.sv
