// Concurrent form of the walker progress checks of the formal harness.
module htm_formal_walk_progress_sva (
    clk,
    rst_n,
    first_arm,
    first_armed_q,
    others_busy,
    gap_run,
    req_take,
    qm_rd_req_meta
);

  parameter NUM_PORTS = 2;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 4;
  parameter FIRST_BOUND = 5;
  parameter GAP_BOUND = 16;

  `include "htm_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire first_arm;
  input wire first_armed_q;
  input wire others_busy;
  input wire gap_run;
  input wire [NUM_OUTPUTS-1:0] req_take;
  input wire [NUM_OUTPUTS*META_W-1:0] qm_rd_req_meta;

  a_first_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_arm |-> ##[1:FIRST_BOUND] (req_take[0] || others_busy));

  a_first_is_sop :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_armed_q && req_take[0] |-> qm_rd_req_meta[META_SOP]);

  a_request_gap :
  assert property (@(posedge clk) disable iff (!rst_n) gap_run |-> ##[1:GAP_BOUND-1] !gap_run);

endmodule
