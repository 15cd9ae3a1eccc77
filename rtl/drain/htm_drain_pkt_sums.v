// Deficit plus 0, 1 and 2 quanta less a head length, with the signs that say which of them reach it.
module htm_drain_pkt_sums (
    sums_length,
    sums_base,
    sums_quantum,
    sums_over,
    sums_reach,
    sums_lefts
);

  parameter LEN_W = 14;
  parameter DEF_W = 18;
  parameter QUANTUM_W = 16;
  parameter OVER_W = 19;
  localparam SUM_W = DEF_W + 2;

  input wire [LEN_W-1:0] sums_length;
  input wire [DEF_W-1:0] sums_base;  // deficit
  input wire [QUANTUM_W-1:0] sums_quantum;
  output wire [OVER_W-1:0] sums_over;  // length less deficit, signed
  output wire [2:0] sums_reach;  // bit k: deficit + kQ >= length
  output wire [3*DEF_W-1:0] sums_lefts;  // k = 0 in the low bits

  wire [SUM_W-1:0] base = {{(SUM_W - DEF_W) {1'b0}}, sums_base};
  wire [SUM_W-1:0] length_less = ~{{(SUM_W - LEN_W) {1'b0}}, sums_length};  // -length - 1
  wire [SUM_W-1:0] one_quantum = {{(SUM_W - QUANTUM_W) {1'b0}}, sums_quantum};
  wire [SUM_W-1:0] two_quanta = {{(SUM_W - QUANTUM_W - 1) {1'b0}}, sums_quantum, 1'b0};

  // CARRY-SAVE LAYERS
  wire [SUM_W-1:0] save_one = base ^ length_less ^ one_quantum;
  wire [SUM_W-2:0] carry_one = (base[SUM_W-2:0] & length_less[SUM_W-2:0]) |
      (base[SUM_W-2:0] & one_quantum[SUM_W-2:0]) | (length_less[SUM_W-2:0] & one_quantum[SUM_W-2:0]);
  wire [SUM_W-1:0] save_two = base ^ length_less ^ two_quanta;
  wire [SUM_W-2:0] carry_two = (base[SUM_W-2:0] & length_less[SUM_W-2:0]) |
      (base[SUM_W-2:0] & two_quanta[SUM_W-2:0]) | (length_less[SUM_W-2:0] & two_quanta[SUM_W-2:0]);

  // SUMS
  wire [SUM_W-1:0] left_zero;
  wire [SUM_W-1:0] left_one;
  wire [SUM_W-1:0] left_two;

  /* verilator lint_off PINCONNECTEMPTY */
  htm_drain_add #(
      .WIDTH(OVER_W)
  ) u_over (
      .add_a({{(OVER_W - LEN_W) {1'b0}}, sums_length}),
      .add_b(~{{(OVER_W - DEF_W) {1'b0}}, sums_base}),
      .add_cin(1'b1),
      .add_sum(sums_over),
      .add_cout()
  );

  htm_drain_add #(
      .WIDTH(SUM_W)
  ) u_zero (
      .add_a(base),
      .add_b(length_less),
      .add_cin(1'b1),
      .add_sum(left_zero),
      .add_cout()
  );

  htm_drain_add #(
      .WIDTH(SUM_W)
  ) u_one (
      .add_a(save_one),
      .add_b({carry_one, 1'b0}),
      .add_cin(1'b1),
      .add_sum(left_one),
      .add_cout()
  );

  htm_drain_add #(
      .WIDTH(SUM_W)
  ) u_two (
      .add_a(save_two),
      .add_b({carry_two, 1'b0}),
      .add_cin(1'b1),
      .add_sum(left_two),
      .add_cout()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OUTPUTS
  // The high bits of a sum only carry its sign, because a deficit left is below the deficit plus two quanta.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-DEF_W-2:0] high_zero = left_zero[SUM_W-2:DEF_W];
  wire [SUM_W-DEF_W-2:0] high_one = left_one[SUM_W-2:DEF_W];
  wire [SUM_W-DEF_W-2:0] high_two = left_two[SUM_W-2:DEF_W];
  /* verilator lint_on UNUSEDSIGNAL */

  assign sums_reach = {!left_two[SUM_W-1], !left_one[SUM_W-1], !left_zero[SUM_W-1]};
  assign sums_lefts = {left_two[DEF_W-1:0], left_one[DEF_W-1:0], left_zero[DEF_W-1:0]};

endmodule
