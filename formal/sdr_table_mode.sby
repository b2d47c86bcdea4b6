# =============================================================================
# sdr_table_mode.sby : commit atomicity and commit bound of the mode sequencer
# =============================================================================

[tasks]
stage3

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS sdr_table_mode.sv sdr_table_mode_fv.sv --top sdr_table_mode_fv
prep -top sdr_table_mode_fv

[files]
../rtl/sdr_table_mode.sv
sdr_table_mode_fv.sv
