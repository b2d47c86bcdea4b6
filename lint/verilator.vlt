`verilator_config

// Concurrent assertions sample the reset synchronously in disable iff while
// the flops use it asynchronously, which is the intended use of disable iff.
lint_off -rule SYNCASYNCNET

// Package constants cover both builds and later units, and each build uses a
// subset of them.
lint_off -rule UNUSEDPARAM -file "*sdr_pkg.sv"

// Every unit takes the whole runtime configuration and reads only its fields.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*rcfg_i*"

// The time of the next cycle is read by the port gate engines alone, so the
// register file leaves those bits of its time input unread.
lint_off -rule UNUSEDSIGNAL -file "*sdr_regs_file.sv" -match "*now_i*"

// Outputs of common modules that a user does not need are left open.
lint_off -rule PINCONNECTEMPTY

// Names such as queue clash with C++ words only inside the generated model.
lint_off -rule SYMRSVDWORD
