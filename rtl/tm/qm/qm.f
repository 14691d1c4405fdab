rtl/tm/qm/pal_tm_qm.v
