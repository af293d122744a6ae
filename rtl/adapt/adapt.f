avr_adapt_pkg.sv
avr_adapt_vote.sv
avr_adapt_slope_vote.sv
avr_adapt_update.sv
avr_adapt_regs.sv
avr_adapt.sv
