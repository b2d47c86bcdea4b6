# =============================================================================
# sdr_gcl_walk_m32.sby : mutant M32 of sdr_gcl_walk is equivalent
# =============================================================================

[tasks]
miter

[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
# the mutant is built from its row of the mutant table
! cp sdr_gcl_walk.sv sdr_gcl_walk_mutant.sv
! awk -F'\t' '$1 == "M32" { print $4; print $5; print $6 }' table.tsv > row.txt
! python3 apply_mutant.py sdr_gcl_walk_mutant.sv "$(sed -n 1p row.txt)" "$(sed -n 2p row.txt)" "$(sed -n 3p row.txt)"
! if cmp -s sdr_gcl_walk.sv sdr_gcl_walk_mutant.sv; then exit 1; fi
! sed -i 's/^module sdr_gcl_walk$/module sdr_gcl_walk_mutant/' sdr_gcl_walk_mutant.sv
read_slang -DSYNTHESIS sdr_pkg.sv sdr_gcl_pkg.sv sdr_gcl_walk.sv sdr_gcl_walk_mutant.sv sdr_gcl_walk_m32_fv.sv --top sdr_gcl_walk_m32_fv
prep -top sdr_gcl_walk_m32_fv

[files]
../rtl/sdr_pkg.sv
../rtl/sdr_gcl_pkg.sv
../rtl/sdr_gcl_walk.sv
../scripts/apply_mutant.py
../dv/mutants/table.tsv
sdr_gcl_walk_m32_fv.sv
