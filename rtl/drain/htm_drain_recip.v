// Reciprocal of a quantum, so that a dividend below 2^DIVIDEND_W is divided by one multiply and a shift.
module htm_drain_recip (
    clk,
    rst_n,
    recip_start,
    recip_quantum,
    recip_done,
    recip_mult,
    recip_shift
);

  parameter DIVIDEND_W = 15;
  parameter QUANTUM_W = 16;

  localparam MULT_W = QUANTUM_W;
  localparam SHIFT_W = 5;
  localparam REM_W = QUANTUM_W + 1;
  localparam COUNT_W = SHIFT_W;

  input wire clk;
  input wire rst_n;
  input wire recip_start;  // load a new quantum, dropping any reciprocal in progress
  input wire [QUANTUM_W-1:0] recip_quantum;  // Q, at least 1
  output reg recip_done;  // one cycle, the results then hold until the next start
  output reg [MULT_W-1:0] recip_mult;  // M = ceil(2^S / Q)
  output reg [SHIFT_W-1:0] recip_shift;  // S = DIVIDEND_W + ceil(log2 Q)

  // floor(Y x M / 2^S) is floor(Y / Q) for every Y below 2^DIVIDEND_W, because M x Q - 2^S is below Q and
  // 2^S is at least 2^DIVIDEND_W x Q. M is formed as floor((2^S - 1) / Q) + 1 by restoring division, one
  // quotient bit a cycle. The dividend has ones below bit S, and its bits above MULT_W give a remainder
  // below Q, so the division starts there.
  reg [QUANTUM_W-1:0] quantum_q;
  reg [SHIFT_W-1:0] shift_q;
  reg [QUANTUM_W-1:0] rem_q;  // below Q
  reg [MULT_W-1:0] quot_q;  // the quotient bits taken so far
  reg [COUNT_W-1:0] count_q;
  reg load_q;  // the quantum is in, the shift and the first remainder follow
  reg busy_q;
  reg finish_q;  // the quotient is complete

  // SHIFT
  reg [SHIFT_W-1:0] log_ceil;

  always @(*) begin : quantum_log
    integer b;
    reg [QUANTUM_W-1:0] less;
    less = quantum_q - 1'b1;
    log_ceil = {SHIFT_W{1'b0}};
    for (b = 0; b < QUANTUM_W; b = b + 1) begin
      if (less[b]) log_ceil = b[SHIFT_W-1:0] + 1'b1;
    end
  end

  wire [SHIFT_W-1:0] start_shift = DIVIDEND_W[SHIFT_W-1:0] + log_ceil;
  // ones of the dividend above bit MULT_W: 2^(S - MULT_W) - 1 when S > MULT_W
  wire [QUANTUM_W-1:0] start_rem = (start_shift > MULT_W[SHIFT_W-1:0]) ?
      (({{(QUANTUM_W - 1) {1'b0}}, 1'b1} << (start_shift - MULT_W[SHIFT_W-1:0])) - 1'b1) :
      {QUANTUM_W{1'b0}};

  // STEP
  wire [COUNT_W-1:0] bit_index = count_q - 1'b1;
  wire dividend_bit = bit_index < shift_q;
  wire [REM_W-1:0] trial = {rem_q, dividend_bit};
  wire take = trial >= {1'b0, quantum_q};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REM_W-1:0] remainder = trial - {1'b0, quantum_q};  // below Q when taken
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= 1'b0;
      busy_q <= 1'b0;
      finish_q <= 1'b0;
      recip_done <= 1'b0;
      count_q <= {COUNT_W{1'b0}};
    end else begin
      recip_done <= finish_q && !recip_start;
      finish_q <= 1'b0;
      load_q <= recip_start;
      if (recip_start) begin
        busy_q <= 1'b0;
      end else if (load_q) begin
        busy_q  <= 1'b1;
        count_q <= MULT_W[COUNT_W-1:0];
      end else if (busy_q) begin
        count_q <= count_q - 1'b1;
        if (count_q == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
          busy_q   <= 1'b0;
          finish_q <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (recip_start) quantum_q <= recip_quantum;
    if (load_q) begin
      shift_q <= start_shift;
      rem_q <= start_rem;
      quot_q <= {MULT_W{1'b0}};
    end else if (busy_q) begin
      rem_q <= take ? remainder[QUANTUM_W-1:0] : trial[QUANTUM_W-1:0];
      quot_q <= {quot_q[MULT_W-2:0], take};
    end
    if (finish_q) begin
      recip_mult  <= quot_q + 1'b1;
      recip_shift <= shift_q;
    end
  end

endmodule
