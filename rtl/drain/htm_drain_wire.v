// Wire time of a class's head frame, from a pipelined multiply and a two-entry length cache.
module htm_drain_wire (
    clk,
    rst_n,
    wire_table,
    wire_overhead,
    wire_flush,
    wire_head_valid,
    wire_head_len,
    wire_next_valid,
    wire_next_len,
    wire_shifted,
    wire_known,
    wire_ns,
    wire_way_ns,
    wire_way_sel
);

  localparam LEN_W = 14;
  localparam OVH_W = 8;
  localparam SUM_W = 15;
  localparam DIGIT_W = 4;  // the sum is multiplied one 4-bit digit at a time
  localparam NUM_MULTIPLES = 1 << DIGIT_W;
  localparam MULT_W = 28;  // a digit times the time per byte
  localparam PAIR_W = MULT_W + DIGIT_W;  // two digits
  localparam HALF_W = PAIR_W - 16;
  localparam BYTE_W = 8;
  localparam WIRE_W = 24;
  localparam NUM_WAYS = 2;

  input wire clk;
  input wire rst_n;
  input wire [NUM_MULTIPLES*MULT_W-1:0] wire_table;  // k x TIME_PER_BYTE for k = 0 to 15
  input wire [OVH_W-1:0] wire_overhead;
  input wire wire_flush;  // the table is being rebuilt
  input wire wire_head_valid;
  input wire [LEN_W-1:0] wire_head_len;
  input wire wire_next_valid;
  input wire [LEN_W-1:0] wire_next_len;
  input wire wire_shifted;  // the head was dequeued last cycle, the frame behind it stands for the head
  output wire wire_known;  // comb, the head's wire time is in the cache
  output wire [WIRE_W-1:0] wire_ns;
  output wire [NUM_WAYS*WIRE_W-1:0] wire_way_ns;  // both cached wire times, for checks made ahead of the look-up
  output wire wire_way_sel;  // comb, the head's wire time is in way 1

  // CACHE
  reg [NUM_WAYS-1:0] wc_valid_q;
  reg [LEN_W-1:0] wc_len_q[0:NUM_WAYS-1];
  reg [WIRE_W-1:0] wc_wire_q[0:NUM_WAYS-1];

  // MULTIPLY PIPELINE
  reg mul_valid_s0;
  reg [LEN_W-1:0] mul_len_s0;
  reg mul_valid_s1;
  reg [LEN_W-1:0] mul_len_s1;
  reg [SUM_W-1:0] mul_sum_s1;
  reg mul_valid_s2;
  reg [LEN_W-1:0] mul_len_s2;
  reg [MULT_W-1:0] mul_part_s2[0:3];
  reg mul_valid_s3;
  reg [LEN_W-1:0] mul_len_s3;
  reg [PAIR_W-1:0] mul_low_s3;  // digits 0 and 1
  reg [PAIR_W-1:0] mul_high_s3;  // digits 2 and 3, weight 2^8
  reg mul_valid_s4;
  reg [LEN_W-1:0] mul_len_s4;
  reg [HALF_W-1:0] mul_low_s4;
  reg [PAIR_W-BYTE_W-1:0] mul_high_s4;
  reg mul_carry_s4;
  reg mul_sticky_s4;
  reg mul_valid_s5;
  reg [LEN_W-1:0] mul_len_s5;
  reg [WIRE_W-1:0] mul_wire_s5;

  // Both lengths are looked up at once and the shift selects afterwards.
  wire wc_hit0 = wc_valid_q[0] && (wc_len_q[0] == wire_head_len);
  wire wc_hit1 = wc_valid_q[1] && (wc_len_q[1] == wire_head_len);
  wire wc_next_hit0 = wc_valid_q[0] && (wc_len_q[0] == wire_next_len);
  wire wc_next_hit1 = wc_valid_q[1] && (wc_len_q[1] == wire_next_len);
  wire cand_valid = wire_shifted ? wire_next_valid : wire_head_valid;
  wire cand_hit0 = wire_shifted ? wc_next_hit0 : wc_hit0;
  wire cand_hit1 = wire_shifted ? wc_next_hit1 : wc_hit1;
  wire [LEN_W-1:0] cand_len = wire_shifted ? wire_next_len : wire_head_len;

  // the head first, then the frame behind it
  wire mul_want_head = cand_valid && !cand_hit0 && !cand_hit1;
  wire mul_want_next = wire_next_valid && !wire_shifted && !wc_next_hit0 && !wc_next_hit1;
  wire mul_take = mul_want_head || mul_want_next;
  wire [LEN_W-1:0] mul_len = mul_want_head ? cand_len : wire_next_len;

  // already cached, or a duplicate in flight
  wire mul_result_hit = (wc_valid_q[0] && (wc_len_q[0] == mul_len_s5)) ||
      (wc_valid_q[1] && (wc_len_q[1] == mul_len_s5));
  wire wc_victim = cand_hit0;  // keep the way that holds the current head

  wire [BYTE_W:0] mul_mid_sum = {1'b0, mul_low_s3[2*BYTE_W-1:BYTE_W]} + {1'b0, mul_high_s3[BYTE_W-1:0]};
  wire [1:0] mul_round = {1'b0, mul_carry_s4} + {1'b0, mul_sticky_s4};

  wire [MULT_W-1:0] wt_multiple[0:NUM_MULTIPLES-1];
  wire [4*DIGIT_W-1:0] mul_digits_s1 = {{(4 * DIGIT_W - SUM_W) {1'b0}}, mul_sum_s1};

  genvar k;
  generate
    for (k = 0; k < NUM_MULTIPLES; k = k + 1) begin : g_multiple
      assign wt_multiple[k] = wire_table[k*MULT_W+:MULT_W];
    end
  endgenerate

  integer d;

  // MULTIPLY
  // ceil((len + overhead) * tpb / 2^16) in six stages: the length from the view, sum, table look-up per
  // digit, digit pairs, the bits below 2^16, and the high part with its carry and round up.
  always @(posedge clk) begin
    mul_len_s0 <= mul_len;

    mul_len_s1 <= mul_len_s0;
    mul_sum_s1 <= {1'b0, mul_len_s0} + {{(SUM_W - OVH_W) {1'b0}}, wire_overhead};

    mul_len_s2 <= mul_len_s1;
    for (d = 0; d < 4; d = d + 1) begin
      mul_part_s2[d] <= wt_multiple[mul_digits_s1[d*DIGIT_W+:DIGIT_W]];
    end

    mul_len_s3 <= mul_len_s2;
    mul_low_s3 <= {{DIGIT_W{1'b0}}, mul_part_s2[0]} + {mul_part_s2[1], {DIGIT_W{1'b0}}};
    mul_high_s3 <= {{DIGIT_W{1'b0}}, mul_part_s2[2]} + {mul_part_s2[3], {DIGIT_W{1'b0}}};

    mul_len_s4 <= mul_len_s3;
    mul_low_s4 <= mul_low_s3[PAIR_W-1:2*BYTE_W];
    mul_high_s4 <= mul_high_s3[PAIR_W-1:BYTE_W];
    mul_carry_s4 <= mul_mid_sum[BYTE_W];
    mul_sticky_s4 <= (|mul_low_s3[BYTE_W-1:0]) || (|mul_mid_sum[BYTE_W-1:0]);

    mul_len_s5 <= mul_len_s4;
    mul_wire_s5 <= {{(WIRE_W - HALF_W) {1'b0}}, mul_low_s4} + mul_high_s4 + {{(WIRE_W - 2) {1'b0}}, mul_round};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_s0 <= 1'b0;
      mul_valid_s1 <= 1'b0;
      mul_valid_s2 <= 1'b0;
      mul_valid_s3 <= 1'b0;
      mul_valid_s4 <= 1'b0;
      mul_valid_s5 <= 1'b0;
      wc_valid_q   <= {NUM_WAYS{1'b0}};
    end else begin
      mul_valid_s0 <= mul_take && !wire_flush;
      mul_valid_s1 <= mul_valid_s0 && !wire_flush;
      mul_valid_s2 <= mul_valid_s1 && !wire_flush;
      mul_valid_s3 <= mul_valid_s2 && !wire_flush;
      mul_valid_s4 <= mul_valid_s3 && !wire_flush;
      mul_valid_s5 <= mul_valid_s4 && !wire_flush;
      if (wire_flush) begin
        wc_valid_q <= {NUM_WAYS{1'b0}};
      end else if (mul_valid_s5 && !mul_result_hit) begin
        wc_valid_q[wc_victim] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (mul_valid_s5 && !mul_result_hit) begin
      wc_len_q[wc_victim]  <= mul_len_s5;
      wc_wire_q[wc_victim] <= mul_wire_s5;
    end
  end

  // LOOKUP
  assign wire_known = cand_valid && (cand_hit0 || cand_hit1) && !wire_flush;
  assign wire_ns = cand_hit1 ? wc_wire_q[1] : wc_wire_q[0];
  assign wire_way_ns = {wc_wire_q[1], wc_wire_q[0]};
  assign wire_way_sel = cand_hit1;

endmodule
