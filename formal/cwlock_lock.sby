[tasks]
large build_large proof
small build_small proof
cover_large build_large reach

[options]
proof: mode prove
proof: depth 1
reach: mode cover
reach: depth 32
timeout 300

[engines]
smtbmc bitwuzla

[script]
build_large: read_slang -D FORMAL -G BUILD=avr_pkg::BUILD_LARGE +incdir+rtl/common rtl/pkg/avr_pkg.sv -F rtl/cwlock/cwlock.f avr_cwlock_fsm_fv.sv --top avr_cwlock_fsm_fv
build_small: read_slang -D FORMAL -G BUILD=avr_pkg::BUILD_SMALL +incdir+rtl/common rtl/pkg/avr_pkg.sv -F rtl/cwlock/cwlock.f avr_cwlock_fsm_fv.sv --top avr_cwlock_fsm_fv
prep -top avr_cwlock_fsm_fv

[files]
rtl ../rtl
avr_cwlock_fsm_fv.sv
