avr_cdr_pkg.sv
avr_cdr_regs.sv
avr_cdr_pd.sv
avr_cdr_error.sv
avr_cdr_loop.sv
avr_cdr_rotation.sv
avr_cdr_lock.sv
avr_cdr.sv
