# =============================================================================
# elab.tcl : read a whole build and fail on latches, loops and bad nets
# =============================================================================

yosys -import

set top   [lindex $argv 0]
set flist [lindex $argv 1]
set libs  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# RAM macros as black boxes from the PDK's Liberty views
foreach macro {fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeregfile_64x64} {
  read_liberty -lib $libs/$macro.lib
}

read_slang -DSYNTHESIS -f $flist --top $top
hierarchy -check -top $top
yosys proc
opt_clean

# latches anywhere fail the build
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
# undriven or multiply driven nets and combinational loops
check -assert
