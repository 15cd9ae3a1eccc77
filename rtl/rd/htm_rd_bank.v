// Read request queues and starvation hold of one bank.
module htm_rd_bank (
    clk,
    rst_n,
    out_cand_valid,
    out_cand_bank,
    out_cand_index,
    out_cand_tag,
    out_cand_urgent,
    bank_cand_grant,
    bank_wr_busy,
    bank_issue,
    bank_offer_valid,
    bank_offer_urgent,
    bank_offer_out,
    bank_offer_index,
    bank_offer_tag,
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
  localparam URGENT_DEPTH = 2;
  localparam ENTRY_W = OUT_W + ROB_W + INDEX_W;  // {out, tag, index}
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] HOLD_AGE = 6;  // cycles a head may wait before the bank is held
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [BANK_W-1:0] THIS_BANK = BANK_ID;

  input wire clk;
  input wire rst_n;

  // CANDIDATES OF EVERY OUTPUT
  input wire [O-1:0] out_cand_valid;
  input wire [O*BANK_W-1:0] out_cand_bank;
  input wire [O*INDEX_W-1:0] out_cand_index;
  input wire [O*ROB_W-1:0] out_cand_tag;
  input wire [O-1:0] out_cand_urgent;
  output wire [O-1:0] bank_cand_grant;

  // ISSUE
  input wire bank_wr_busy;
  input wire bank_issue;
  output wire bank_offer_valid;
  output wire bank_offer_urgent;
  output wire [OUT_W-1:0] bank_offer_out;
  output wire [INDEX_W-1:0] bank_offer_index;
  output wire [ROB_W-1:0] bank_offer_tag;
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
      bank_push_req[o] = out_cand_valid[o] && (out_cand_bank[o*BANK_W+:BANK_W] == THIS_BANK) &&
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

  // OFFER AND POP
  wire bank_pending = !bank_norm_empty || !bank_urg_empty;
  wire [ENTRY_W-1:0] bank_offer_entry = bank_urg_empty ? bank_norm_head : bank_urg_head;

  assign bank_offer_valid  = bank_pending && !bank_wr_busy;
  assign bank_offer_urgent = !bank_urg_empty;
  assign bank_offer_out    = bank_offer_entry[ROB_W+INDEX_W+:OUT_W];
  assign bank_offer_tag    = bank_offer_entry[INDEX_W+:ROB_W];
  assign bank_offer_index  = bank_offer_entry[INDEX_W-1:0];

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
  reg [AGE_W-1:0] bank_age;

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
      bank_hold <= (!bank_urg_empty && !bank_issue) || (bank_age >= HOLD_AGE);
    end
  end

endmodule
