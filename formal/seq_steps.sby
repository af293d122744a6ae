[tasks]
steps
attempt
reach

[options]
steps: mode prove
steps: depth 2
attempt: mode prove
attempt: depth 3
reach: mode cover
reach: depth 100
timeout 400

[engines]
steps: smtbmc yices
attempt: smtbmc yices
reach: smtbmc yices

[script]
steps: read_slang -D FORMAL +incdir+rtl/common rtl/pkg/avr_pkg.sv -F rtl/seq/seq.f avr_seq_fsm_fv.sv --top avr_seq_fsm_fv
attempt: read_slang -D FORMAL -D FV_ATTEMPT +incdir+rtl/common rtl/pkg/avr_pkg.sv -F rtl/seq/seq.f avr_seq_fsm_fv.sv --top avr_seq_fsm_fv
reach: read_slang -D FORMAL +incdir+rtl/common rtl/pkg/avr_pkg.sv -F rtl/seq/seq.f avr_seq_fsm_fv.sv --top avr_seq_fsm_fv
prep -top avr_seq_fsm_fv

[files]
rtl ../rtl
avr_seq_fsm_fv.sv
