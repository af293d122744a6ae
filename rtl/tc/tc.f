avr_tc_pkg.sv
avr_slice_error.sv
avr_tc_regs.sv
avr_tc_tap_gain.sv
avr_tc_window.sv
avr_tc_estimate.sv
avr_tc_correct.sv
avr_tc_slice.sv
avr_timing_corr.sv
