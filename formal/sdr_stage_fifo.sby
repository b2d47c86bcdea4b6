# =============================================================================
# sdr_stage_fifo.sby : order and drop proof of sdr_stage_fifo
# =============================================================================

[tasks]
depth3
depth4

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
depth3: read_slang -DSYNTHESIS -G DEPTH=3 sdr_pkg.sv sdr_ram_1r1w.sv sdr_stage_fifo.sv sdr_stage_fifo_fv.sv --top sdr_stage_fifo_fv
depth4: read_slang -DSYNTHESIS -G DEPTH=4 sdr_pkg.sv sdr_ram_1r1w.sv sdr_stage_fifo.sv sdr_stage_fifo_fv.sv --top sdr_stage_fifo_fv
prep -top sdr_stage_fifo_fv

[files]
../rtl/sdr_pkg.sv
../rtl/sdr_ram_1r1w.sv
../rtl/sdr_stage_fifo.sv
sdr_stage_fifo_fv.sv
