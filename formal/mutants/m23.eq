top htm_qm_walker
reset rst_n=0
control 254|fetch_req_q[c]  <= 1'b0;|fetch_req_q[c]  <= 1'b1;
