avr_regs_pkg.sv
avr_regs.sv
