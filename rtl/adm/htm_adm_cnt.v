// Shared and headroom counts of one (port, class) with its admit and XOFF state.
module htm_adm_cnt (
    clk,
    rst_n,
    cnt_chg_valid,
    cnt_ref_count,
    cnt_lossless,
    cnt_xoff_thr,
    cnt_xon_thr,
    cnt_headroom,
    cnt_thr_scaled,
    cnt_free_ok,
    cnt_low_floor,
    cnt_pause_quanta,
    cnt_chg_shared,
    cnt_take_shared,
    cnt_admit_sop,
    cnt_admit_cell,
    cnt_xoff,
    cnt_xoff_rise,
    cnt_quanta
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;
  parameter RST_LOSSLESS = 0;
  parameter RST_FREE_OK = 1;

  // Not every unit uses every shared definition.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REF_N = REF_LANES;
  localparam RCNT_W = $clog2(REF_N + 1);
  localparam SCALE_W = CNT_W + 4;  // count x 16 against free x 2^ALPHA
  localparam CMP_W = (CNT_W > THR_W) ? CNT_W : THR_W;

  input wire clk;
  input wire rst_n;
  input wire cnt_chg_valid;
  input wire [RCNT_W-1:0] cnt_ref_count;
  input wire cnt_lossless;
  input wire [THR_W-1:0] cnt_xoff_thr;
  input wire [THR_W-1:0] cnt_xon_thr;
  input wire [THR_W-1:0] cnt_headroom;
  input wire [SCALE_W-1:0] cnt_thr_scaled;
  input wire cnt_free_ok;
  input wire cnt_low_floor;
  input wire [QUANTA_W-1:0] cnt_pause_quanta;
  output wire cnt_chg_shared;
  output wire [RCNT_W-1:0] cnt_take_shared;
  output reg cnt_admit_sop;
  output reg cnt_admit_cell;
  output reg cnt_xoff;
  output wire cnt_xoff_rise;
  output reg [QUANTA_W-1:0] cnt_quanta;

  reg  [CNT_W-1:0] shared_q;  // without the charge of the last cycle
  reg  [CNT_W-1:0] head_q;  // without the charge of the last cycle
  reg              chg_shared_q;
  reg              chg_head_q;
  reg              head_high_zero_q;  // head_now is below 2^RCNT_W

  // The charge comes from the ingress late in the cycle, so the count
  // registers take it a cycle later and every use adds it back from flops.
  wire [CNT_W-1:0] shared_now = shared_q + {{(CNT_W - 1) {1'b0}}, chg_shared_q};
  wire [CNT_W-1:0] head_now = head_q + {{(CNT_W - 1) {1'b0}}, chg_head_q};
  reg  [CNT_W-1:0] total_s2;
  reg              shared_ge_xoff_s2;
  reg              head_lt_max_s2;
  reg              head_zero_s2;
  reg              total_lt_xon_s2;

  // CHARGE TARGET
  // Same rule as the lossless admit status, applied to the flags of this cycle.
  wire             shared_ok = cnt_free_ok && !cnt_xoff && !shared_ge_xoff_s2;
  wire             chg_head = cnt_chg_valid && cnt_lossless && !shared_ok;
  assign cnt_chg_shared = cnt_chg_valid && !chg_head;

  // REFUND SPLIT
  // Refunds empty the headroom count first and the rest comes off the shared count.
  wire [CNT_W-1:0] ref_count_wide = {{(CNT_W - RCNT_W) {1'b0}}, cnt_ref_count};
  wire             head_covers = !head_high_zero_q || (head_now[RCNT_W-1:0] >= cnt_ref_count);
  wire [CNT_W-1:0] head_after = head_covers ? head_now - ref_count_wide : {CNT_W{1'b0}};
  // Both results of the headroom test are ready before the charge selects one.
  wire             head_after_hz = (head_after[CNT_W-1:RCNT_W] == {(CNT_W - RCNT_W) {1'b0}});
  wire             head_after_up_hz = head_after_hz && !(&head_after[RCNT_W-1:0]);
  assign cnt_take_shared = head_covers ? {RCNT_W{1'b0}} : cnt_ref_count - head_now[RCNT_W-1:0];

  // COUNTS
  wire [CNT_W-1:0] shared_less = shared_now - {{(CNT_W - RCNT_W) {1'b0}}, cnt_take_shared};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_q     <= {CNT_W{1'b0}};
      head_q       <= {CNT_W{1'b0}};
      chg_shared_q <= 1'b0;
      chg_head_q   <= 1'b0;
    end else begin
      head_q       <= head_after;
      shared_q     <= shared_less;
      chg_shared_q <= cnt_chg_shared;
      chg_head_q   <= chg_head;
    end
  end

  // The upper bits of the headroom count are tested a cycle ahead, so the split compares only the low bits.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_high_zero_q <= 1'b1;
    end else begin
      head_high_zero_q <= chg_head ? head_after_up_hz : head_after_hz;
    end
  end

  // THRESHOLD COMPARES
  wire [CMP_W-1:0] shared_cmp = {{(CMP_W - CNT_W) {1'b0}}, shared_now};
  wire [CMP_W-1:0] head_cmp = {{(CMP_W - CNT_W) {1'b0}}, head_now};
  wire [  CMP_W:0] total_cmp = {1'b0, shared_cmp} + {1'b0, head_cmp};
  wire [CMP_W-1:0] xoff_cmp = {{(CMP_W - THR_W) {1'b0}}, cnt_xoff_thr};
  wire [CMP_W-1:0] xon_cmp = {{(CMP_W - THR_W) {1'b0}}, cnt_xon_thr};
  wire [CMP_W-1:0] headroom_cmp = {{(CMP_W - THR_W) {1'b0}}, cnt_headroom};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_s2          <= {CNT_W{1'b0}};
      shared_ge_xoff_s2 <= 1'b0;
      head_lt_max_s2    <= 1'b1;
      head_zero_s2      <= 1'b1;
      total_lt_xon_s2   <= 1'b1;
    end else begin
      total_s2          <= shared_now + head_now;
      shared_ge_xoff_s2 <= (shared_cmp >= xoff_cmp);
      head_lt_max_s2    <= (head_cmp < headroom_cmp);
      head_zero_s2      <= (head_now == {CNT_W{1'b0}});
      total_lt_xon_s2   <= (total_cmp < {1'b0, xon_cmp});
    end
  end

  // XOFF
  wire xoff_set = shared_ge_xoff_s2 || cnt_low_floor;
  wire xoff_clear = total_lt_xon_s2 && head_zero_s2 && !cnt_low_floor;
  wire xoff_next = cnt_lossless && (xoff_set || (cnt_xoff && !xoff_clear));
  assign cnt_xoff_rise = xoff_next && !cnt_xoff;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_xoff   <= 1'b0;
      cnt_quanta <= {QUANTA_W{1'b0}};
    end else begin
      cnt_xoff   <= xoff_next;
      cnt_quanta <= xoff_next ? cnt_pause_quanta : {QUANTA_W{1'b0}};
    end
  end

  // ADMIT STATUS
  wire lossy_room = ({total_s2, 4'b0000} < cnt_thr_scaled);
  wire lossless_room = shared_ok || head_lt_max_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_admit_sop  <= (RST_LOSSLESS != 0) || (RST_FREE_OK != 0);
      cnt_admit_cell <= (RST_LOSSLESS != 0) || (RST_FREE_OK != 0);
    end else begin
      cnt_admit_sop  <= cnt_lossless ? lossless_room : lossy_room;
      cnt_admit_cell <= cnt_lossless ? lossless_room : cnt_free_ok;
    end
  end

endmodule
