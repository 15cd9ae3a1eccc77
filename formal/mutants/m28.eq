top htm_ing_free
reset rst_n=0
params
params NUM_PORTS=4 NUM_CELLS=4096 NUM_BANKS=16
params NUM_PORTS=12 NUM_CELLS=4096 NUM_BANKS=32
params NUM_PORTS=16 NUM_CELLS=32768 NUM_BANKS=32
control 336|{{(CNT_W - PUSH_SUM_W) {1'b0}}, count_pop_sum};|{{(CNT_W - PUSH_SUM_W) {1'b1}}, count_pop_sum};
