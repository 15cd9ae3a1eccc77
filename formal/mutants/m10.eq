top htm_csr_cnt
reset rst_n=0
