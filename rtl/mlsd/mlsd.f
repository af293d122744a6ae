avr_mlsd_pkg.sv
avr_mlsd_pair.sv
avr_mlsd_stage.sv
avr_mlsd_block.sv
avr_mlsd_skew.sv
avr_mlsd.sv
