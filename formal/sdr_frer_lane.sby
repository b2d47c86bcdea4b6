# =============================================================================
# sdr_frer_lane.sby : no number passes recovery twice within its history
# =============================================================================

[tasks]
vector4
vector1
match
timeout

[options]
mode prove
depth 12
timeout 600

[engines]
smtbmc yices

[script]
vector4: read_slang -DSYNTHESIS -G HISTORY=4 sdr_pkg.sv sdr_frer_pkg.sv sdr_frer_lane.sv sdr_frer_lane_fv.sv --top sdr_frer_lane_fv
vector1: read_slang -DSYNTHESIS -G HISTORY=1 sdr_pkg.sv sdr_frer_pkg.sv sdr_frer_lane.sv sdr_frer_lane_fv.sv --top sdr_frer_lane_fv
match: read_slang -DSYNTHESIS -G HISTORY=4 -G MATCH=1 sdr_pkg.sv sdr_frer_pkg.sv sdr_frer_lane.sv sdr_frer_lane_fv.sv --top sdr_frer_lane_fv
timeout: read_slang -DSYNTHESIS -G HISTORY=4 -G TIMEOUT_US=1 sdr_pkg.sv sdr_frer_pkg.sv sdr_frer_lane.sv sdr_frer_lane_fv.sv --top sdr_frer_lane_fv
prep -top sdr_frer_lane_fv

[files]
../rtl/sdr_pkg.sv
../rtl/sdr_frer_pkg.sv
../rtl/sdr_frer_lane.sv
sdr_frer_lane_fv.sv
