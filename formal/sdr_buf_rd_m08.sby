# =============================================================================
# sdr_buf_rd_m08.sby : mutant M08 of sdr_buf_rd is equivalent
# =============================================================================

[tasks]
miter

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
# the mutant is built from its row of the mutant table
! cp sdr_buf_rd.sv sdr_buf_rd_mutant.sv
! awk -F'\t' '$1 == "M08" { print $4; print $5; print $6 }' table.tsv > row.txt
! python3 apply_mutant.py sdr_buf_rd_mutant.sv "$(sed -n 1p row.txt)" "$(sed -n 2p row.txt)" "$(sed -n 3p row.txt)"
! if cmp -s sdr_buf_rd.sv sdr_buf_rd_mutant.sv; then exit 1; fi
! sed -i 's/^module sdr_buf_rd$/module sdr_buf_rd_mutant/' sdr_buf_rd_mutant.sv
! grep -q '^module sdr_buf_rd_mutant$' sdr_buf_rd_mutant.sv
read_slang -DSYNTHESIS sdr_pkg.sv sdr_rr_arb.sv sdr_buf_rd.sv sdr_buf_rd_mutant.sv sdr_buf_rd_m08_fv.sv --top sdr_buf_rd_m08_fv
prep -top sdr_buf_rd_m08_fv

[files]
../rtl/sdr_pkg.sv
../rtl/sdr_rr_arb.sv
../rtl/sdr_buf_rd.sv
../scripts/apply_mutant.py
../dv/mutants/table.tsv
sdr_buf_rd_m08_fv.sv
