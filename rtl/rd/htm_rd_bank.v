// Read request queue, direct reads and write hold of one bank.
module htm_rd_bank (
    clk,
    rst_n,
    out_cand_queue,
    out_cand_direct,
    out_cand_bank,
    out_cand_index,
    out_cand_tag,
    out_req_hold,
    out_req_bank,
    out_first_hold,
    out_first_bank,
    bank_cand_grant,
    bank_direct_grant,
    bank_wr_busy,
    bank_issue,
    bank_offer_valid,
    bank_offer_out,
    bank_read_valid,
    bank_read_out,
    bank_read_index,
    bank_read_tag,
    bank_hold
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;
  parameter BANK_ID = 0;

  `include "htm_defs.vh"

  localparam O = NUM_OUTPUTS;
  localparam QUEUE_DEPTH = 8;
  localparam ENTRY_W = OUT_W + ROB_W + INDEX_W;  // {out, tag, index}
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] HOLD_AGE = 4;  // cycles the queue head may wait before the bank is held
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [BANK_W-1:0] THIS_BANK = BANK_ID;

  input wire clk;
  input wire rst_n;

  // CANDIDATES OF EVERY OUTPUT
  input wire [O-1:0] out_cand_queue;  // candidate goes to a bank queue
  input wire [O-1:0] out_cand_direct;  // candidate of the head frame, issued from its register
  input wire [O*BANK_W-1:0] out_cand_bank;
  input wire [O*INDEX_W-1:0] out_cand_index;
  input wire [O*ROB_W-1:0] out_cand_tag;
  input wire [O-1:0] out_req_hold;  // request of a head frame's first cell taken this cycle
  input wire [O*BANK_W-1:0] out_req_bank;
  input wire [O-1:0] out_first_hold;  // that request is loaded by the walker this cycle
  input wire [O*BANK_W-1:0] out_first_bank;
  output wire [O-1:0] bank_cand_grant;
  output wire [O-1:0] bank_direct_grant;

  // ISSUE
  input wire bank_wr_busy;
  input wire bank_issue;
  output wire bank_offer_valid;
  output wire [OUT_W-1:0] bank_offer_out;
  output wire bank_read_valid;
  output wire [OUT_W-1:0] bank_read_out;
  output wire [INDEX_W-1:0] bank_read_index;
  output wire [ROB_W-1:0] bank_read_tag;
  output reg bank_hold;

  integer o;

  // QUEUE STATUS
  wire bank_queue_empty;
  wire bank_queue_full;
  wire [ENTRY_W-1:0] bank_queue_head;
  // Queue occupancy is not needed beyond the empty and full flags.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(QUEUE_DEPTH+1)-1:0] bank_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // PUSH ARBITRATION
  reg [O-1:0] bank_push_req;

  always @(*) begin
    for (o = 0; o < O; o = o + 1) begin
      bank_push_req[o] = out_cand_queue[o] && (out_cand_bank[o*BANK_W+:BANK_W] == THIS_BANK) &&
          !bank_queue_full;
    end
  end

  htm_rr_arb #(
      .N(O)
  ) u_push_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (bank_push_req),
      .accept(1'b1),
      .grant (bank_cand_grant)
  );

  reg [ENTRY_W-1:0] bank_push_entry;

  always @(*) begin
    bank_push_entry = {ENTRY_W{1'b0}};
    for (o = 0; o < O; o = o + 1) begin
      if (bank_cand_grant[o]) begin
        bank_push_entry = bank_push_entry | {
          o[OUT_W-1:0], out_cand_tag[o*ROB_W+:ROB_W], out_cand_index[o*INDEX_W+:INDEX_W]
        };
      end
    end
  end

  htm_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (|bank_cand_grant),
      .push_data(bank_push_entry),
      .pop      (bank_issue),
      .pop_data (bank_queue_head),
      .empty    (bank_queue_empty),
      .full     (bank_queue_full),
      .count    (bank_queue_count)
  );

  // DIRECT READS
  // A read of an output's head frame skips the queue and goes first, round robin over the outputs,
  // so it waits only for the writes already allocated and for the direct reads of other outputs.
  reg [O-1:0] bank_direct_req;
  wire [O-1:0] bank_direct_pick;
  wire bank_direct_any = |bank_direct_req;

  always @(*) begin
    for (o = 0; o < O; o = o + 1) begin
      bank_direct_req[o] = out_cand_direct[o] && (out_cand_bank[o*BANK_W+:BANK_W] == THIS_BANK);
    end
  end

  htm_rr_arb #(
      .N(O)
  ) u_direct_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (bank_direct_req),
      .accept(!bank_wr_busy),
      .grant (bank_direct_pick)
  );

  assign bank_direct_grant = bank_direct_pick & {O{!bank_wr_busy}};

  reg [ENTRY_W-1:0] bank_direct_entry;

  always @(*) begin
    bank_direct_entry = {ENTRY_W{1'b0}};
    for (o = 0; o < O; o = o + 1) begin
      if (bank_direct_pick[o]) begin
        bank_direct_entry = bank_direct_entry | {
          o[OUT_W-1:0], out_cand_tag[o*ROB_W+:ROB_W], out_cand_index[o*INDEX_W+:INDEX_W]
        };
      end
    end
  end

  // OFFER OF THE QUEUE HEAD
  assign bank_offer_valid = !bank_queue_empty && !bank_wr_busy && !bank_direct_any;
  assign bank_offer_out   = bank_queue_head[ROB_W+INDEX_W+:OUT_W];

  // READ TO THE BUFFER
  wire [ENTRY_W-1:0] bank_read_entry = bank_direct_any ? bank_direct_entry : bank_queue_head;

  assign bank_read_valid = (bank_direct_any && !bank_wr_busy) || bank_issue;
  assign bank_read_out   = bank_read_entry[ROB_W+INDEX_W+:OUT_W];
  assign bank_read_tag   = bank_read_entry[INDEX_W+:ROB_W];
  assign bank_read_index = bank_read_entry[INDEX_W-1:0];

  // HEAD AGE AND HOLD
  // A write reaches the bank BUF_WR_LAT + 1 cycles after the allocator sees the hold, so the hold is
  // raised from the request of a head frame's first cell, before that read is a candidate. A waiting
  // direct read holds the bank only in cycles that a write takes it, which keeps the ingress moving
  // while direct reads share a bank and still leaves a free cycle four cycles after each write.
  reg [AGE_W-1:0] bank_age;
  reg bank_req_hit;

  always @(*) begin
    bank_req_hit = 1'b0;
    for (o = 0; o < O; o = o + 1) begin
      bank_req_hit = bank_req_hit | (out_req_hold[o] && (out_req_bank[o*BANK_W+:BANK_W] == THIS_BANK)) |
          (out_first_hold[o] && (out_first_bank[o*BANK_W+:BANK_W] == THIS_BANK));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_age  <= {AGE_W{1'b0}};
      bank_hold <= 1'b0;
    end else begin
      if (bank_queue_empty || bank_issue) begin
        bank_age <= {AGE_W{1'b0}};
      end else if (bank_age != AGE_MAX) begin
        bank_age <= bank_age + 1'b1;
      end
      bank_hold <= (bank_age >= HOLD_AGE) || (bank_direct_any && bank_wr_busy) || bank_req_hit;
    end
  end

endmodule
