// Deficit plus 0 to QUANTA quanta less a head length, with the signs that say which of them reach it.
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
  parameter QUANTA = 2;  // 2 or 4
  localparam SUM_W = DEF_W + 2;

  input wire [LEN_W-1:0] sums_length;
  input wire [DEF_W-1:0] sums_base;  // deficit
  input wire [QUANTUM_W-1:0] sums_quantum;
  output wire [OVER_W-1:0] sums_over;  // length less deficit, signed
  output wire [QUANTA:0] sums_reach;  // bit k: deficit + kQ >= length
  output wire [(QUANTA+1)*DEF_W-1:0] sums_lefts;  // k = 0 in the low bits

  wire [SUM_W-1:0] base = {{(SUM_W - DEF_W) {1'b0}}, sums_base};
  wire [SUM_W-1:0] length_less = ~{{(SUM_W - LEN_W) {1'b0}}, sums_length};  // -length - 1
  wire [SUM_W-1:0] one_quantum = {{(SUM_W - QUANTUM_W) {1'b0}}, sums_quantum};

  // MULTIPLES OF THE QUANTUM
  // The quantum comes from flops, so the one add of three quanta is done before the length arrives.
  wire [SUM_W-1:0] multiple[0:QUANTA];
  // not read below three quanta
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] three_quanta;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PINCONNECTEMPTY */
  htm_drain_add #(
      .WIDTH(SUM_W)
  ) u_three (
      .add_a(one_quantum),
      .add_b({one_quantum[SUM_W-2:0], 1'b0}),
      .add_cin(1'b0),
      .add_sum(three_quanta),
      .add_cout()
  );

  htm_drain_add #(
      .WIDTH(OVER_W)
  ) u_over (
      .add_a({{(OVER_W - LEN_W) {1'b0}}, sums_length}),
      .add_b(~{{(OVER_W - DEF_W) {1'b0}}, sums_base}),
      .add_cin(1'b1),
      .add_sum(sums_over),
      .add_cout()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  genvar k;
  generate
    for (k = 0; k <= QUANTA; k = k + 1) begin : g_sum
      if (k == 3) begin : g_three
        assign multiple[k] = three_quanta;
      end else begin : g_shift
        assign multiple[k] = (k == 0) ? {SUM_W{1'b0}} : (one_quantum << (k / 2));
      end

      // CARRY-SAVE LAYER AND SUM
      wire [SUM_W-1:0] save = base ^ length_less ^ multiple[k];
      wire [SUM_W-2:0] carry = (base[SUM_W-2:0] & length_less[SUM_W-2:0]) |
          (base[SUM_W-2:0] & multiple[k][SUM_W-2:0]) | (length_less[SUM_W-2:0] & multiple[k][SUM_W-2:0]);
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SUM_W-1:0] left;
      /* verilator lint_on UNUSEDSIGNAL */

      /* verilator lint_off PINCONNECTEMPTY */
      htm_drain_add #(
          .WIDTH(SUM_W)
      ) u_left (
          .add_a(save),
          .add_b({carry, 1'b0}),
          .add_cin(1'b1),
          .add_sum(left),
          .add_cout()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      // The high bits of a sum only carry its sign, because a deficit left is below the deficit plus the
      // quanta.
      assign sums_reach[k] = !left[SUM_W-1];
      assign sums_lefts[k*DEF_W+:DEF_W] = left[DEF_W-1:0];
    end
  endgenerate

endmodule
