// Radix-4 multiply and add, with the triple of one operand given, carry-save rows and a prefix adder.
module htm_drain_mult (
    mult_a,
    mult_b,
    mult_b3,
    mult_addend,
    mult_late,
    mult_product
);

  parameter A_W = 15;
  parameter B_W = 16;
  parameter LATE = 0;  // 1 to add mult_late, a level of the tree later than the rows
  parameter P_W = A_W + B_W;  // the product is kept modulo 2^P_W

  localparam ROW_W = B_W + 2;  // three times B
  localparam WIDE_W = A_W + B_W + 2;

  input wire [A_W-1:0] mult_a;
  input wire [B_W-1:0] mult_b;
  input wire [ROW_W-1:0] mult_b3;  // 3 x mult_b, from a register
  input wire [P_W-1:0] mult_addend;
  input wire [P_W-1:0] mult_late;
  output wire [P_W-1:0] mult_product;  // a x b + addend + late, modulo 2^P_W

  // Synthesis builds a written multiply of these widths as an array of long carry chains, so the rows are
  // reduced here by a tree of carry-save adders, and only the last two take a carry network. The tree is
  // written for the nine rows of a 16-bit multiplier and the addend.
  localparam ROWS = 9;

  wire [15:0] a_wide = {{(16 - A_W) {1'b0}}, mult_a};
  reg [P_W-1:0] row[0:ROWS-1];

  always @(*) begin : rows
    integer i;
    reg [ROW_W-1:0] pick;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [WIDE_W-1:0] wide;  // rows above P_W are dropped
    /* verilator lint_on UNUSEDSIGNAL */
    for (i = 0; i < ROWS - 1; i = i + 1) begin
      case (a_wide[2*i+:2])
        2'd1: pick = {2'b00, mult_b};
        2'd2: pick = {1'b0, mult_b, 1'b0};
        2'd3: pick = mult_b3;
        default: pick = {ROW_W{1'b0}};
      endcase
      wide = {{(WIDE_W - ROW_W) {1'b0}}, pick} << (2 * i);
      row[i] = wide[P_W-1:0];
    end
    row[ROWS-1] = mult_addend;
  end

  // TREE
  wire [P_W-1:0] level1[0:5];
  wire [P_W-1:0] level2[0:3];
  wire [P_W-1:0] level3[0:2];
  wire [P_W-1:0] sum;
  wire [P_W-1:0] carry;

  genvar t;
  generate
    for (t = 0; t < 3; t = t + 1) begin : g_level1
      assign level1[2*t] = row[3*t] ^ row[3*t+1] ^ row[3*t+2];
      assign level1[2*t+1] = ((row[3*t] & row[3*t+1]) | (row[3*t] & row[3*t+2]) | (row[3*t+1] & row[3*t+2])) << 1;
    end
    for (t = 0; t < 2; t = t + 1) begin : g_level2
      assign level2[2*t] = level1[3*t] ^ level1[3*t+1] ^ level1[3*t+2];
      assign level2[2*t+1] = ((level1[3*t] & level1[3*t+1]) | (level1[3*t] & level1[3*t+2]) |
          (level1[3*t+1] & level1[3*t+2])) << 1;
    end
  endgenerate

  assign level3[0] = level2[0] ^ level2[1] ^ level2[2];
  assign level3[1] = ((level2[0] & level2[1]) | (level2[0] & level2[2]) | (level2[1] & level2[2])) << 1;

  generate
    if (LATE != 0) begin : g_late
      wire [P_W-1:0] late_sum = level2[3] ^ mult_late ^ level3[0];
      wire [P_W-1:0] late_carry = ((level2[3] & mult_late) | (level2[3] & level3[0]) | (mult_late & level3[0])) << 1;

      assign level3[2] = late_sum;
      assign sum = level3[1] ^ late_sum ^ late_carry;
      assign carry = ((level3[1] & late_sum) | (level3[1] & late_carry) | (late_sum & late_carry)) << 1;
    end else begin : g_early
      // the late input is not used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [P_W-1:0] unused_late = mult_late;
      /* verilator lint_on UNUSEDSIGNAL */

      assign level3[2] = level2[3];
      assign sum = level3[0] ^ level3[1] ^ level3[2];
      assign carry = ((level3[0] & level3[1]) | (level3[0] & level3[2]) | (level3[1] & level3[2])) << 1;
    end
  endgenerate

  htm_drain_add #(
      .WIDTH(P_W)
  ) u_sum (
      .add_a   (sum),
      .add_b   (carry),
      .add_cin (1'b0),
      .add_sum (mult_product),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
