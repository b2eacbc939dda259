`verilator_config
// Lint waivers. Each one names the rule and the file, with the reason above it.

// Packages hold constants for every unit and both builds, so each build
// leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/*_pkg.sv"

// Checkers sample rst_n in disable iff, beside the asynchronous reset of the
// design flops they watch.
lint_off -rule SYNCASYNCNET

// Checkers take whole interface structs and look at a few fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/check/*"
