rtl/tm/sch/pal_tm_sch_bucket.v
rtl/tm/sch/pal_tm_sch_port.v
rtl/tm/sch/pal_tm_sch.v
