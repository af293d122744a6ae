avr_cwlock_fsm.sv
avr_cwlock_hunt.sv
avr_cwlock_align.sv
avr_cwlock.sv
