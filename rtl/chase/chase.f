avr_bch_syndrome.sv
avr_gf_mult.sv
avr_gf_const_mult.sv
avr_gf_square.sv
avr_chase_lrb_merge.sv
avr_chase_lrb_tree.sv
avr_chase_match.sv
avr_chase_errors.sv
avr_chase_weight.sv
avr_chase_select.sv
avr_chase.sv
