// Wire time of a class's head frame, from a pipelined multiply and a two-entry length cache.
module htm_drain_wire (
    clk,
    rst_n,
    wire_table,
    wire_offset,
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
  localparam OFFSET_W = 32;
  localparam DIGIT_W = 4;  // the length is multiplied one 4-bit digit at a time
  localparam NUM_DIGITS = 4;
  localparam NUM_MULTIPLES = 1 << DIGIT_W;
  localparam MULT_W = 28;  // a digit times the time per byte
  localparam PROD_W = 40;
  localparam FRAC_W = 16;  // bits below 2^16, dropped after the round up
  localparam WIRE_W = 24;
  localparam NUM_WAYS = 2;

  input wire clk;
  input wire rst_n;
  input wire [NUM_MULTIPLES*MULT_W-1:0] wire_table;  // k x TIME_PER_BYTE for k = 0 to 15
  input wire [OFFSET_W-1:0] wire_offset;  // WIRE_OVERHEAD x TIME_PER_BYTE + 2^16 - 1
  input wire wire_flush;  // the table or the offset is being rebuilt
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
  reg [PROD_W-1:0] mul_sum_s1;  // the product plus the offset in carry-save form
  reg [PROD_W-1:0] mul_carry_s1;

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
  wire mul_result_hit = (wc_valid_q[0] && (wc_len_q[0] == mul_len_s1)) ||
      (wc_valid_q[1] && (wc_len_q[1] == mul_len_s1));
  wire wc_victim = cand_hit0;  // keep the way that holds the current head

  wire [MULT_W-1:0] wt_multiple[0:NUM_MULTIPLES-1];
  wire [NUM_DIGITS*DIGIT_W-1:0] mul_digits_s0 = {
    {(NUM_DIGITS * DIGIT_W - LEN_W) {1'b0}}, mul_len_s0
  };

  genvar k;
  generate
    for (k = 0; k < NUM_MULTIPLES; k = k + 1) begin : g_multiple
      assign wt_multiple[k] = wire_table[k*MULT_W+:MULT_W];
    end
  endgenerate

  // DIGIT PRODUCTS
  // The offset enters as a fifth addend, so the length needs no add before the look-up, and its 2^16 - 1
  // turns the floor of the last stage into the round up.
  reg [PROD_W-1:0] mul_term[0:NUM_DIGITS];

  integer d;

  always @(*) begin
    for (d = 0; d < NUM_DIGITS; d = d + 1) begin
      mul_term[d] = {{(PROD_W - MULT_W) {1'b0}}, wt_multiple[mul_digits_s0[d*DIGIT_W+:DIGIT_W]]} << (d * DIGIT_W);
    end
    mul_term[NUM_DIGITS] = {{(PROD_W - OFFSET_W) {1'b0}}, wire_offset};
  end

  // CARRY-SAVE TREE
  // Five addends in three levels of full adders, so no carry ripples in this stage. Carries out of the top
  // bit are dropped, as the sum stays below 2^39.
  wire [PROD_W-1:0] csa_sum1 = mul_term[0] ^ mul_term[1] ^ mul_term[2];
  wire [PROD_W-1:0] csa_carry1 = {
    (mul_term[0][PROD_W-2:0] & mul_term[1][PROD_W-2:0]) | (mul_term[0][PROD_W-2:0] & mul_term[2][PROD_W-2:0]) |
        (mul_term[1][PROD_W-2:0] & mul_term[2][PROD_W-2:0]),
    1'b0
  };
  wire [PROD_W-1:0] csa_sum2 = csa_sum1 ^ csa_carry1 ^ mul_term[3];
  wire [PROD_W-1:0] csa_carry2 = {
    (csa_sum1[PROD_W-2:0] & csa_carry1[PROD_W-2:0]) | (csa_sum1[PROD_W-2:0] & mul_term[3][PROD_W-2:0]) |
        (csa_carry1[PROD_W-2:0] & mul_term[3][PROD_W-2:0]),
    1'b0
  };
  wire [PROD_W-1:0] csa_sum3 = csa_sum2 ^ csa_carry2 ^ mul_term[NUM_DIGITS];
  wire [PROD_W-1:0] csa_carry3 = {
    (csa_sum2[PROD_W-2:0] & csa_carry2[PROD_W-2:0]) |
        (csa_sum2[PROD_W-2:0] & mul_term[NUM_DIGITS][PROD_W-2:0]) |
        (csa_carry2[PROD_W-2:0] & mul_term[NUM_DIGITS][PROD_W-2:0]),
    1'b0
  };

  // FINAL ADD
  // Carry select on the carry out of the low 16 bits, whose sum is not needed.
  wire mul_frac_carry;
  wire [WIRE_W-1:0] mul_wire_plain;
  wire [WIRE_W-1:0] mul_wire_carried;

  /* verilator lint_off PINCONNECTEMPTY */
  htm_drain_add #(
      .WIDTH(FRAC_W)
  ) u_frac (
      .add_a   (mul_sum_s1[FRAC_W-1:0]),
      .add_b   (mul_carry_s1[FRAC_W-1:0]),
      .add_cin (1'b0),
      .add_sum (),
      .add_cout(mul_frac_carry)
  );

  htm_drain_add #(
      .WIDTH(WIRE_W)
  ) u_plain (
      .add_a   (mul_sum_s1[PROD_W-1:FRAC_W]),
      .add_b   (mul_carry_s1[PROD_W-1:FRAC_W]),
      .add_cin (1'b0),
      .add_sum (mul_wire_plain),
      .add_cout()
  );

  htm_drain_add #(
      .WIDTH(WIRE_W)
  ) u_carried (
      .add_a   (mul_sum_s1[PROD_W-1:FRAC_W]),
      .add_b   (mul_carry_s1[PROD_W-1:FRAC_W]),
      .add_cin (1'b1),
      .add_sum (mul_wire_carried),
      .add_cout()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [WIRE_W-1:0] mul_wire = mul_frac_carry ? mul_wire_carried : mul_wire_plain;

  // MULTIPLY
  // The length from the view is registered, its digits are looked up and summed in carry-save form, and the
  // final add writes the cache, so a wire time is known three cycles after its length is in the view.
  always @(posedge clk) begin
    mul_len_s0   <= mul_len;

    mul_len_s1   <= mul_len_s0;
    mul_sum_s1   <= csa_sum3;
    mul_carry_s1 <= csa_carry3;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_s0 <= 1'b0;
      mul_valid_s1 <= 1'b0;
      wc_valid_q   <= {NUM_WAYS{1'b0}};
    end else begin
      mul_valid_s0 <= mul_take && !wire_flush;
      mul_valid_s1 <= mul_valid_s0 && !wire_flush;
      if (wire_flush) begin
        wc_valid_q <= {NUM_WAYS{1'b0}};
      end else if (mul_valid_s1 && !mul_result_hit) begin
        wc_valid_q[wc_victim] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (mul_valid_s1 && !mul_result_hit) begin
      wc_len_q[wc_victim]  <= mul_len_s1;
      wc_wire_q[wc_victim] <= mul_wire;
    end
  end

  // LOOKUP
  assign wire_known = cand_valid && (cand_hit0 || cand_hit1) && !wire_flush;
  assign wire_ns = cand_hit1 ? wc_wire_q[1] : wc_wire_q[0];
  assign wire_way_ns = {wc_wire_q[1], wc_wire_q[0]};
  assign wire_way_sel = cand_hit1;

endmodule
