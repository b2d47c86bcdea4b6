# =============================================================================
# sdr_buf_queue.sby : frame order and entry use of the queue manager
# =============================================================================

[tasks]
entries3

[options]
mode prove
timeout 2400

[engines]
abc pdr

[script]
# the queue manager sizes its entries and cells from the package, so the copy
# here is cut down
! sed -i -e 's/SDR_NUM_CELLS = 8192;/SDR_NUM_CELLS = 3;/' -e 's/SDR_CELL_W = 13;/SDR_CELL_W = 2;/' -e 's/SDR_CELL_CNT_W = 14;/SDR_CELL_CNT_W = 3;/' -e 's/SDR_NUM_QENTRIES = 8192;/SDR_NUM_QENTRIES = 3;/' -e 's/SDR_QENTRY_W = 13;/SDR_QENTRY_W = 2;/' sdr_pkg.sv
read_slang -DSYNTHESIS sdr_pkg.sv sdr_fifo.sv sdr_ram_sp.sv sdr_ram_1r1w.sv sdr_buf_qfree_stub.sv sdr_buf_queue.sv sdr_buf_queue_fv.sv --top sdr_buf_queue_fv
hierarchy -top sdr_buf_queue_fv
flatten
# the outputs of the free-entry cache become free inputs
setundef -undriven -anyseq
prep -top sdr_buf_queue_fv
# drop the RAM columns and FIFO words that no property reads
memory_map
opt -full
simplemap
opt_clean -purge

[files]
../rtl/sdr_pkg.sv
../rtl/sdr_fifo.sv
../rtl/sdr_ram_sp.sv
../rtl/sdr_ram_1r1w.sv
../rtl/sdr_buf_queue.sv
sdr_buf_qfree_stub.sv
sdr_buf_queue_fv.sv
