`verilator_config

// the assertion macros read each reset in disable iff, which verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET

// a read of TC_CFG needs no action, so the read strobe is not used
lint_off -rule UNUSEDSIGNAL -file "*tc/avr_tc_regs.sv" -match "*'req_i'*"

// protection attributes carry no meaning here, and byte address bits 1:0 are ignored
lint_off -rule UNUSEDSIGNAL -file "*regs/avr_regs.sv" -match "*'pprot_i'*"
lint_off -rule UNUSEDSIGNAL -file "*regs/avr_regs.sv" -match "*'paddr_i'*"

// the chase mode reaches the aligner from the demapper, and the precoding and output enables are used elsewhere
lint_off -rule UNUSEDSIGNAL -file "*cwlock/avr_cwlock.sv" -match "*'cfg_i'*"
