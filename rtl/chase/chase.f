avr_bch_syndrome.sv
avr_gf_mult.sv
avr_gf_const_mult.sv
avr_chase_lrb_merge.sv
avr_chase_lrb_tree.sv
