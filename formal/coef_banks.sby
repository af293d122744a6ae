[tasks]
proof
reach

[options]
proof: mode prove
proof: depth 2
reach: mode cover
reach: depth 16
timeout 400

[engines]
proof: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -D FORMAL +incdir+rtl/common rtl/pkg/avr_pkg.sv rtl/chase/avr_bch_pkg.sv -F rtl/regs/regs.f -F rtl/adapt/adapt.f -F rtl/ffe/ffe.f avr_coef_fv.sv --top avr_coef_fv
hierarchy -top avr_coef_fv
prep -top avr_coef_fv

[files]
rtl ../rtl
avr_coef_fv.sv
