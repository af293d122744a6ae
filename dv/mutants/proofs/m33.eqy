# both designs start from the reset state, since the row changes a reset value
[script]
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 1 -w

# the eye-lock counters and flag may differ until the first passing eye
# window, so they are compared as one sequential partition at eye_lock_o
[match avr_cdr_lock]
gold-nomatch eye_fail_q
gate-nomatch eye_fail_q
gold-nomatch eye_fail_next
gate-nomatch eye_fail_next
gold-nomatch eye_pass_q
gate-nomatch eye_pass_q
gold-nomatch eye_pass_next
gate-nomatch eye_pass_next
gold-nomatch eye_lock_q
gate-nomatch eye_lock_q
gold-nomatch eye_lock_next
gate-nomatch eye_lock_next
