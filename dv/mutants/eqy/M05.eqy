[match ozk_fp_to_fixed]
gold-nomatch s2_guard
gate-nomatch s2_guard
gold-nomatch s2_int
gate-nomatch s2_int
gold-nomatch s2_sticky
gate-nomatch s2_sticky
