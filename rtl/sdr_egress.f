rtl/sdr_pkg.sv
rtl/sdr_fifo.sv
rtl/sdr_rr_arb.sv
rtl/sdr_egress_pkg.sv
rtl/sdr_egress_edit.sv
rtl/sdr_egress_ctx.sv
rtl/sdr_egress.sv
