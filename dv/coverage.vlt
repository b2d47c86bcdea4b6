`verilator_config

// Line and branch points are placed in the shipped RTL only. Covergroups of
// the testbenches are kept, because coverage_off leaves them on.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
