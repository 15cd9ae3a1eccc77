// Concurrent form of the ownership, delay, refund, count and progress checks of the free-list harness.
module htm_formal_flist_sva (
    clk,
    rst_n,
    bad_pop,
    bad_push,
    bad_return,
    bad_refund,
    bad_delay,
    bad_leak,
    bad_collide,
    ing_free_count,
    count_expect_q,
    count_known_q,
    push_wait_q,
    avail_wait_q,
    ing_rd_free_ready
);

  parameter NUM_PORTS = 2;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 4;
  parameter LINE_DEPTH = 4;
  parameter PUSH_BOUND = 3;
  parameter AVAIL_BOUND = 4;

  `include "htm_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire bad_pop;
  input wire bad_push;
  input wire bad_return;
  input wire bad_refund;
  input wire bad_delay;
  input wire bad_leak;
  input wire bad_collide;
  input wire [CNT_W-1:0] ing_free_count;
  input wire [CNT_W-1:0] count_expect_q;
  input wire count_known_q;
  input wire [2:0] push_wait_q;
  input wire [NUM_BANKS*3-1:0] avail_wait_q;
  input wire [NUM_OUTPUTS-1:0] ing_rd_free_ready;

  a_pop_free :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_pop);

  a_push_returning :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_push);

  a_return_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_return);

  a_refund_per_push :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_refund);

  a_log_delay :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_delay);

  a_log_no_leak :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_leak);

  a_bank_once :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_collide);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_known_q |-> ing_free_count == count_expect_q);

  a_push_progress :
  assert property (@(posedge clk) disable iff (!rst_n) push_wait_q < PUSH_BOUND);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    a_avail_progress :
    assert property (@(posedge clk) disable iff (!rst_n) avail_wait_q[b*3+:3] < AVAIL_BOUND);
  end

  // OUTPUT FREES
  // A full output free queue has room again within NUM_OUTPUTS - 1 cycles.
  logic [7:0] out_full_q[NUM_OUTPUTS];

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      for (int o = 0; o < NUM_OUTPUTS; o++) out_full_q[o] <= '0;
    end else begin
      for (int o = 0; o < NUM_OUTPUTS; o++)
      out_full_q[o] <= ing_rd_free_ready[o] ? '0 : out_full_q[o] + 1'b1;
    end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : gen_out_arb
    a_out_full_wait :
    assert property (@(posedge clk) disable iff (!rst_n) out_full_q[o] < NUM_OUTPUTS);
  end

endmodule
