# =============================================================================
# sdr_fdb_m30.sby : mutant M30 of sdr_fdb is equivalent in the zone build
# =============================================================================

[tasks]
zone

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
# the row of the mutant table must still name a line of sdr_fdb
! cp sdr_fdb.sv mutant_check.sv
! awk -F'\t' '$1 == "M30" { print $4; print $5; print $6 }' table.tsv > row.txt
! python3 apply_mutant.py mutant_check.sv "$(sed -n 1p row.txt)" "$(sed -n 2p row.txt)" "$(sed -n 3p row.txt)"
read_slang -DSYNTHESIS sdr_pkg.sv sdr_fifo.sv sdr_ram_sp.sv sdr_ram_1r1w.sv sdr_stage_fifo.sv sdr_table_mode.sv sdr_fdb_pipe.sv sdr_fdb.sv sdr_fdb_m30_fv.sv --top sdr_fdb_m30_fv
prep -top sdr_fdb_m30_fv

[files]
../rtl/sdr_pkg.sv
../rtl/sdr_fifo.sv
../rtl/sdr_ram_sp.sv
../rtl/sdr_ram_1r1w.sv
../rtl/sdr_stage_fifo.sv
../rtl/sdr_table_mode.sv
../rtl/sdr_fdb_pipe.sv
../rtl/sdr_fdb.sv
../scripts/apply_mutant.py
../dv/mutants/table.tsv
sdr_fdb_m30_fv.sv
