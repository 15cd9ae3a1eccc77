rtl/csr/htm_csr_tbl.v
rtl/csr/htm_csr_cnt.v
rtl/csr/htm_csr_res.v
rtl/csr/htm_csr_regs.v
rtl/csr/htm_csr.v
