[tasks]
large
small

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
large: read_slang -D FORMAL -G BUILD=avr_pkg::BUILD_LARGE +incdir+rtl/common rtl/pkg/avr_pkg.sv -F rtl/cdr/cdr.f avr_cdr_rotation_fv.sv --top avr_cdr_rotation_fv
small: read_slang -D FORMAL -G BUILD=avr_pkg::BUILD_SMALL +incdir+rtl/common rtl/pkg/avr_pkg.sv -F rtl/cdr/cdr.f avr_cdr_rotation_fv.sv --top avr_cdr_rotation_fv
prep -top avr_cdr_rotation_fv

[files]
rtl ../rtl
avr_cdr_rotation_fv.sv
