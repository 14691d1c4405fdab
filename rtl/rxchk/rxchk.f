rtl/rxchk/pal_rxchk_beat.v
rtl/rxchk/pal_rxchk_check.v
rtl/rxchk/pal_rxchk.v
