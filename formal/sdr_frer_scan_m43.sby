# =============================================================================
# sdr_frer_scan_m43.sby : mutant M43 of the scan init sweep is equivalent
# =============================================================================

[tasks]
miter

[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc yices

[script]
# the row of the mutant table must still name a line of sdr_frer, and its old
# and new text give the init connections of the two copies
! cp sdr_frer.sv mutant_check.sv
! awk -F'\t' '$1 == "M43" { print $4; print $5; print $6 }' table.tsv > row.txt
! python3 apply_mutant.py mutant_check.sv "$(sed -n 1p row.txt)" "$(sed -n 2p row.txt)" "$(sed -n 3p row.txt)"
! sed -n 2p row.txt | sed -E 's/^ *\.init_i *\((.*)\),$/`define M43_GOLD \1/' > m43_init.svh
! sed -n 3p row.txt | sed -E 's/^ *\.init_i *\((.*)\),$/`define M43_MUTANT \1/' >> m43_init.svh
! grep -c '^`define M43_' m43_init.svh | grep -qx 2
# four recovery functions and eight handles, as the sweep covers any size alike
! sed -i 's/FRER_FUNC_W = 8;/FRER_FUNC_W = 2;/' sdr_frer_pkg.sv
! grep -q 'FRER_FUNC_W = 2;' sdr_frer_pkg.sv
read_slang -DSYNTHESIS sdr_pkg.sv sdr_frer_pkg.sv sdr_ram_sp.sv sdr_table_mode.sv sdr_frer_scan.sv sdr_frer_scan_m43_fv.sv --top sdr_frer_scan_m43_fv
prep -top sdr_frer_scan_m43_fv

[files]
../rtl/sdr_pkg.sv
../rtl/sdr_frer_pkg.sv
../rtl/sdr_ram_sp.sv
../rtl/sdr_table_mode.sv
../rtl/sdr_frer_scan.sv
../rtl/sdr_frer.sv
../scripts/apply_mutant.py
../dv/mutants/table.tsv
sdr_frer_scan_m43_fv.sv
