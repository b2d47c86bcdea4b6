rtl/sdr_pkg.sv
rtl/sdr_fifo.sv
rtl/sdr_rr_arb.sv
rtl/sdr_ram_sp.sv
rtl/sdr_ram_1r1w.sv
rtl/macros/sdr_fakeram.sv
rtl/sdr_buf_adm.sv
rtl/sdr_buf_queue.sv
rtl/sdr_buf_ref.sv
rtl/sdr_buf_qfree.sv
rtl/sdr_buf_qm.sv
rtl/sdr_buf_port.sv
rtl/sdr_buf_alloc.sv
rtl/sdr_buf_rd.sv
rtl/sdr_buf.sv
