// Read request queues, started reads and write hold of one bank.
module htm_rd_bank (
    clk,
    rst_n,
    out_cand_queue,
    out_cand_started,
    out_cand_bank,
    out_cand_index,
    out_cand_tag,
    out_cand_urgent,
    bank_cand_grant,
    bank_started_grant,
    bank_wr_busy,
    bank_issue,
    bank_offer_valid,
    bank_offer_urgent,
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
  localparam NORMAL_DEPTH = 8;
  localparam URGENT_DEPTH = 4;
  localparam ENTRY_W = OUT_W + ROB_W + INDEX_W;  // {out, tag, index}
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] HOLD_AGE = 4;  // cycles a head may wait before the bank is held
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [BANK_W-1:0] THIS_BANK = BANK_ID;

  input wire clk;
  input wire rst_n;

  // CANDIDATES OF EVERY OUTPUT
  input wire [O-1:0] out_cand_queue;  // candidate goes to a bank queue
  input wire [O-1:0] out_cand_started;  // candidate of a started frame, issued from its register
  input wire [O*BANK_W-1:0] out_cand_bank;
  input wire [O*INDEX_W-1:0] out_cand_index;
  input wire [O*ROB_W-1:0] out_cand_tag;
  input wire [O-1:0] out_cand_urgent;
  output wire [O-1:0] bank_cand_grant;
  output wire [O-1:0] bank_started_grant;

  // ISSUE
  input wire bank_wr_busy;
  input wire bank_issue;
  output wire bank_offer_valid;
  output wire bank_offer_urgent;
  output wire [OUT_W-1:0] bank_offer_out;
  output wire bank_read_valid;
  output wire [OUT_W-1:0] bank_read_out;
  output wire [INDEX_W-1:0] bank_read_index;
  output wire [ROB_W-1:0] bank_read_tag;
  output reg bank_hold;

  integer o;

  // QUEUE STATUS
  wire bank_norm_empty;
  wire bank_norm_full;
  wire bank_urg_empty;
  wire bank_urg_full;
  wire [ENTRY_W-1:0] bank_norm_head;
  wire [ENTRY_W-1:0] bank_urg_head;
  // Queue occupancy is not needed beyond the empty and full flags.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(URGENT_DEPTH+1)-1:0] bank_urg_count;
  wire [$clog2(NORMAL_DEPTH+1)-1:0] bank_norm_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // PUSH ARBITRATION
  // An urgent candidate falls back to the normal queue when the urgent one is full.
  reg [O-1:0] bank_push_req;

  always @(*) begin
    for (o = 0; o < O; o = o + 1) begin
      bank_push_req[o] = out_cand_queue[o] && (out_cand_bank[o*BANK_W+:BANK_W] == THIS_BANK) &&
          ((out_cand_urgent[o] && !bank_urg_full) || !bank_norm_full);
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
  reg bank_push_urgent;

  always @(*) begin
    bank_push_entry  = {ENTRY_W{1'b0}};
    bank_push_urgent = 1'b0;
    for (o = 0; o < O; o = o + 1) begin
      if (bank_cand_grant[o]) begin
        bank_push_entry = bank_push_entry | {
          o[OUT_W-1:0], out_cand_tag[o*ROB_W+:ROB_W], out_cand_index[o*INDEX_W+:INDEX_W]
        };
        bank_push_urgent = bank_push_urgent | (out_cand_urgent[o] && !bank_urg_full);
      end
    end
  end

  wire bank_push = |bank_cand_grant;

  // STARTED READS
  // A read of a started frame skips the queues and goes first, round robin over the outputs, so it
  // waits only for the writes already allocated and for the started reads of other outputs.
  reg [O-1:0] bank_started_req;
  wire [O-1:0] bank_started_pick;
  wire bank_started_any = |bank_started_req;
  wire bank_started_issue = bank_started_any && !bank_wr_busy;

  always @(*) begin
    for (o = 0; o < O; o = o + 1) begin
      bank_started_req[o] = out_cand_started[o] && (out_cand_bank[o*BANK_W+:BANK_W] == THIS_BANK);
    end
  end

  htm_rr_arb #(
      .N(O)
  ) u_started_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (bank_started_req),
      .accept(!bank_wr_busy),
      .grant (bank_started_pick)
  );

  assign bank_started_grant = bank_started_pick & {O{!bank_wr_busy}};

  reg [ENTRY_W-1:0] bank_started_entry;

  always @(*) begin
    bank_started_entry = {ENTRY_W{1'b0}};
    for (o = 0; o < O; o = o + 1) begin
      if (bank_started_pick[o]) begin
        bank_started_entry = bank_started_entry | {
          o[OUT_W-1:0], out_cand_tag[o*ROB_W+:ROB_W], out_cand_index[o*INDEX_W+:INDEX_W]
        };
      end
    end
  end

  // OFFER AND POP
  wire bank_pending = !bank_norm_empty || !bank_urg_empty;
  wire [ENTRY_W-1:0] bank_offer_entry = bank_urg_empty ? bank_norm_head : bank_urg_head;

  assign bank_offer_valid  = bank_pending && !bank_wr_busy && !bank_started_any;
  assign bank_offer_urgent = !bank_urg_empty;
  assign bank_offer_out    = bank_offer_entry[ROB_W+INDEX_W+:OUT_W];

  // READ TO THE BUFFER
  wire [ENTRY_W-1:0] bank_read_entry = bank_started_any ? bank_started_entry : bank_offer_entry;

  assign bank_read_valid = bank_started_issue || bank_issue;
  assign bank_read_out   = bank_read_entry[ROB_W+INDEX_W+:OUT_W];
  assign bank_read_tag   = bank_read_entry[INDEX_W+:ROB_W];
  assign bank_read_index = bank_read_entry[INDEX_W-1:0];

  // QUEUES
  htm_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(URGENT_DEPTH)
  ) u_urgent_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (bank_push && bank_push_urgent),
      .push_data(bank_push_entry),
      .pop      (bank_issue && !bank_urg_empty),
      .pop_data (bank_urg_head),
      .empty    (bank_urg_empty),
      .full     (bank_urg_full),
      .count    (bank_urg_count)
  );

  htm_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(NORMAL_DEPTH)
  ) u_normal_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (bank_push && !bank_push_urgent),
      .push_data(bank_push_entry),
      .pop      (bank_issue && bank_urg_empty),
      .pop_data (bank_norm_head),
      .empty    (bank_norm_empty),
      .full     (bank_norm_full),
      .count    (bank_norm_count)
  );

  // HEAD AGE AND HOLD
  // Writes reach the bank BUF_WR_LAT + 1 cycles after the allocator sees the hold, so the hold is
  // raised as soon as an urgent or started read names the bank, before it reaches a queue head.
  reg [AGE_W-1:0] bank_age;
  reg bank_urgent_cand;

  always @(*) begin
    bank_urgent_cand = 1'b0;
    for (o = 0; o < O; o = o + 1) begin
      bank_urgent_cand = bank_urgent_cand | (out_cand_queue[o] && out_cand_urgent[o] &&
          (out_cand_bank[o*BANK_W+:BANK_W] == THIS_BANK));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_age  <= {AGE_W{1'b0}};
      bank_hold <= 1'b0;
    end else begin
      if (!bank_pending || bank_issue) begin
        bank_age <= {AGE_W{1'b0}};
      end else if (bank_age != AGE_MAX) begin
        bank_age <= bank_age + 1'b1;
      end
      bank_hold <= (!bank_urg_empty && !bank_issue) || (bank_age >= HOLD_AGE) ||
          (|(bank_started_req & ~bank_started_grant)) || bank_urgent_cand;
    end
  end

endmodule
