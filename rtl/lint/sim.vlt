`verilator_config

// Checkers sample rst_n at the clock in disable iff and in reset properties. That synchronous
// use exists only in simulation, and the hardware takes rst_n asynchronously alone.
lint_off -rule SYNCASYNCNET

// tbs_pkg defines each shared format whole, so some of its constants are read by no module of
// this build. Constants in the units' own packages are not waived.
lint_off -rule UNUSEDPARAM -file "*/tbs_pkg.sv"

// A checker starts its reset_seen_q, idle_seen or edges_seen_q flag at zero by declaration, because
// the flag must hold before any reset has reached the checker. It only ever counts up afterwards.
lint_off -rule PROCASSINIT -file "*rtl/checkers/*" -match "*reset_seen_q*"
lint_off -rule PROCASSINIT -file "*rtl/checkers/*" -match "*idle_seen*"
lint_off -rule PROCASSINIT -file "*rtl/checkers/*" -match "*edges_seen_q*"
