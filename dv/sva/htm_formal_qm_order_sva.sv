// Concurrent form of the per-VOQ order checks of the queue-table formal harness.
module htm_formal_qm_order_sva (
    clk,
    rst_n,
    v_disp,
    v_disp_desc,
    a_state_q,
    a_pos_q,
    a_desc,
    b_state_q,
    b_pos_q,
    b_desc,
    track_a_cell,
    track_b_cell,
    disp_fire,
    qm_drn_disp_desc,
    cell_used_q,
    qm_nonempty,
    model_nonempty,
    view_head_valid,
    view_head_len,
    view_next_valid,
    view_next_len
);

  parameter NUM_PORTS = 2;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 4;

  `include "htm_defs.vh"

  localparam int QcntW = CELL_W + 1;
  localparam logic [1:0] TrkQueued = 2'd1;
  localparam logic [1:0] TrkOut = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire v_disp;
  input wire [DESC_W-1:0] v_disp_desc;
  input wire [1:0] a_state_q;
  input wire [QcntW-1:0] a_pos_q;
  input wire [DESC_W-1:0] a_desc;
  input wire [1:0] b_state_q;
  input wire [QcntW-1:0] b_pos_q;
  input wire [DESC_W-1:0] b_desc;
  input wire [CELL_W-1:0] track_a_cell;
  input wire [CELL_W-1:0] track_b_cell;
  input wire [NUM_OUTPUTS-1:0] disp_fire;
  input wire [NUM_OUTPUTS*DESC_W-1:0] qm_drn_disp_desc;
  input wire [NUM_CELLS-1:0] cell_used_q;
  input wire [NUM_VOQS-1:0] qm_nonempty;
  input wire [NUM_VOQS-1:0] model_nonempty;
  input wire view_head_valid;  // output 0, class of the tracked VOQ
  input wire [LEN_W-1:0] view_head_len;
  input wire view_next_valid;
  input wire [LEN_W-1:0] view_next_len;

  wire [CELL_W-1:0] v_first = v_disp_desc[DESC_FIRST_LSB+:CELL_W];
  wire a_head = (a_state_q == TrkQueued) && (a_pos_q == '0);
  wire b_head = (b_state_q == TrkQueued) && (b_pos_q == '0);
  wire a_behind = ((a_state_q == TrkQueued) && (a_pos_q != '0)) || (a_state_q == TrkOut);
  wire b_behind = ((b_state_q == TrkQueued) && (b_pos_q != '0)) || (b_state_q == TrkOut);
  wire a_second = (a_state_q == TrkQueued) && (a_pos_q == QcntW'(1));
  wire b_second = (b_state_q == TrkQueued) && (b_pos_q == QcntW'(1));
  wire [LEN_W-1:0] a_len = a_desc[DESC_LEN_LSB+:LEN_W];
  wire [LEN_W-1:0] b_len = b_desc[DESC_LEN_LSB+:LEN_W];

  a_head_whole_a :
  assert property (@(posedge clk) disable iff (!rst_n) v_disp && a_head |-> v_disp_desc == a_desc);

  a_head_whole_b :
  assert property (@(posedge clk) disable iff (!rst_n) v_disp && b_head |-> v_disp_desc == b_desc);

  a_only_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) v_disp && a_behind |-> v_first != track_a_cell);

  a_only_head_b :
  assert property (@(posedge clk) disable iff (!rst_n) v_disp && b_behind |-> v_first != track_b_cell);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      v_disp && (a_state_q == TrkQueued) && (b_state_q == TrkQueued) |-> v_first != track_b_cell);

  a_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> qm_nonempty == $past(
      model_nonempty
  ));

  // the view shows the table of the cycle before
  a_view_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      a_head
  ) |-> view_head_valid && view_head_len == a_len);

  a_view_head_b :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      b_head
  ) |-> view_head_valid && view_head_len == b_len);

  a_view_next_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      a_second
  ) && view_next_valid |-> view_next_len == a_len);

  a_view_next_b :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      b_second
  ) && view_next_valid |-> view_next_len == b_len);

  // the frame behind a dispatched head is shown in the next cycle
  a_view_shift_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      v_disp && a_second
  ) |-> view_next_valid && view_next_len == a_len);

  a_view_shift_b :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      v_disp && b_second
  ) |-> view_next_valid && view_next_len == b_len);

  genvar o;
  generate
    for (o = 0; o < NUM_OUTPUTS; o = o + 1) begin : g_out
      a_disp_queued :
      assert property (@(posedge clk) disable iff (!rst_n)
          disp_fire[o] |-> cell_used_q[qm_drn_disp_desc[o*DESC_W+DESC_FIRST_LSB+:CELL_W]]);
    end
  endgenerate

endmodule
