rtl/sdr_pkg.sv
rtl/sdr_fifo.sv
rtl/sdr_rr_arb.sv
rtl/sdr_ram_sp.sv
rtl/macros/sdr_fakeram.sv
rtl/sdr_egress_pkg.sv
rtl/sdr_egress_edit.sv
rtl/sdr_egress_bank.sv
rtl/sdr_egress_ctx.sv
rtl/sdr_egress.sv
