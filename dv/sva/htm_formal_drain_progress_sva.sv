// Concurrent form of the uplink progress checks of the drain formal harness.
module htm_formal_drain_progress_sva (
    clk,
    rst_n,
    disp_raise,
    disp_head_ok,
    disp_fit_ok,
    progress_wait,
    upl_start_ok,
    window_open,
    shut_start,
    rd_active,
    rd_trunc_q,
    uplink_idle,
    held_q
);

  parameter NUM_PORTS = 2;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 4;
  parameter PROGRESS_BOUND = 15;
  parameter IDLE_BOUND = 88;

  `include "htm_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire disp_raise;
  input wire disp_head_ok;
  input wire disp_fit_ok;
  input wire [1:0] progress_wait;
  input wire upl_start_ok;
  input wire window_open;
  input wire shut_start;
  input wire rd_active;
  input wire rd_trunc_q;
  input wire uplink_idle;
  input wire [SEQ_W:0] held_q;

  a_disp_head :
  assert property (@(posedge clk) disable iff (!rst_n) disp_raise |-> disp_head_ok);

  a_disp_fit :
  assert property (@(posedge clk) disable iff (!rst_n) disp_raise |-> disp_fit_ok);

  a_disp_progress_0 :
  assert property (@(posedge clk) disable iff (!rst_n) progress_wait[0] |-> ##[1:PROGRESS_BOUND-1] !progress_wait[0]);

  a_disp_progress_1 :
  assert property (@(posedge clk) disable iff (!rst_n) progress_wait[1] |-> ##[1:PROGRESS_BOUND-1] !progress_wait[1]);

  a_start_open :
  assert property (@(posedge clk) disable iff (!rst_n) upl_start_ok |-> window_open);

  // shut_start marks D, and a beat offered after D + TRUNC_LAG must be the truncating one
  a_trunc_lag :
  assert property (@(posedge clk) disable iff (!rst_n) shut_start ##(TRUNC_LAG + 1) rd_active |-> rd_trunc_q);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) shut_start |-> ##(IDLE_BOUND+1) uplink_idle);

  a_disp_max :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= DISP_MAX);

endmodule
