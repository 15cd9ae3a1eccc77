top htm_qm_walker
reset rst_n=0
