rtl/adm/htm_adm_cnt.v
rtl/adm/htm_adm.v
