avr_demap.sv
