# =============================================================================
# sdr_buf_alloc.sby : exclusive ownership and conservation of cells
# =============================================================================

[tasks]
cells3

[options]
mode prove
timeout 2400

[engines]
abc pdr

[script]
# sdr_buf_alloc sizes its pool from the package, so the copy here is cut down
! sed -i -e 's/SDR_NUM_CELLS = 8192;/SDR_NUM_CELLS = 3;/' -e 's/SDR_CELL_W = 13;/SDR_CELL_W = 2;/' -e 's/SDR_CELL_CNT_W = 14;/SDR_CELL_CNT_W = 2;/' sdr_pkg.sv
read_slang -DSYNTHESIS sdr_pkg.sv sdr_fifo.sv sdr_ram_sp.sv sdr_buf_alloc.sv sdr_buf_alloc_fv.sv --top sdr_buf_alloc_fv
prep -top sdr_buf_alloc_fv

[files]
../rtl/sdr_pkg.sv
../rtl/sdr_fifo.sv
../rtl/sdr_ram_sp.sv
../rtl/sdr_buf_alloc.sv
sdr_buf_alloc_fv.sv
