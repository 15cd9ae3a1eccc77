// Radix-4 multiply and add, with the triple of one operand given, carry-save rows and a prefix adder.
module htm_drain_mult (
    mult_a,
    mult_b,
    mult_b3,
    mult_addend,
    mult_product
);

  parameter A_W = 15;
  parameter B_W = 16;

  localparam DIGITS = (A_W + 1) / 2;
  localparam P_W = A_W + B_W;
  localparam ROW_W = B_W + 2;  // three times B

  input wire [A_W-1:0] mult_a;
  input wire [B_W-1:0] mult_b;
  input wire [ROW_W-1:0] mult_b3;  // 3 x mult_b, from a register
  input wire [P_W-1:0] mult_addend;  // enters the last row, so it may arrive late
  output wire [P_W-1:0] mult_product;  // a x b + addend, modulo 2^P_W

  // Synthesis builds a written multiply of these widths as an array of long carry chains, so the rows are
  // summed here in carry-save form and only the last sum takes a carry network.
  wire [2*DIGITS-1:0] a_wide = {{(2 * DIGITS - A_W) {1'b0}}, mult_a};

  reg [P_W-1:0] sum;
  reg [P_W-1:0] carry;

  always @(*) begin : rows
    integer i;
    reg [ROW_W-1:0] pick;
    reg [P_W-1:0] row;
    reg [P_W-1:0] next_carry;
    sum   = {P_W{1'b0}};
    carry = {P_W{1'b0}};
    for (i = 0; i <= DIGITS; i = i + 1) begin
      if (i < DIGITS) begin
        case (a_wide[2*i+:2])
          2'd1: pick = {2'b00, mult_b};
          2'd2: pick = {1'b0, mult_b, 1'b0};
          2'd3: pick = mult_b3;
          default: pick = {ROW_W{1'b0}};
        endcase
        row = {{(P_W - ROW_W) {1'b0}}, pick} << (2 * i);
      end else begin
        row = mult_addend;
      end
      next_carry = ((sum & carry) | (sum & row) | (carry & row)) << 1;
      sum = sum ^ carry ^ row;
      carry = next_carry;
    end
  end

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
