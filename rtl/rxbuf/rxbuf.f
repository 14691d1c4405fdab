rtl/rxbuf/pal_rxbuf_egress.v
rtl/rxbuf/pal_rxbuf.v
