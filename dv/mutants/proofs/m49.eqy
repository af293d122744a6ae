# the default of fec_data differs, so it is compared only where it reaches
# the read data, with the address decode that selects it
[match avr_mon_regs]
gold-nomatch fec_data
gate-nomatch fec_data
gold-nomatch fec_hit
gate-nomatch fec_hit
gold-nomatch fec_lane
gate-nomatch fec_lane
gold-nomatch fec_field
gate-nomatch fec_field
