avr_tc_pkg.sv
avr_slice_error.sv
avr_tc_regs.sv
avr_tc_slope.sv
avr_tc_phase.sv
avr_timing_corr.sv
