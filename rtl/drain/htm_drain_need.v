// Rounds of quantum a head still needs: ceil(X/Q) and the deficit left over, by iterative radix-4 division.
module htm_drain_need (
    clk,
    rst_n,
    need_start,
    need_over,
    need_quantum,
    need_busy,
    need_done,
    need_rounds,
    need_left
);

  parameter OVER_W = 19;  // signed width of the head less the deficit
  parameter QUANTUM_W = 16;
  parameter ROUNDS_W = 15;  // a positive X must be below 2^ROUNDS_W
  parameter LEFT_W = 18;

  localparam REM_W = ROUNDS_W;
  localparam SHIFT_W = QUANTUM_W + 2;  // three times the quantum
  localparam COUNT_W = 4;

  input wire clk;
  input wire rst_n;
  input wire need_start;  // load a new X and Q, dropping any division in progress
  input wire signed [OVER_W-1:0] need_over;  // X, the head length less the deficit
  input wire [QUANTUM_W-1:0] need_quantum;  // Q
  output wire need_busy;
  output reg need_done;  // one cycle, the results then hold until the next start
  output reg [ROUNDS_W-1:0] need_rounds;  // 0 for X <= 0, all ones for Q = 0
  output reg [LEFT_W-1:0] need_left;  // rounds x Q - X

  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_ALIGN = 3'd1;
  localparam [2:0] PH_STEP = 3'd2;
  localparam [2:0] PH_FINISH = 3'd3;

  reg [2:0] phase_q;
  reg [LEFT_W-1:0] over_q;  // the low bits of X, enough for -X when X <= 0
  reg [QUANTUM_W-1:0] quantum_q;
  reg [QUANTUM_W+1:0] triple_q;  // 3Q
  reg over_low_q;  // X <= 0
  reg over_one_q;  // 0 < X <= Q
  reg [REM_W-1:0] rem_q;  // X - 1, then the partial remainder
  reg [ROUNDS_W-1:0] quot_q;
  reg [SHIFT_W-1:0] single_q;  // Q and 3Q aligned to the current quotient digit
  reg [SHIFT_W-1:0] triple_shift_q;
  reg [COUNT_W-1:0] count_q;

  assign need_busy = (phase_q != PH_IDLE);

  // ALIGNMENT
  // The quotient has no digit above msb(X - 1) - msb(Q), so the first step starts there.
  reg [4:0] rem_msb;
  reg [4:0] quantum_msb;
  // the digit count is half the gap, rounded down
  /* verilator lint_off UNUSEDSIGNAL */
  reg [4:0] msb_gap;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [COUNT_W-1:0] first_digit;

  always @(*) begin : align_terms
    integer b;
    rem_msb = 5'd0;
    quantum_msb = 5'd0;
    for (b = 0; b < REM_W; b = b + 1) begin
      if (rem_q[b]) rem_msb = b[4:0];
    end
    for (b = 0; b < QUANTUM_W; b = b + 1) begin
      if (quantum_q[b]) quantum_msb = b[4:0];
    end
    msb_gap = (rem_msb > quantum_msb) ? (rem_msb - quantum_msb) : 5'd0;
    first_digit = msb_gap[COUNT_W:1];
  end

  // RADIX-4 STEP
  wire [SHIFT_W-1:0] rem_wide = {{(SHIFT_W - REM_W) {1'b0}}, rem_q};
  wire [SHIFT_W-1:0] double_shift = {single_q[SHIFT_W-2:0], 1'b0};
  wire take_three = (rem_wide >= triple_shift_q);
  wire take_two = (rem_wide >= double_shift);
  wire take_one = (rem_wide >= single_q);
  reg [1:0] digit;
  reg [SHIFT_W-1:0] step_rem;  // below the aligned quantum, so within the remainder's width

  always @(*) begin
    if (take_three) begin
      digit = 2'd3;
      step_rem = rem_wide - triple_shift_q;
    end else if (take_two) begin
      digit = 2'd2;
      step_rem = rem_wide - double_shift;
    end else if (take_one) begin
      digit = 2'd1;
      step_rem = rem_wide - single_q;
    end else begin
      digit = 2'd0;
      step_rem = rem_wide;
    end
  end

  wire [REM_W-1:0] step_rem_low = step_rem[REM_W-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SHIFT_W-REM_W-1:0] step_rem_high = step_rem[SHIFT_W-1:REM_W];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      need_done <= 1'b0;
    end else begin
      need_done <= 1'b0;
      if (need_start) begin
        phase_q <= PH_ALIGN;
      end else begin
        case (phase_q)
          PH_ALIGN: phase_q <= (over_low_q || over_one_q || (quantum_q == {QUANTUM_W{1'b0}})) ? PH_FINISH : PH_STEP;
          PH_STEP: phase_q <= (count_q == {COUNT_W{1'b0}}) ? PH_FINISH : PH_STEP;
          PH_FINISH: begin
            phase_q   <= PH_IDLE;
            need_done <= 1'b1;
          end
          default: phase_q <= PH_IDLE;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (need_start) begin
      over_q <= need_over[LEFT_W-1:0];
      quantum_q <= need_quantum;
      triple_q <= {2'b00, need_quantum} + {1'b0, need_quantum, 1'b0};
      over_low_q <= need_over[OVER_W-1] || (need_over == {OVER_W{1'b0}});
      over_one_q <= !need_over[OVER_W-1] && (need_over <= $signed({{(OVER_W - QUANTUM_W) {1'b0}}, need_quantum}));
      rem_q <= need_over[REM_W-1:0] - 1'b1;
    end else begin
      case (phase_q)
        PH_ALIGN: begin
          single_q <= {{(SHIFT_W - QUANTUM_W) {1'b0}}, quantum_q} << {first_digit, 1'b0};
          triple_shift_q <= triple_q << {first_digit, 1'b0};
          count_q <= first_digit;
          quot_q <= {ROUNDS_W{1'b0}};
        end
        PH_STEP: begin
          rem_q <= step_rem_low;
          quot_q <= {quot_q[ROUNDS_W-3:0], digit};
          single_q <= single_q >> 2;
          triple_shift_q <= triple_shift_q >> 2;
          count_q <= count_q - 1'b1;
        end
        PH_FINISH: begin
          if (over_low_q) begin
            need_rounds <= {ROUNDS_W{1'b0}};
            need_left   <= -over_q;
          end else if (quantum_q == {QUANTUM_W{1'b0}}) begin
            need_rounds <= {ROUNDS_W{1'b1}};
            need_left   <= {LEFT_W{1'b0}};
          end else if (over_one_q) begin
            need_rounds <= {{(ROUNDS_W - 1) {1'b0}}, 1'b1};
            need_left   <= {{(LEFT_W - QUANTUM_W) {1'b0}}, quantum_q} - over_q;
          end else begin
            // ceil(X/Q) = floor((X-1)/Q) + 1, and the left is Q - 1 less the remainder of X - 1
            need_rounds <= quot_q + 1'b1;
            need_left <= {{(LEFT_W - QUANTUM_W) {1'b0}}, quantum_q} - 1'b1 -
                {{(LEFT_W - REM_W) {1'b0}}, rem_q};
          end
        end
        default: begin
        end
      endcase
    end
  end

endmodule
