// Concurrent form of the ownership, refund, count and progress checks of the free-list harness.
module htm_formal_flist_sva (
    clk,
    rst_n,
    bad_pop,
    bad_push,
    bad_return,
    bad_refund,
    log_used,
    ing_free_count,
    count_expect_q,
    count_known_q,
    push_wait_q,
    avail_wait_q,
    log_ret_valid,
    log_ret_cell,
    log_ret_pop,
    ing_rd_free_ready
);

  parameter NUM_PORTS = 2;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 4;
  parameter LOG_DEPTH = 8;
  parameter PUSH_BOUND = 3;
  parameter AVAIL_BOUND = 4;

  `include "htm_defs.vh"

  localparam int LogPtrW = $clog2(LOG_DEPTH) + 1;

  input wire clk;
  input wire rst_n;
  input wire bad_pop;
  input wire bad_push;
  input wire bad_return;
  input wire bad_refund;
  input wire [NUM_PORTS*LogPtrW-1:0] log_used;
  input wire [CNT_W-1:0] ing_free_count;
  input wire [CNT_W-1:0] count_expect_q;
  input wire count_known_q;
  input wire [2:0] push_wait_q;
  input wire [NUM_BANKS*3-1:0] avail_wait_q;
  input wire [NUM_PORTS-1:0] log_ret_valid;
  input wire [NUM_PORTS*CELL_W-1:0] log_ret_cell;
  input wire [NUM_PORTS-1:0] log_ret_pop;
  input wire [NUM_OUTPUTS-1:0] ing_rd_free_ready;

  a_pop_free :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_pop);

  a_push_returning :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_push);

  a_return_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_return);

  a_refund_per_push :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_refund);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_known_q |-> ing_free_count == count_expect_q);

  a_push_progress :
  assert property (@(posedge clk) disable iff (!rst_n) push_wait_q < PUSH_BOUND);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    a_avail_progress :
    assert property (@(posedge clk) disable iff (!rst_n) avail_wait_q[b*3+:3] < AVAIL_BOUND);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_log
    a_log_bound :
    assert property (@(posedge clk) disable iff (!rst_n) log_used[p*LogPtrW+:LogPtrW] <= LOG_DEPTH);
  end

  // RETURN ARBITRATION
  // A log that no other log meets at its bank is taken at once, whatever the outputs do.
  // Otherwise a waiting log is taken within NUM_PORTS cycles, and a full output free queue has
  // room again within NUM_OUTPUTS - 1 cycles.
  logic [NUM_PORTS-1:0] log_alone;
  logic [7:0] log_wait_q[NUM_PORTS];
  logic [7:0] out_full_q[NUM_OUTPUTS];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      log_alone[p] = log_ret_valid[p];
      for (int q = 0; q < NUM_PORTS; q++)
      if (q != p && log_ret_valid[q] &&
          log_ret_cell[q*CELL_W+INDEX_W+:BANK_W] == log_ret_cell[p*CELL_W+INDEX_W+:BANK_W])
        log_alone[p] = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) log_wait_q[p] <= '0;
      for (int o = 0; o < NUM_OUTPUTS; o++) out_full_q[o] <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++)
      log_wait_q[p] <= (log_ret_valid[p] && !log_ret_pop[p]) ? log_wait_q[p] + 1'b1 : '0;
      for (int o = 0; o < NUM_OUTPUTS; o++)
      out_full_q[o] <= ing_rd_free_ready[o] ? '0 : out_full_q[o] + 1'b1;
    end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_log_arb
    a_log_alone_taken :
    assert property (@(posedge clk) disable iff (!rst_n) log_alone[p] |-> log_ret_pop[p]);

    a_log_wait :
    assert property (@(posedge clk) disable iff (!rst_n) log_wait_q[p] < NUM_PORTS);
  end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : gen_out_arb
    a_out_full_wait :
    assert property (@(posedge clk) disable iff (!rst_n) out_full_q[o] < NUM_OUTPUTS);
  end

endmodule
