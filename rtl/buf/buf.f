rtl/buf/htm_buf.v
