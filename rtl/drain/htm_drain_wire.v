// Wire time of a class's head frame, from a pipelined multiply and a two-entry length cache.
module htm_drain_wire (
    clk,
    rst_n,
    csr_tpb,
    csr_overhead,
    wire_head_valid,
    wire_head_len,
    wire_next_valid,
    wire_next_len,
    wire_known,
    wire_ns
);

  localparam LEN_W = 14;
  localparam TPB_W = 24;
  localparam OVH_W = 8;
  localparam SUM_W = 15;
  localparam PART_W = 12;  // the time per byte is multiplied in two 12-bit parts
  localparam PROD_W = SUM_W + TPB_W;
  localparam TPB_FRAC = 16;
  localparam WIRE_W = 24;
  localparam NUM_WAYS = 2;
  localparam FLUSH_CYCLES = 4;

  input wire clk;
  input wire rst_n;
  input wire [TPB_W-1:0] csr_tpb;
  input wire [OVH_W-1:0] csr_overhead;
  input wire wire_head_valid;
  input wire [LEN_W-1:0] wire_head_len;
  input wire wire_next_valid;
  input wire [LEN_W-1:0] wire_next_len;
  output wire wire_known;  // comb, the head's wire time is in the cache
  output wire [WIRE_W-1:0] wire_ns;

  // CACHE
  reg [NUM_WAYS-1:0] wc_valid_q;
  reg [LEN_W-1:0] wc_len_q[0:NUM_WAYS-1];
  reg [WIRE_W-1:0] wc_wire_q[0:NUM_WAYS-1];

  // MULTIPLY PIPELINE
  reg mul_valid_s1;
  reg [LEN_W-1:0] mul_len_s1;
  reg [SUM_W-1:0] mul_sum_s1;
  reg mul_valid_s2;
  reg [LEN_W-1:0] mul_len_s2;
  reg [SUM_W+PART_W-1:0] mul_low_s2;
  reg [SUM_W+PART_W-1:0] mul_high_s2;
  reg mul_valid_s3;
  reg [LEN_W-1:0] mul_len_s3;
  reg [PROD_W-1:0] mul_prod_s3;
  reg mul_valid_s4;
  reg [LEN_W-1:0] mul_len_s4;
  reg [WIRE_W-1:0] mul_wire_s4;

  // CONFIGURATION CHANGE
  reg [TPB_W+OVH_W-1:0] wc_cfg_q;
  reg [2:0] wc_flush_q;

  wire wc_hit0 = wc_valid_q[0] && (wc_len_q[0] == wire_head_len);
  wire wc_hit1 = wc_valid_q[1] && (wc_len_q[1] == wire_head_len);
  wire wc_next_hit = (wc_valid_q[0] && (wc_len_q[0] == wire_next_len)) ||
      (wc_valid_q[1] && (wc_len_q[1] == wire_next_len));
  wire wc_cfg_change = (wc_cfg_q != {csr_tpb, csr_overhead});
  wire wc_flushing = wc_cfg_change || (wc_flush_q != 3'd0);

  // the head first, then the frame behind it
  wire mul_want_head = wire_head_valid && !wc_hit0 && !wc_hit1;
  wire mul_want_next = wire_next_valid && !wc_next_hit;
  wire mul_take = mul_want_head || mul_want_next;
  wire [LEN_W-1:0] mul_len = mul_want_head ? wire_head_len : wire_next_len;

  // already cached, or a duplicate in flight
  wire mul_result_hit = (wc_valid_q[0] && (wc_len_q[0] == mul_len_s4)) ||
      (wc_valid_q[1] && (wc_len_q[1] == mul_len_s4));
  wire wc_victim = wc_hit0;  // keep the way that holds the current head

  // MULTIPLY
  // ceil((len + overhead) * tpb / 2^16) in four stages.
  always @(posedge clk) begin
    mul_len_s1 <= mul_len;
    mul_sum_s1 <= {1'b0, mul_len} + {{(SUM_W - OVH_W) {1'b0}}, csr_overhead};
    mul_len_s2 <= mul_len_s1;
    mul_low_s2 <= mul_sum_s1 * csr_tpb[PART_W-1:0];
    mul_high_s2 <= mul_sum_s1 * csr_tpb[TPB_W-1:PART_W];
    mul_len_s3 <= mul_len_s2;
    mul_prod_s3 <= {{(PROD_W - SUM_W - PART_W) {1'b0}}, mul_low_s2} + {mul_high_s2, {PART_W{1'b0}}};
    mul_len_s4 <= mul_len_s3;
    mul_wire_s4 <= mul_prod_s3[PROD_W-1:TPB_FRAC] + {{(WIRE_W - 1) {1'b0}}, |mul_prod_s3[TPB_FRAC-1:0]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_s1 <= 1'b0;
      mul_valid_s2 <= 1'b0;
      mul_valid_s3 <= 1'b0;
      mul_valid_s4 <= 1'b0;
      wc_valid_q <= {NUM_WAYS{1'b0}};
      wc_cfg_q <= {(TPB_W + OVH_W) {1'b0}};
      wc_flush_q <= 3'd0;
    end else begin
      mul_valid_s1 <= mul_take && !wc_flushing;
      mul_valid_s2 <= mul_valid_s1 && !wc_flushing;
      mul_valid_s3 <= mul_valid_s2 && !wc_flushing;
      mul_valid_s4 <= mul_valid_s3 && !wc_flushing;
      wc_cfg_q <= {csr_tpb, csr_overhead};
      if (wc_cfg_change) begin
        wc_flush_q <= FLUSH_CYCLES[2:0];
        wc_valid_q <= {NUM_WAYS{1'b0}};
      end else begin
        if (wc_flush_q != 3'd0) begin
          wc_flush_q <= wc_flush_q - 1'b1;
        end
        if (mul_valid_s4 && !mul_result_hit) begin
          wc_valid_q[wc_victim] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (mul_valid_s4 && !mul_result_hit) begin
      wc_len_q[wc_victim]  <= mul_len_s4;
      wc_wire_q[wc_victim] <= mul_wire_s4;
    end
  end

  // LOOKUP
  assign wire_known = wire_head_valid && (wc_hit0 || wc_hit1) && !wc_flushing;
  assign wire_ns = wc_hit1 ? wc_wire_q[1] : wc_wire_q[0];

endmodule
