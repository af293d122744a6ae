[tasks]
large build_large
small build_small

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
build_large: read_slang -D FORMAL -G BUILD=avr_pkg::BUILD_LARGE +incdir+rtl/common rtl/pkg/avr_pkg.sv rtl/chase/avr_bch_pkg.sv -F rtl/regs/regs.f avr_regs_fv.sv --top avr_regs_fv
build_small: read_slang -D FORMAL -G BUILD=avr_pkg::BUILD_SMALL +incdir+rtl/common rtl/pkg/avr_pkg.sv rtl/chase/avr_bch_pkg.sv -F rtl/regs/regs.f avr_regs_fv.sv --top avr_regs_fv
prep -top avr_regs_fv

[files]
rtl ../rtl
avr_regs_fv.sv
