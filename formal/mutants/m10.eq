top htm_csr_cnt
reset rst_n=0
control 353|hold_carry_s1 <= {{(WORD_W - 1) {1'b0}}, rd_in_ports ? port_carry[rd_port] : out_carry[rd_out]};|hold_carry_s1 <= {{(WORD_W - 1) {1'b1}}, rd_in_ports ? port_carry[rd_port] : out_carry[rd_out]};
