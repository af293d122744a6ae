`verilator_config

// the assertion macros read each reset in disable iff, which verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
