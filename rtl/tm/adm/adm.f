rtl/tm/adm/pal_tm_adm_class.v
rtl/tm/adm/pal_tm_adm_queue.v
rtl/tm/adm/pal_tm_adm.v
