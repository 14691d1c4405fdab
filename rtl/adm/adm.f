rtl/adm/pal_adm_acct.v
rtl/adm/pal_adm.v
