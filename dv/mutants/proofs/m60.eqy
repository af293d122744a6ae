# the value merged for an address that no register answers differs, and no
# register takes it, so it is compared only where a write lands
[match avr_adapt_regs]
gold-nomatch current_value
gate-nomatch current_value
gold-nomatch merged_value
gate-nomatch merged_value
