# bank_pair is built from round_pair in one design and from phase_r in the other
[match *]
gold-nomatch round_pair
gate-nomatch round_pair
