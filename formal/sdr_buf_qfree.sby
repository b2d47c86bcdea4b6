# =============================================================================
# sdr_buf_qfree.sby : free queue entries are handed out once and conserved
# =============================================================================

[tasks]
entries4

[options]
mode prove
timeout 2400

[engines]
abc pdr

[script]
# the cache sizes the entry space from the package, so the copy here is cut
# down
! sed -i -e 's/SDR_NUM_QENTRIES = 8192;/SDR_NUM_QENTRIES = 4;/' -e 's/SDR_QENTRY_W = 13;/SDR_QENTRY_W = 2;/' sdr_pkg.sv
read_slang -DSYNTHESIS sdr_pkg.sv sdr_fifo.sv sdr_ram_sp.sv sdr_buf_qfree.sv sdr_buf_qfree_fv.sv --top sdr_buf_qfree_fv
prep -top sdr_buf_qfree_fv

[files]
../rtl/sdr_pkg.sv
../rtl/sdr_fifo.sv
../rtl/sdr_ram_sp.sv
../rtl/sdr_buf_qfree.sv
sdr_buf_qfree_fv.sv
