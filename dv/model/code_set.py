from cfec_model.code import LINK_DL, LINK_UL

# CONFIGURED CODE SET

# T, S and FORKS of each code's tail entry, as in the interface specification, from
# tailsearch.py --confirm 7 (make tailcap), stepped back where tailsearch.py --crossing
# (make fer) measures more than 0.1 dB
TAIL_TABLE = {
    (LINK_DL, 40, 108): (60, (69, 73, 81), 2),
    (LINK_DL, 40, 216): (44, (213, 217, 227, 232, 240), 1),
    (LINK_DL, 40, 432): (44, (469, 473, 483, 485, 496), 1),
    (LINK_DL, 60, 864): (52, (461, 467, 469, 472, 482, 484, 488), 2),
    (LINK_UL, 16, 216): (12, (245,), 1),
    (LINK_UL, 64, 256): (30, (226, 228, 232), 1),
    (LINK_UL, 100, 576): (0, (), 0),
    (LINK_UL, 200, 1024): (48, (), 1),
}

# P and THETA of each code's early termination, as in the interface specification. THETA of 0
# leaves it off, and every entry stays there until etsearch.py has been run in full.
EARLY_TERM_TABLE = {code: (0, 0) for code in TAIL_TABLE}

CODE_SET = list(TAIL_TABLE)
