// Dispatch list of one output, frames in sequence order from dispatch to retire or rewind.
module htm_drain_list (
    clk,
    rst_n,
    lst_push,
    lst_push_voq,
    lst_push_desc,
    lst_push_wire,
    lst_push_latest,
    lst_start,
    lst_retire,
    lst_rew_pop,
    lst_tail_seq,
    lst_count,
    lst_unstarted,
    lst_in_progress,
    lst_oldest_valid,
    lst_oldest_seq,
    lst_oldest_wire,
    lst_oldest_latest,
    lst_pend_wire,
    lst_class_mask,
    lst_entry_valid,
    lst_entry_voq,
    lst_entry_unstarted,
    lst_rew_voq,
    lst_rew_desc
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  // The shared layout file declares constants that this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_ENTRIES = 1 << SEQ_W;
  localparam WIRE_W = 24;  // wire time in ns, up to about 2.4 ms
  localparam REL_W = 34;  // relative times, modulo 2^34 ns
  localparam LCNT_W = SEQ_W + 1;
  localparam PEND_W = WIRE_W + SEQ_W;  // at most DISP_MAX wire times

  input wire clk;
  input wire rst_n;
  input wire lst_push;
  input wire [VOQ_W-1:0] lst_push_voq;
  input wire [DESC_W-1:0] lst_push_desc;
  input wire [WIRE_W-1:0] lst_push_wire;
  input wire [REL_W-1:0] lst_push_latest;
  input wire lst_start;  // the oldest unstarted frame sent its first beat
  input wire lst_retire;  // the oldest frame ended
  input wire lst_rew_pop;  // the newest unstarted frame was restored
  output wire [SEQ_W-1:0] lst_tail_seq;
  output wire [LCNT_W-1:0] lst_count;
  output wire [LCNT_W-1:0] lst_unstarted;
  output wire lst_in_progress;
  output reg lst_oldest_valid;
  output reg [SEQ_W-1:0] lst_oldest_seq;
  output reg [WIRE_W-1:0] lst_oldest_wire;
  output reg [REL_W-1:0] lst_oldest_latest;
  output wire [REL_W-1:0] lst_pend_wire;
  output reg [NUM_CLASSES-1:0] lst_class_mask;
  output wire [NUM_ENTRIES-1:0] lst_entry_valid;
  output wire [NUM_ENTRIES*VOQ_W-1:0] lst_entry_voq;
  output wire [NUM_ENTRIES-1:0] lst_entry_unstarted;
  output wire [VOQ_W-1:0] lst_rew_voq;
  output wire [DESC_W-1:0] lst_rew_desc;

  // ENTRIES
  reg [VOQ_W-1:0] lst_voq_q[0:NUM_ENTRIES-1];
  reg [DESC_W-1:0] lst_desc_q[0:NUM_ENTRIES-1];
  reg [WIRE_W-1:0] lst_wire_q[0:NUM_ENTRIES-1];
  reg [REL_W-1:0] lst_latest_q[0:NUM_ENTRIES-1];
  reg [NUM_ENTRIES-1:0] lst_valid_q;
  reg [NUM_ENTRIES-1:0] lst_unstarted_q;
  reg [WIRE_W-1:0] lst_newest_wire_q;
  reg [PEND_W-1:0] lst_pend_count;  // wire time of the unstarted frames

  // POINTERS
  reg [SEQ_W-1:0] lst_head_q;  // oldest frame
  reg [SEQ_W-1:0] lst_start_q;  // oldest unstarted frame
  reg [SEQ_W-1:0] lst_tail_q;  // next sequence number

  wire [SEQ_W-1:0] lst_newest = lst_tail_q - 1'b1;
  wire [SEQ_W-1:0] lst_start_next = lst_start ? lst_start_q + 1'b1 : lst_start_q;
  wire [SEQ_W-1:0] lst_tail_next = lst_push ? lst_tail_q + 1'b1 : (lst_rew_pop ? lst_newest : lst_tail_q);

  integer e;

  // PENDING WIRE TIME
  // Push, start and pop arrive late in the cycle, so they are registered with their wire times and counted a
  // cycle later. The uplink waits for that before it rebases its projection on the count.
  reg [WIRE_W-1:0] pend_push_wire_q;  // wire time pushed last cycle, else zero
  reg [WIRE_W-1:0] pend_start_wire_q;
  reg [WIRE_W-1:0] pend_pop_wire_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_push_wire_q  <= {WIRE_W{1'b0}};
      pend_start_wire_q <= {WIRE_W{1'b0}};
      pend_pop_wire_q   <= {WIRE_W{1'b0}};
    end else begin
      pend_push_wire_q  <= lst_push ? lst_push_wire : {WIRE_W{1'b0}};
      pend_start_wire_q <= lst_start ? lst_oldest_wire : {WIRE_W{1'b0}};
      pend_pop_wire_q   <= lst_rew_pop ? lst_newest_wire_q : {WIRE_W{1'b0}};
    end
  end

  // count + push - start - pop, each subtract as its complement plus one, in two carry-save rows
  wire [PEND_W-1:0] pend_push_term = {{(PEND_W - WIRE_W) {1'b0}}, pend_push_wire_q};
  wire [PEND_W-1:0] pend_start_term = ~{{(PEND_W - WIRE_W) {1'b0}}, pend_start_wire_q};
  wire [PEND_W-1:0] pend_pop_term = ~{{(PEND_W - WIRE_W) {1'b0}}, pend_pop_wire_q};
  wire [PEND_W-1:0] pend_row1_sum = lst_pend_count ^ pend_push_term ^ pend_start_term;
  wire [PEND_W-1:0] pend_row1_carry = (lst_pend_count & pend_push_term) | (lst_pend_count & pend_start_term) |
      (pend_push_term & pend_start_term);
  wire [PEND_W-1:0] pend_row1_shift = {pend_row1_carry[PEND_W-2:0], 1'b1};
  wire [PEND_W-1:0] pend_row2_sum = pend_row1_sum ^ pend_row1_shift ^ pend_pop_term;
  wire [PEND_W-1:0] pend_row2_carry = (pend_row1_sum & pend_row1_shift) | (pend_row1_sum & pend_pop_term) |
      (pend_row1_shift & pend_pop_term);
  wire [PEND_W-1:0] pend_next;

  htm_drain_add #(
      .WIDTH(PEND_W)
  ) u_pend (
      .add_a   (pend_row2_sum),
      .add_b   ({pend_row2_carry[PEND_W-2:0], 1'b1}),
      .add_cin (1'b0),
      .add_sum (pend_next),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The top carries of the rows fall out of the count.
  /* verilator lint_off UNUSEDSIGNAL */
  wire pend_carry_unused = pend_row1_carry[PEND_W-1] ^ pend_row2_carry[PEND_W-1];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (lst_push) begin
      lst_voq_q[lst_tail_q] <= lst_push_voq;
      lst_desc_q[lst_tail_q] <= lst_push_desc;
      lst_wire_q[lst_tail_q] <= lst_push_wire;
      lst_latest_q[lst_tail_q] <= lst_push_latest;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lst_head_q <= {SEQ_W{1'b0}};
      lst_start_q <= {SEQ_W{1'b0}};
      lst_tail_q <= {SEQ_W{1'b0}};
      lst_valid_q <= {NUM_ENTRIES{1'b0}};
      lst_unstarted_q <= {NUM_ENTRIES{1'b0}};
      lst_pend_count <= {PEND_W{1'b0}};
    end else begin
      lst_start_q <= lst_start_next;
      lst_tail_q  <= lst_tail_next;
      if (lst_retire) begin
        lst_head_q <= lst_head_q + 1'b1;
        lst_valid_q[lst_head_q] <= 1'b0;
      end
      if (lst_start) begin
        lst_unstarted_q[lst_start_q] <= 1'b0;
      end
      if (lst_rew_pop) begin
        lst_valid_q[lst_newest] <= 1'b0;
        lst_unstarted_q[lst_newest] <= 1'b0;
      end
      if (lst_push) begin
        lst_valid_q[lst_tail_q] <= 1'b1;
        lst_unstarted_q[lst_tail_q] <= 1'b1;
      end
      lst_pend_count <= pend_next;
    end
  end

  // The registered wire times stand for the entries at the pointers: the oldest one follows the start pointer
  // in the cycle after a start, and a rewind pops at most every other cycle with no push in between.
  always @(posedge clk) begin
    lst_newest_wire_q <= lst_wire_q[lst_newest];
  end

  // OLDEST UNSTARTED FRAME
  // Both candidates are read from the flopped pointer and the start only selects, so the next frame's
  // permission can be raised two cycles after a start. An entry pushed in this cycle shows up one cycle later.
  wire [SEQ_W-1:0] lst_start_after = lst_start_q + 1'b1;
  wire lst_oldest_unstarted = lst_start ? lst_unstarted_q[lst_start_after] : lst_unstarted_q[lst_start_q];
  wire [WIRE_W-1:0] lst_oldest_wire_next = lst_start ? lst_wire_q[lst_start_after] : lst_wire_q[lst_start_q];
  wire [REL_W-1:0] lst_oldest_latest_next = lst_start ? lst_latest_q[lst_start_after] : lst_latest_q[lst_start_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lst_oldest_valid <= 1'b0;
      lst_oldest_seq <= {SEQ_W{1'b0}};
      lst_oldest_wire <= {WIRE_W{1'b0}};
      lst_oldest_latest <= {REL_W{1'b0}};
      lst_class_mask <= {NUM_CLASSES{1'b0}};
    end else begin
      lst_oldest_valid <= lst_oldest_unstarted;
      lst_oldest_seq <= lst_start_next;
      lst_oldest_wire <= lst_oldest_wire_next;
      lst_oldest_latest <= lst_oldest_latest_next;
      lst_class_mask <= {NUM_CLASSES{1'b0}};
      for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
        if (lst_valid_q[e]) begin
          lst_class_mask[lst_voq_q[e][CLASS_W-1:0]] <= 1'b1;
        end
      end
      // a push is visible in the mask at once
      if (lst_push) begin
        lst_class_mask[lst_push_voq[CLASS_W-1:0]] <= 1'b1;
      end
    end
  end

  // OUTPUTS
  genvar g;
  generate
    for (g = 0; g < NUM_ENTRIES; g = g + 1) begin : g_entry
      assign lst_entry_voq[g*VOQ_W+:VOQ_W] = lst_voq_q[g];
    end
  endgenerate

  assign lst_tail_seq = lst_tail_q;
  assign lst_pend_wire = {{(REL_W - PEND_W) {1'b0}}, lst_pend_count};
  assign lst_count = {1'b0, lst_tail_q - lst_head_q};  // at most DISP_MAX, below the ring size
  assign lst_unstarted = {1'b0, lst_tail_q - lst_start_q};
  assign lst_in_progress = lst_valid_q[lst_head_q] && !lst_unstarted_q[lst_head_q];
  assign lst_entry_valid = lst_valid_q;
  assign lst_entry_unstarted = lst_unstarted_q;
  assign lst_rew_voq = lst_voq_q[lst_newest];
  assign lst_rew_desc = lst_desc_q[lst_newest];

endmodule
