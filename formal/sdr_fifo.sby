# =============================================================================
# sdr_fifo.sby : order, loss, duplication and drain proof of sdr_fifo
# =============================================================================

[tasks]
depth4
depth3

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
depth4: read_slang -DSYNTHESIS -G DEPTH=4 sdr_fifo.sv sdr_fifo_fv.sv --top sdr_fifo_fv
depth3: read_slang -DSYNTHESIS -G DEPTH=3 sdr_fifo.sv sdr_fifo_fv.sv --top sdr_fifo_fv
prep -top sdr_fifo_fv

[files]
../rtl/sdr_fifo.sv
sdr_fifo_fv.sv
