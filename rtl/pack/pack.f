rtl/pack/pal_pack_sched.v
rtl/pack/pal_pack_fetch.v
rtl/pack/pal_pack_beat.v
rtl/pack/pal_pack.v
