top htm_ing_free
reset rst_n=0
