avr_seq_fsm.sv
avr_seq.sv
