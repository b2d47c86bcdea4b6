# =============================================================================
# sdr_buf_ref.sby : multicast frames are released once, after the last copy
# =============================================================================

[tasks]
once
bound

[options]
mode prove
timeout 2400

[engines]
abc pdr

[script]
# the count RAM is sized from the package, so the copy here is cut down
! sed -i -e 's/SDR_NUM_CELLS = 8192;/SDR_NUM_CELLS = 2;/' -e 's/SDR_CELL_W = 13;/SDR_CELL_W = 1;/' -e 's/SDR_CELL_CNT_W = 14;/SDR_CELL_CNT_W = 2;/' sdr_pkg.sv
once: read_slang -DSYNTHESIS -G DONE_DEPTH=1 -G REL_DEPTH=2 -G MAX_COPIES=3 sdr_pkg.sv sdr_fifo.sv sdr_ram_sp.sv sdr_buf_ref.sv sdr_buf_ref_fv.sv --top sdr_buf_ref_fv
bound: read_slang -DSYNTHESIS -DFV_BOUND -G DONE_DEPTH=1 -G REL_DEPTH=2 -G MAX_COPIES=3 sdr_pkg.sv sdr_fifo.sv sdr_ram_sp.sv sdr_buf_ref.sv sdr_buf_ref_fv.sv --top sdr_buf_ref_fv
prep -top sdr_buf_ref_fv
# drop the FIFO fields that no property reads
memory_map
opt -full
simplemap
opt_clean -purge

[files]
../rtl/sdr_pkg.sv
../rtl/sdr_fifo.sv
../rtl/sdr_ram_sp.sv
../rtl/sdr_buf_ref.sv
sdr_buf_ref_fv.sv
