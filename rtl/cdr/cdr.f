avr_cdr_pd.sv
avr_cdr_loop.sv
avr_cdr_lock.sv
avr_cdr.sv
