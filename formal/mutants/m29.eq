top htm_csr_regs
reset rst_n=0
