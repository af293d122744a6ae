avr_mon_pkg.sv
avr_mon_counter.sv
avr_mon_popcount.sv
avr_mon_disagree.sv
avr_mon_fec.sv
avr_mon_prbs.sv
avr_mon_hist.sv
avr_mon_regs.sv
avr_mon.sv
