`verilator_config

// Waivers of a single line sit beside that line in the source with their reason.

// tbs_pkg defines each shared format whole, so some of its constants are read by no module of
// this build. Constants in the units' own packages are not waived.
lint_off -rule UNUSEDPARAM -file "*/tbs_pkg.sv"
