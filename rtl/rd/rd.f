rtl/rd/htm_rd_bank.v
rtl/rd/htm_rd_out.v
rtl/rd/htm_rd.v
