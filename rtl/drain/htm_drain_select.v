// Class selection of one uplink: wire times, fit, deficits, eligibility and the pick.
module htm_drain_select (
    clk,
    rst_n,
    upl_wire_table,
    upl_wire_overhead,
    upl_wire_flush,
    csr_prio,
    csr_quantum,
    upl_blocked,
    upl_view_head_valid,
    upl_view_head_len,
    upl_view_head_ready,
    upl_view_next_valid,
    upl_view_next_len,
    ctx_view_ok,
    room_now_q,
    room_busy_eff,
    sel_pick_ok,
    upl_disp_ready,
    upl_disp_valid,
    disp_class_q,
    disp_wire_q
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  // The shared layout file declares constants that this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REL_W = 34;  // times modulo 2^34 ns, twice the longest slot
  localparam WIRE_W = 24;
  localparam NUM_MULTIPLES = 16;
  localparam MULT_W = 28;
  localparam DEF_W = 18;  // deficit in bytes, below quantum plus one frame

  input wire clk;
  input wire rst_n;
  input wire [NUM_MULTIPLES*MULT_W-1:0] upl_wire_table;
  input wire [7:0] upl_wire_overhead;
  input wire upl_wire_flush;
  input wire [NUM_CLASSES*PRIO_W-1:0] csr_prio;
  input wire [NUM_CLASSES*QUANTUM_W-1:0] csr_quantum;
  input wire [NUM_CLASSES-1:0] upl_blocked;
  input wire [NUM_CLASSES-1:0] upl_view_head_valid;
  input wire [NUM_CLASSES*LEN_W-1:0] upl_view_head_len;
  input wire [NUM_CLASSES-1:0] upl_view_head_ready;
  input wire [NUM_CLASSES-1:0] upl_view_next_valid;
  input wire [NUM_CLASSES*LEN_W-1:0] upl_view_next_len;
  input wire ctx_view_ok;
  input wire signed [REL_W-1:0] room_now_q;
  input wire signed [REL_W-1:0] room_busy_eff;
  input wire sel_pick_ok;  // the window allows a pick
  input wire upl_disp_ready;
  output reg upl_disp_valid;
  output reg [CLASS_W-1:0] disp_class_q;
  output reg [WIRE_W-1:0] disp_wire_q;

  localparam FAST_ROUNDS = 4;  // needs up to this many quanta come from the view in one cycle
  localparam NEED_W = 15;
  localparam [NEED_W-1:0] NEED_NEVER = {NEED_W{1'b1}};  // a zero quantum below the head
  localparam [NEED_W-1:0] NEED_FLOOR = FAST_ROUNDS + 1;  // the least need of a head beyond the view's sums
  localparam SUM_W = DEF_W + 2;
  localparam FOLD_W = DEF_W;
  localparam OVER_W = DEF_W + 1;
  localparam HOLD_W = 5;  // a class takes a new quantum at most once in 2^HOLD_W - 1 cycles

  reg [NUM_CLASSES-1:0] sel_elig_q;
  reg [NUM_CLASSES-1:0] sel_wait_q;  // eligible but for a head not yet ready, holds lower levels back
  reg [NUM_CLASSES*NUM_CLASSES-1:0] sel_above_q;  // bit c*8+d: class d has a higher PRIO than class c
  reg [NUM_CLASSES-1:0] sel_empty_q;
  reg [NUM_CLASSES-1:0] sel_here_q;  // the candidate is a ready frame of the context's row
  reg [WIRE_W-1:0] sel_wire_q[0:NUM_CLASSES-1];
  reg [LEN_W-1:0] sel_len_q[0:NUM_CLASSES-1];
  reg [CLASS_W-1:0] sel_rr_q;
  reg sel_cool_q;
  reg sel_turn_q;  // the class at the pointer has had its quantum
  reg [NUM_CLASSES-1:0] xfer_onehot_q1;  // class of the last dispatch, the cycle after it

  wire disp_xfer = upl_disp_valid && upl_disp_ready;
  integer c;
  integer d;
  integer j;

  // CANDIDATES
  // The view trails the table by two cycles, so a class dispatched last cycle shows its next frame.
  wire [NUM_CLASSES-1:0] cand_valid;
  wire [NUM_CLASSES*LEN_W-1:0] cand_len;
  wire [NUM_CLASSES-1:0] cand_known;
  wire [NUM_CLASSES*WIRE_W-1:0] cand_wire;
  wire [NUM_CLASSES-1:0] cand_shifted;
  wire [NUM_CLASSES-1:0] cand_ready;
  wire [NUM_CLASSES-1:0] cand_fits;
  wire [NUM_CLASSES*(FAST_ROUNDS+1)-1:0] cand_fast_le;  // bit c*(F+1)+k: the head fits the deficit plus k quanta

  // CLASS DEFICITS
  // The deficit of a class is def_q plus fold_q quanta. The quanta given by a pick are only counted, and
  // folded in one shift-add a cycle when the deficit itself is needed, after a head change that no dispatch
  // made or a quantum change. The quantum of the deficit and of the pair below is the class's own copy.
  reg [DEF_W-1:0] def_q[0:NUM_CLASSES-1];
  reg [FOLD_W-1:0] fold_q[0:NUM_CLASSES-1];
  reg [FOLD_W-1:0] fold_bits_q[0:NUM_CLASSES-1];  // quanta being folded, low bit next
  reg [DEF_W-1:0] fold_step_q[0:NUM_CLASSES-1];  // the quantum shifted to that bit
  reg [QUANTUM_W-1:0] pair_quantum_q[0:NUM_CLASSES-1];
  reg [HOLD_W-1:0] hold_q[0:NUM_CLASSES-1];
  reg [1:0] settle_q[0:NUM_CLASSES-1];  // cycles until the view's sums reflect def_q and the quantum
  reg [NUM_CLASSES-1:0] wait_disp_q;  // sent, the view does not show the frame behind yet
  reg [NUM_CLASSES-1:0] pick_sent_q;  // the sender of the pick in the cycle before
  reg [DEF_W-1:0] pick_def_q;  // and its new deficit, before the head is taken off
  reg [LEN_W-1:0] pick_len_q;  // the head to take off, zero where the pick had the deficit ready

  // NEED PAIRS
  // For the head of an established class, need_q quanta still to be given before the head fits and left_q
  // the deficit that the class keeps after sending it. A pick only subtracts from the needs, and a sender
  // takes its left as the new deficit. A need beyond the view's sums is a lower bound until the division
  // ends, and the quanta given meanwhile are taken off the bound.
  reg [NUM_CLASSES-1:0] est_q;
  reg [NUM_CLASSES-1:0] exact_q;
  reg [NEED_W-1:0] need_q[0:NUM_CLASSES-1];
  reg [DEF_W-1:0] left_q[0:NUM_CLASSES-1];
  reg [LEN_W-1:0] pair_len_q[0:NUM_CLASSES-1];
  reg [NEED_W-1:0] give[0:NUM_CLASSES-1];  // quanta given by the pick of the cycle before
  reg [NUM_CLASSES-1:0] give_any;
  reg [NUM_CLASSES-1:0] div_wait_q;
  reg [NUM_CLASSES-1:0] div_have_q;

  // the deficit plus 0 to FAST_ROUNDS quanta
  reg [SUM_W-1:0] fast_mult_q[0:NUM_CLASSES-1][0:FAST_ROUNDS];
  reg [SUM_W-1:0] fast_sum_q[0:NUM_CLASSES-1][0:FAST_ROUNDS];

  reg [NUM_CLASSES-1:0] div_start;
  wire [NUM_CLASSES-1:0] div_done;
  wire [NUM_CLASSES*NEED_W-1:0] div_rounds;
  wire [NUM_CLASSES*DEF_W-1:0] div_left;

  // RECIPROCALS
  // Each class keeps the reciprocal of its quantum, formed when it takes the quantum, so the last sender's
  // next head finds its need by a multiply.
  localparam SHIFT_W = 5;
  reg [NUM_CLASSES-1:0] recip_valid_q;
  reg [NUM_CLASSES-1:0] quantum_take;  // the class takes the quantum register's value
  wire [NUM_CLASSES-1:0] recip_done;
  wire [NUM_CLASSES*QUANTUM_W-1:0] recip_mult;
  wire [NUM_CLASSES*SHIFT_W-1:0] recip_shift;

  // WIRE OFFSET
  // The wire time multiplies add WIRE_OVERHEAD x TIME_PER_BYTE, with 2^16 - 1 for the round up, in place of
  // the overhead. The offset is built from the table and trails it by three cycles, so the caches stay
  // flushed for three more cycles after a rebuild and after reset.
  localparam OFFSET_W = 32;
  reg [MULT_W-1:0] ovh_high_q;  // high digit of the overhead times the time per byte
  reg [MULT_W-1:0] ovh_low_q;
  reg [OFFSET_W-1:0] ovh_product_q;
  reg [OFFSET_W-1:0] ovh_offset_q;
  reg [2:0] ovh_flush_q;

  always @(posedge clk) begin
    ovh_high_q <= upl_wire_table[upl_wire_overhead[7:4]*MULT_W+:MULT_W];
    ovh_low_q <= upl_wire_table[upl_wire_overhead[3:0]*MULT_W+:MULT_W];
    ovh_product_q <= {ovh_high_q, 4'd0} + {4'd0, ovh_low_q};
    ovh_offset_q <= ovh_product_q + 32'h0000_ffff;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovh_flush_q <= 3'b111;
    end else begin
      ovh_flush_q <= {ovh_flush_q[1:0], upl_wire_flush};
    end
  end

  wire wire_flush = upl_wire_flush || (ovh_flush_q != 3'b000);

  genvar g;
  genvar k;
  generate
    for (g = 0; g < NUM_CLASSES; g = g + 1) begin : g_class
      wire shifted = xfer_onehot_q1[g];
      assign cand_shifted[g] = shifted;
      assign cand_valid[g] = shifted ? upl_view_next_valid[g] : upl_view_head_valid[g];
      // a known frame behind the head is held in the table, so it is ready once it becomes the head
      assign cand_ready[g] = shifted || upl_view_head_ready[g];
      assign cand_len[g*LEN_W+:LEN_W] = shifted ? upl_view_next_len[g*LEN_W+:LEN_W] :
          upl_view_head_len[g*LEN_W+:LEN_W];

      wire [2*WIRE_W-1:0] way_wire;
      wire way_sel;

      htm_drain_wire u_wire (
          .clk            (clk),
          .rst_n          (rst_n),
          .wire_table     (upl_wire_table),
          .wire_offset    (ovh_offset_q),
          .wire_flush     (wire_flush),
          .wire_head_valid(upl_view_head_valid[g] && upl_view_head_ready[g] && ctx_view_ok),
          .wire_head_len  (upl_view_head_len[g*LEN_W+:LEN_W]),
          .wire_next_valid(upl_view_next_valid[g] && ctx_view_ok),
          .wire_next_len  (upl_view_next_len[g*LEN_W+:LEN_W]),
          .wire_shifted   (shifted),
          .wire_known     (cand_known[g]),
          .wire_ns        (cand_wire[g*WIRE_W+:WIRE_W]),
          .wire_way_ns    (way_wire),
          .wire_way_sel   (way_sel)
      );

      // Both cached wire times are checked against both rooms, which come from flops, and the length from the
      // view only picks one of the results. A room holds a wire time when it is not negative and either has a
      // bit above the wire time's width or reaches it in the low bits.
      wire now_neg = room_now_q[REL_W-1];
      wire busy_neg = room_busy_eff[REL_W-1];
      wire now_high = !now_neg && (|room_now_q[REL_W-2:WIRE_W]);
      wire busy_high = !busy_neg && (|room_busy_eff[REL_W-2:WIRE_W]);
      wire [3:0] low_fits;  // bit 2 x way + room, room 0 for now and 1 for busy

      for (k = 0; k < 4; k = k + 1) begin : g_fit
        htm_drain_add #(
            .WIDTH(WIRE_W)
        ) u_low_fit (
            .add_a   ((k % 2 == 1) ? room_busy_eff[WIRE_W-1:0] : room_now_q[WIRE_W-1:0]),
            .add_b   (~way_wire[(k/2)*WIRE_W+:WIRE_W]),
            .add_cin (1'b1),
            /* verilator lint_off PINCONNECTEMPTY */
            .add_sum ()
            /* verilator lint_on PINCONNECTEMPTY */,
            .add_cout(low_fits[k])
        );
      end

      wire way0_fits = (now_high || (!now_neg && low_fits[0])) && (busy_high || (!busy_neg && low_fits[1]));
      wire way1_fits = (now_high || (!now_neg && low_fits[2])) && (busy_high || (!busy_neg && low_fits[3]));
      assign cand_fits[g] = way_sel ? way1_fits : way0_fits;


      // The length from the view arrives late, so it meets only the low bits of each sum, and the high bits
      // less one come from flops.
      for (k = 0; k <= FAST_ROUNDS; k = k + 1) begin : g_fast
        wire low_ok;  // no borrow out of the low bits

        htm_drain_add #(
            .WIDTH(LEN_W)
        ) u_low (
            .add_a   (fast_sum_q[g][k][LEN_W-1:0]),
            .add_b   (~cand_len[g*LEN_W+:LEN_W]),
            .add_cin (1'b1),
            /* verilator lint_off PINCONNECTEMPTY */
            .add_sum ()
            /* verilator lint_on PINCONNECTEMPTY */,
            .add_cout(low_ok)
        );

        assign cand_fast_le[g*(FAST_ROUNDS+1)+k] = (fast_sum_q[g][k][SUM_W-1:LEN_W] != {(SUM_W - LEN_W) {1'b0}}) ||
            low_ok;
      end

      htm_drain_need #(
          .OVER_W   (OVER_W),
          .QUANTUM_W(QUANTUM_W),
          .ROUNDS_W (NEED_W),
          .LEFT_W   (DEF_W)
      ) u_need (
          .clk         (clk),
          .rst_n       (rst_n),
          .need_start  (div_start[g]),
          .need_over   ($signed({{(OVER_W - LEN_W) {1'b0}}, sel_len_q[g]} - {1'b0, def_q[g]})),
          .need_quantum(pair_quantum_q[g]),
          /* verilator lint_off PINCONNECTEMPTY */
          .need_busy   ()
          /* verilator lint_on PINCONNECTEMPTY */,
          .need_done   (div_done[g]),
          .need_rounds (div_rounds[g*NEED_W+:NEED_W]),
          .need_left   (div_left[g*DEF_W+:DEF_W])
      );

      htm_drain_recip #(
          .DIVIDEND_W(NEED_W),
          .QUANTUM_W (QUANTUM_W)
      ) u_recip (
          .clk          (clk),
          .rst_n        (rst_n),
          .recip_start  (quantum_take[g]),
          .recip_quantum(csr_quantum[g*QUANTUM_W+:QUANTUM_W]),
          .recip_done   (recip_done[g]),
          .recip_mult   (recip_mult[g*QUANTUM_W+:QUANTUM_W]),
          .recip_shift  (recip_shift[g*SHIFT_W+:SHIFT_W])
      );
    end
  endgenerate

  // VIEW SUMS
  // The deficit plus 0 to FAST_ROUNDS quanta, registered, so the view's length finds the need of a head up
  // to FAST_ROUNDS in the cycle it arrives. They trail def_q by a cycle and the quantum by two. A sender's
  // deficit is formed from the pick's registers, a cycle before def_q has it.
  wire [DEF_W-1:0] pick_def_net;
  wire [DEF_W-1:0] pick_def_less;
  reg pick_big_q;  // the pick was the last sender's with a need from the multiply
  reg [NUM_CLASSES-1:0] left_wait_q;  // the need and left from the multiply are written
  wire [DEF_W-1:0] big_left;

  htm_drain_add #(
      .WIDTH(DEF_W)
  ) u_pick_def (
      .add_a   (pick_def_q),
      .add_b   (~{{(DEF_W - LEN_W) {1'b0}}, pick_len_q}),
      .add_cin (1'b1),
      .add_sum (pick_def_less),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign pick_def_net = pick_big_q ? big_left : pick_def_less;

  always @(posedge clk) begin : view_mults
    reg [SUM_W-1:0] mult;
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      mult = {SUM_W{1'b0}};
      for (j = 0; j <= FAST_ROUNDS; j = j + 1) begin
        fast_mult_q[c][j] <= mult;
        mult = mult + {{(SUM_W - QUANTUM_W) {1'b0}}, pair_quantum_q[c]};
      end
    end
  end

  generate
    for (g = 0; g < NUM_CLASSES; g = g + 1) begin : g_sums
      wire [DEF_W-1:0] base = pick_sent_q[g] ? pick_def_net : def_q[g];
      for (k = 0; k <= FAST_ROUNDS; k = k + 1) begin : g_sum
        wire [SUM_W-1:0] sum;

        htm_drain_add #(
            .WIDTH(SUM_W)
        ) u_sum (
            .add_a   ({{(SUM_W - DEF_W) {1'b0}}, base}),
            .add_b   (fast_mult_q[g][k]),
            .add_cin (1'b0),
            .add_sum (sum),
            /* verilator lint_off PINCONNECTEMPTY */
            .add_cout()
            /* verilator lint_on PINCONNECTEMPTY */
        );

        always @(posedge clk) begin
          fast_sum_q[g][k] <= sum;
        end
      end
    end
  endgenerate

  // ELIGIBILITY
  reg [FAST_ROUNDS:0] fast_le_q[0:NUM_CLASSES-1];

  always @(posedge clk or negedge rst_n) begin : sel_elig
    reg elig_base;
    if (!rst_n) begin
      sel_elig_q  <= {NUM_CLASSES{1'b0}};
      sel_wait_q  <= {NUM_CLASSES{1'b0}};
      sel_empty_q <= {NUM_CLASSES{1'b0}};
      sel_here_q  <= {NUM_CLASSES{1'b0}};
    end else begin
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        elig_base = ctx_view_ok && cand_valid[c] && cand_known[c] && !upl_blocked[c] && cand_fits[c];
        sel_elig_q[c] <= elig_base && cand_ready[c];
        // The length of a head that is not ready is not known yet, so the wait cannot depend on the fit. In the
        // cycle after a dispatch the view already holds the frame behind the dispatched head if the table did,
        // because htm_qm takes a dispatch only once the output's previous fetch has its bank and shows a
        // returning fetch at once. A class just dispatched whose next is low therefore holds nothing back.
        // A ready head whose wire time is still being computed waits as well, or a lower level or the next
        // class of the level would be served in the cycles after the head moved up.
        sel_wait_q[c] <= ctx_view_ok && !upl_blocked[c] && ((upl_view_head_valid[c] && !cand_shifted[c] &&
            !upl_view_head_ready[c]) || (cand_valid[c] && cand_ready[c] && !cand_known[c]));
        // a low next only says that the frame behind the head is not fetched yet
        sel_empty_q[c] <= ctx_view_ok && !cand_shifted[c] && !upl_view_head_valid[c];
        sel_here_q[c] <= ctx_view_ok && cand_valid[c] && cand_ready[c];
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      sel_len_q[c]  <= cand_len[c*LEN_W+:LEN_W];
      sel_wire_q[c] <= cand_wire[c*WIRE_W+:WIRE_W];
      fast_le_q[c]  <= cand_fast_le[c*(FAST_ROUNDS+1)+:FAST_ROUNDS+1];
    end
  end

  // The registered view terms of a class describe its deficit exactly once the sums have settled, nothing is
  // left to fold and the frame behind a dispatch has been seen.
  reg [NUM_CLASSES-1:0] fresh_ok;
  reg [FAST_ROUNDS:0] fast_first[0:NUM_CLASSES-1];  // one-hot need up to FAST_ROUNDS
  reg [NUM_CLASSES-1:0] fast_known;
  reg [NEED_W-1:0] fast_need[0:NUM_CLASSES-1];
  reg [DEF_W-1:0] fast_sum_need[0:NUM_CLASSES-1];  // the deficit plus the quanta the head needs
  wire [NUM_CLASSES*DEF_W-1:0] fast_left_need;

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      fresh_ok[c] = sel_here_q[c] && !wait_disp_q[c] && (settle_q[c] == 2'd0) && (fold_q[c] == {FOLD_W{1'b0}}) &&
          (fold_bits_q[c] == {FOLD_W{1'b0}});
      fast_known[c] = |fast_le_q[c];
      fast_first[c] = fast_le_q[c] & ~{fast_le_q[c][FAST_ROUNDS-1:0], 1'b0};
      fast_need[c] = {NEED_W{1'b0}};
      fast_sum_need[c] = {DEF_W{1'b0}};
      for (j = 0; j <= FAST_ROUNDS; j = j + 1) begin
        fast_need[c] = fast_need[c] | (j[NEED_W-1:0] & {NEED_W{fast_first[c][j]}});
        fast_sum_need[c] = fast_sum_need[c] | (fast_sum_q[c][j][DEF_W-1:0] & {DEF_W{fast_first[c][j]}});
      end
    end
  end

  // The left of a head that fits within FAST_ROUNDS quanta is below the deficit plus one quantum, so the low
  // bits of the sum carry it.
  generate
    for (g = 0; g < NUM_CLASSES; g = g + 1) begin : g_left
      htm_drain_add #(
          .WIDTH(DEF_W)
      ) u_left (
          .add_a   (fast_sum_need[g]),
          .add_b   (~{{(DEF_W - LEN_W) {1'b0}}, sel_len_q[g]}),
          .add_cin (1'b1),
          .add_sum (fast_left_need[g*DEF_W+:DEF_W]),
          /* verilator lint_off PINCONNECTEMPTY */
          .add_cout()
          /* verilator lint_on PINCONNECTEMPTY */
      );
    end
  endgenerate

  // PRIORITY ORDER
  // The compares are registered, so a PRIO write takes effect a cycle late.
  always @(posedge clk or negedge rst_n) begin : prio_order
    if (!rst_n) begin
      sel_above_q <= {NUM_CLASSES * NUM_CLASSES{1'b0}};
    end else begin
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        for (d = 0; d < NUM_CLASSES; d = d + 1) begin
          sel_above_q[c*NUM_CLASSES+d] <= csr_prio[d*PRIO_W+:PRIO_W] > csr_prio[c*PRIO_W+:PRIO_W];
        end
      end
    end
  end

  // NEED COMPARES
  // Registered from the needs, so the pick compares none of them. turns_q is the quanta a class takes before
  // it sends when its turn starts, at least one, and one for a class without a pair. A class whose need was
  // written in the cycle before has stale compares and holds the pick.
  reg [NEED_W-1:0] turns_q[0:NUM_CLASSES-1];
  reg [NEED_W-1:0] turns_less_q[0:NUM_CLASSES-1];
  reg [NUM_CLASSES-1:0] turns_exact_q;  // an established pair with an exact need
  reg [NUM_CLASSES-1:0] turns_never_q;
  reg [FAST_ROUNDS+1:1] turns_above_q[0:NUM_CLASSES-1];  // bit j: more than j turns
  reg [NUM_CLASSES*NUM_CLASSES-1:0] turns_lt_q;  // bit c*8+d: class c takes fewer than class d
  reg [NUM_CLASSES-1:0] turns_stale_q;  // the need or the pair was written in the cycle before
  reg [DEF_W-1:0] send_def_q[0:NUM_CLASSES-1];  // the deficit after sending at a turn start
  reg [NEED_W-1:0] turns[0:NUM_CLASSES-1];

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      turns[c] = (!est_q[c] || (need_q[c] == {NEED_W{1'b0}})) ? {{(NEED_W - 1) {1'b0}}, 1'b1} : need_q[c];
    end
  end

  always @(posedge clk or negedge rst_n) begin : need_compares
    if (!rst_n) begin
      turns_exact_q <= {NUM_CLASSES{1'b0}};
      turns_never_q <= {NUM_CLASSES{1'b0}};
    end else begin
      turns_exact_q <= est_q & exact_q;
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        turns_never_q[c] <= est_q[c] && (need_q[c] == NEED_NEVER);
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      turns_q[c] <= turns[c];
      turns_less_q[c] <= turns[c] - 1'b1;
      for (j = 1; j <= FAST_ROUNDS + 1; j = j + 1) begin
        turns_above_q[c][j] <= turns[c] > j[NEED_W-1:0];
      end
      for (d = 0; d < NUM_CLASSES; d = d + 1) begin
        turns_lt_q[c*NUM_CLASSES+d] <= turns[c] < turns[d];
      end
      send_def_q[c] <= (need_q[c] == {NEED_W{1'b0}}) ? left_q[c] + {{(DEF_W - QUANTUM_W) {1'b0}}, pair_quantum_q[c]} :
          left_q[c];
    end
  end

  // LAST SENDER BY MULTIPLY
  // The head of the last sender arrives a cycle before the next pick. Its need beyond the view's sums is
  // ceil(X/Q) = floor(((X-1) x M + 2^S) / 2^S) for X = head - deficit, and its left is formed a cycle later.
  // Against the round, a limit per class is kept instead: the last sender's head needs fewer turns than
  // class d when it is below turns(d) quanta plus the deficit plus one less one quantum.
  // X - 1 and the reciprocal of the last sender are registered from the view. The pointer and the deficit
  // stay put for at least a cycle before the last sender is fresh, so the registers then hold its values.
  localparam PRODUCT_W = NEED_W + QUANTUM_W;

  // The last sender's deficit is registered as def_q takes it, from the sender's own update. Any other
  // change of def_q keeps the class from being fresh for two cycles, so the copy is never used stale.
  reg [DEF_W-1:0] rr_def_q;

  always @(posedge clk) begin
    rr_def_q <= pick_sent_q[sel_rr_q] ? pick_def_net : def_q[sel_rr_q];
  end

  wire [QUANTUM_W-1:0] rr_quantum = pair_quantum_q[sel_rr_q];
  reg [LEN_W-1:0] rr_len;
  integer rr_quantum_msb;
  reg [QUANTUM_W-1:0] rr_mult;
  reg [SHIFT_W-1:0] rr_shift;

  always @(*) begin
    rr_len   = {LEN_W{1'b0}};
    rr_mult  = {QUANTUM_W{1'b0}};
    rr_shift = {SHIFT_W{1'b0}};
    rr_quantum_msb = 0;
    for (c = 0; c < QUANTUM_W; c = c + 1) begin
      if (rr_quantum[c]) rr_quantum_msb = c;
    end
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      if (sel_rr_q == c[CLASS_W-1:0]) begin
        rr_len   = cand_len[c*LEN_W+:LEN_W];
        rr_mult  = recip_mult[c*QUANTUM_W+:QUANTUM_W];
        rr_shift = recip_shift[c*SHIFT_W+:SHIFT_W];
      end
    end
  end
  // X - 1 is used only where X is positive, and it is then below 2^NEED_W
  wire [NEED_W-1:0] rr_less;  // the arriving head less the deficit less one

  htm_drain_add #(
      .WIDTH(NEED_W)
  ) u_rr_less (
      .add_a   ({{(NEED_W - LEN_W) {1'b0}}, rr_len}),
      .add_b   (~rr_def_q[NEED_W-1:0]),
      .add_cin (1'b0),
      .add_sum (rr_less),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  reg [LEN_W-1:0] rr_len_q;
  reg [NEED_W-1:0] rr_dividend_q;
  reg [QUANTUM_W-1:0] rr_mult_q;
  reg [QUANTUM_W+1:0] rr_mult3_q;
  reg [SHIFT_W-1:0] rr_shift_q;
  reg [PRODUCT_W-1:0] rr_unit_q;  // 2^S, which adds the one of the need to the quotient

  always @(posedge clk) begin
    rr_dividend_q <= rr_less;
    rr_len_q <= rr_len;
    rr_mult_q <= rr_mult;
    rr_mult3_q <= {2'b00, rr_mult} + {1'b0, rr_mult, 1'b0};
    rr_shift_q <= rr_shift;
    rr_unit_q <= {{(PRODUCT_W - 1) {1'b0}}, 1'b1} << rr_shift;
  end

  wire [PRODUCT_W-1:0] rr_product;

  htm_drain_mult #(
      .A_W(NEED_W),
      .B_W(QUANTUM_W)
  ) u_rr_product (
      .mult_a      (rr_dividend_q),
      .mult_b      (rr_mult_q),
      .mult_b3     (rr_mult3_q),
      .mult_addend (rr_unit_q),
      .mult_late   ({PRODUCT_W{1'b0}}),
      .mult_product(rr_product)
  );

  // the need is below 2^NEED_W
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] rr_quotient = rr_product >> rr_shift_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NEED_W-1:0] rr_need = rr_quotient[NEED_W-1:0];

  // The quantum of the last sender and its triple are registered, as the pointer stays put for two cycles
  // after a pick.
  reg [QUANTUM_W-1:0] rr_quantum_q;
  reg [QUANTUM_W+1:0] rr_triple_q;
  localparam LIMIT_W = DEF_W + 2;
  reg [LIMIT_W-1:0] rr_offset_q;  // one less the quantum
  reg [NEED_W-1:0] rr_mask_q;  // bits of a need whose product with the quantum reaches 2^DEF_W
  reg [NEED_W-1:0] big_need_q;
  reg [NEED_W-1:0] apply_need_q;  // the same need, for the quanta given and the pair
  reg [DEF_W-1:0] big_over_q;
  reg [QUANTUM_W-1:0] big_quantum_q;
  reg [QUANTUM_W+1:0] big_triple_q;

  always @(posedge clk) begin
    rr_quantum_q <= rr_quantum;
    rr_triple_q <= {2'b00, rr_quantum} + {1'b0, rr_quantum, 1'b0};
    rr_offset_q <= {{(LIMIT_W - 1) {1'b0}}, 1'b1} - {{(LIMIT_W - QUANTUM_W) {1'b0}}, rr_quantum};
    for (c = 0; c < NEED_W; c = c + 1) begin
      rr_mask_q[c] <= (c + rr_quantum_msb >= DEF_W);
    end
    big_need_q <= rr_need;
    // The enable keeps synthesis from merging this copy with big_need_q. Every use follows a cycle in which
    // the last sender has its reciprocal.
    if (recip_valid_q[sel_rr_q]) apply_need_q <= rr_need;
    big_over_q <= {{(DEF_W - NEED_W) {1'b0}}, rr_dividend_q} + 1'b1;
  end

  // A copy for the left alone, which is used only after the last sender was fresh, keeps the limits' load
  // off the sender's deficit.
  always @(posedge clk) begin
    if (fresh_ok[sel_rr_q]) begin
      big_quantum_q <= rr_quantum;
      big_triple_q  <= {2'b00, rr_quantum} + {1'b0, rr_quantum, 1'b0};
    end
  end

  // the left is below the quantum, so the low bits of the product carry it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] big_given;
  /* verilator lint_on UNUSEDSIGNAL */

  htm_drain_mult #(
      .A_W(NEED_W),
      .B_W(QUANTUM_W)
  ) u_big_given (
      .mult_a      (big_need_q),
      .mult_b      (big_quantum_q),
      .mult_b3     (big_triple_q),
      .mult_addend ({PRODUCT_W{1'b0}}),
      .mult_late   ({PRODUCT_W{1'b0}}),
      .mult_product(big_given)
  );

  htm_drain_add #(
      .WIDTH(DEF_W)
  ) u_big_left (
      .add_a   (big_given[DEF_W-1:0]),
      .add_b   (~big_over_q),
      .add_cin (1'b1),
      .add_sum (big_left),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  reg [NUM_CLASSES-1:0] rr_high_q;  // the limit is beyond any head
  reg [LEN_W-1:0] rr_limit_q[0:NUM_CLASSES-1];

  // The need enters the multiply at once, the deficit a level later, and a class of one turn takes the
  // deficit plus one at the end. A need whose top bit and the quantum's add up to DEF_W or more gives a limit
  // beyond any head, and the others give limits below 2^LIMIT_W, so the sum is only that wide.

  generate
    for (g = 0; g < NUM_CLASSES; g = g + 1) begin : g_limit
      wire [LIMIT_W-1:0] product;
      wire one_turn = !est_q[g] || (need_q[g] == {NEED_W{1'b0}});
      wire need_high = (need_q[g] & rr_mask_q) != {NEED_W{1'b0}};
      wire [LIMIT_W-1:0] limit = one_turn ? {{(LIMIT_W - DEF_W) {1'b0}}, rr_def_q} + 1'b1 : product;

      htm_drain_mult #(
          .A_W (NEED_W),
          .B_W (QUANTUM_W),
          .LATE(1),
          .P_W (LIMIT_W)
      ) u_limit (
          .mult_a      (need_q[g]),
          .mult_b      (rr_quantum_q),
          .mult_b3     (rr_triple_q),
          .mult_addend (rr_offset_q),
          .mult_late   ({{(LIMIT_W - DEF_W) {1'b0}}, rr_def_q}),
          .mult_product(product)
      );

      always @(posedge clk) begin
        rr_high_q[g]  <= (!one_turn && need_high) || (|limit[LIMIT_W-1:LEN_W]);
        rr_limit_q[g] <= limit[LEN_W-1:0];
      end
    end
  endgenerate

  reg [NUM_CLASSES-1:0] rr_below;  // the last sender's head needs fewer turns than the class

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      rr_below[c] = rr_high_q[c] || (rr_len_q < rr_limit_q[c]);
    end
  end

  // PICK
  // Strict priority first, then deficit round robin among the classes of the top level. A waiting class keeps
  // its place, so the pick holds when the round robin comes to it.
  reg [NUM_CLASSES-1:0] pick_level;  // eligible or waiting, at the top level
  wire [NUM_CLASSES-1:0] sel_cand = sel_elig_q | sel_wait_q;
  wire pick_any = |pick_level;

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      pick_level[c] = sel_cand[c] && ((sel_cand & sel_above_q[c*NUM_CLASSES+:NUM_CLASSES]) == {NUM_CLASSES{1'b0}});
    end
  end

  wire pick_allowed = sel_pick_ok && !upl_disp_valid && !sel_cool_q;
  wire [NUM_CLASSES-1:0] rr_onehot = {{(NUM_CLASSES - 1) {1'b0}}, 1'b1} << sel_rr_q;

  // The class at the pointer whose turn goes on is the last sender. Its need comes from the view's sums, and
  // it sends again while its head fits the deficit. When its turn ends, the round starts at the class after
  // it, and it comes last.
  wire rr_turn = pick_level[sel_rr_q] && sel_turn_q;
  wire [NUM_CLASSES-1:0] round = rr_turn ? (pick_level & ~rr_onehot) : pick_level;
  wire round_single = (round & (round - 1'b1)) == {NUM_CLASSES{1'b0}};

  // ROUND
  // The sender of a round is the first class in round-robin order from the pointer with the fewest turns. A
  // waiting class counts one turn and has no exact need, so a round that comes to it holds.
  reg [NUM_CLASSES-1:0] round_first;
  reg [NUM_CLASSES*NUM_CLASSES-1:0] round_before;  // bit c*8+d: class d comes before class c
  reg [NUM_CLASSES*NUM_CLASSES-1:0] round_lt;

  always @(*) begin : round_search
    reg [CLASS_W-1:0] rank_c;
    reg [CLASS_W-1:0] rank_d;
    reg ok;
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      rank_c = c[CLASS_W-1:0] - sel_rr_q;
      for (d = 0; d < NUM_CLASSES; d = d + 1) begin
        rank_d = d[CLASS_W-1:0] - sel_rr_q;
        round_before[c*NUM_CLASSES+d] = rank_d < rank_c;
        round_lt[c*NUM_CLASSES+d] = sel_wait_q[c] ? (!sel_wait_q[d] && turns_above_q[d][1]) :
            (!sel_wait_q[d] && turns_lt_q[c*NUM_CLASSES+d]);
      end
    end
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      ok = round[c];
      for (d = 0; d < NUM_CLASSES; d = d + 1) begin
        if ((d != c) && round[d]) begin
          ok = ok && (round_before[c*NUM_CLASSES+d] ? round_lt[c*NUM_CLASSES+d] : !round_lt[d*NUM_CLASSES+c]);
        end
      end
      round_first[c] = ok;
    end
  end

  reg [CLASS_W-1:0] first_class;
  reg [NEED_W-1:0] first_turns;
  reg [NEED_W-1:0] first_turns_less;
  reg [FAST_ROUNDS+1:1] first_above;
  reg [DEF_W-1:0] first_def;
  reg first_exact;

  always @(*) begin
    first_class = {CLASS_W{1'b0}};
    first_turns = {NEED_W{1'b0}};
    first_turns_less = {NEED_W{1'b0}};
    first_above = {(FAST_ROUNDS + 1) {1'b0}};
    first_def = {DEF_W{1'b0}};
    first_exact = 1'b0;
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      first_class = first_class | (c[CLASS_W-1:0] & {CLASS_W{round_first[c]}});
      first_turns = first_turns | (turns_q[c] & {NEED_W{round_first[c]}});
      first_turns_less = first_turns_less | (turns_less_q[c] & {NEED_W{round_first[c]}});
      first_above = first_above | (turns_above_q[c] & {(FAST_ROUNDS + 1) {round_first[c] && !sel_wait_q[c]}});
      first_def = first_def | (send_def_q[c] & {DEF_W{round_first[c]}});
      first_exact = first_exact || (round_first[c] && turns_exact_q[c] && !turns_never_q[c] && !sel_wait_q[c]);
    end
  end

  wire round_stale = (round & turns_stale_q) != {NUM_CLASSES{1'b0}};

  // The last sender against the round: it sends before the first class of the round when it needs fewer turns.
  reg [FAST_ROUNDS:1] rr_first;  // a need of zero keeps the turn instead

  always @(*) begin
    for (j = 1; j <= FAST_ROUNDS; j = j + 1) begin
      rr_first[j] = fast_first[sel_rr_q][j];
    end
  end

  wire rr_fresh = fresh_ok[sel_rr_q] && sel_elig_q[sel_rr_q];
  wire rr_keep = fast_le_q[sel_rr_q][0];
  wire first_waiting = (round_first & sel_wait_q) != {NUM_CLASSES{1'b0}};
  wire rr_wins_fast = fast_known[sel_rr_q] && ((rr_first[FAST_ROUNDS:1] & first_above[FAST_ROUNDS:1]) != 0);
  // beyond the sums, once the division has given its exact need
  wire rr_pair = turns_exact_q[sel_rr_q] && !turns_stale_q[sel_rr_q];
  wire rr_wins_pair = !fast_known[sel_rr_q] && rr_pair && !turns_never_q[sel_rr_q] && !first_waiting &&
      turns_lt_q[sel_rr_q*NUM_CLASSES+first_class];
  wire rr_unknown = !fast_known[sel_rr_q] && !rr_pair && first_above[FAST_ROUNDS+1];
  // The multiply stands in for the division unless a bound from the division is still in the need.
  wire rr_big = recip_valid_q[sel_rr_q] && !fast_known[sel_rr_q] && (!est_q[sel_rr_q] || exact_q[sel_rr_q]);
  wire rr_wins_big = rr_big && !first_waiting && ((round_first & rr_below) != {NUM_CLASSES{1'b0}});

  // A class alone at its level sends at once. With a head larger than its deficit plus one quantum it keeps
  // no deficit, because it has no other class to weigh its rounds against.
  wire [CLASS_W-1:0] alone_class = rr_turn ? sel_rr_q : first_class;
  wire alone_fresh = fresh_ok[alone_class] && sel_elig_q[alone_class];
  wire alone_pair = turns_exact_q[alone_class] && !turns_stale_q[alone_class] && sel_elig_q[alone_class];
  wire alone_short = fast_le_q[alone_class][1];
  reg alone_ok;
  reg [DEF_W-1:0] alone_def;
  reg alone_less;  // the head is still to be taken off alone_def

  always @(*) begin
    alone_ok   = 1'b1;
    alone_def  = {DEF_W{1'b0}};
    alone_less = 1'b0;
    if (alone_fresh) begin
      if (alone_short) begin
        alone_def  = fast_sum_q[alone_class][1][DEF_W-1:0];
        alone_less = 1'b1;
      end
    end else if (alone_pair) begin
      if (!turns_above_q[alone_class][1]) alone_def = send_def_q[alone_class];
    end else if (turns_above_q[alone_class][1] && est_q[alone_class] && !turns_stale_q[alone_class] &&
                 sel_elig_q[alone_class]) begin
      // a bound of two turns or more is enough to know the head does not fit one quantum
      alone_def = {DEF_W{1'b0}};
    end else begin
      alone_ok = 1'b0;
    end
  end

  // DECISION
  localparam [1:0] SEND_RR = 2'd0;  // the last sender, starting a new turn
  localparam [1:0] SEND_FIRST = 2'd1;  // the first class of the round
  localparam [1:0] SEND_ALONE = 2'd2;
  localparam [1:0] SEND_KEEP = 2'd3;  // the turn of the last sender goes on

  reg pick_send;
  reg pick_big;
  reg [1:0] pick_kind;
  reg [CLASS_W-1:0] pick_class;
  reg [DEF_W-1:0] pick_def;
  reg pick_less;  // the sender's head is still to be taken off pick_def
  reg [NEED_W-1:0] pick_turns;  // quanta given to the classes before the sender
  reg [NEED_W-1:0] pick_turns_less;  // and to those after it

  always @(*) begin
    pick_send = 1'b0;
    pick_big = 1'b0;
    pick_kind = SEND_FIRST;
    pick_class = first_class;
    pick_def = first_def;
    pick_less = 1'b0;
    pick_turns = first_turns;
    pick_turns_less = first_turns_less;
    if (rr_turn) begin
      if (rr_fresh) begin
        if (rr_keep) begin
          pick_send = 1'b1;
          pick_kind = SEND_KEEP;
          pick_class = sel_rr_q;
          pick_def = fast_sum_q[sel_rr_q][0][DEF_W-1:0];
          pick_less = 1'b1;
        end else if (round == {NUM_CLASSES{1'b0}}) begin
          pick_send = 1'b1;
          pick_kind = SEND_ALONE;
          pick_class = sel_rr_q;
          pick_def = alone_def;
          pick_less = alone_less;
        end else if (!round_stale) begin
          if (rr_wins_fast) begin
            pick_send = 1'b1;
            pick_kind = SEND_RR;
            pick_class = sel_rr_q;
            pick_def = fast_sum_need[sel_rr_q];
            pick_less = 1'b1;
            pick_turns = fast_need[sel_rr_q];
          end else if (rr_wins_pair) begin
            pick_send = 1'b1;
            pick_kind = SEND_RR;
            pick_class = sel_rr_q;
            pick_def = send_def_q[sel_rr_q];
            pick_turns = turns_q[sel_rr_q];
          end else if (rr_wins_big) begin
            pick_send = 1'b1;
            pick_big = 1'b1;
            pick_kind = SEND_RR;
            pick_class = sel_rr_q;
            pick_def = {DEF_W{1'b0}};
          end else if (!rr_unknown || rr_big) begin
            pick_send = first_exact;
          end
        end
      end
    end else if (round_single) begin
      pick_send = alone_ok;
      pick_kind = SEND_ALONE;
      pick_def = alone_def;
      pick_less = alone_less;
    end else begin
      pick_send = first_exact && !round_stale;
    end
  end

  // LEVEL POINTERS
  // Every level keeps its own last sender, so a pick at a higher level leaves the turn of a lower level as it
  // was. When the pointer is not at the top level, the last sender of the top level is loaded in a cycle
  // without a pick. A level that has none starts its round at its lowest class with no turn.
  reg [NUM_CLASSES-1:0] level_last_q;  // the last sender of its level
  reg [NUM_CLASSES-1:0] level_top;  // classes at the PRIO of the top level
  reg [CLASS_W-1:0] level_low;  // the lowest class of the top level
  reg [CLASS_W-1:0] level_ptr;
  reg level_ptr_found;
  wire [NUM_CLASSES-1:0] rr_higher = sel_above_q[sel_rr_q*NUM_CLASSES+:NUM_CLASSES];
  reg [NUM_CLASSES-1:0] rr_lower;  // classes with a lower PRIO than the pointer's

  always @(*) begin : level_pointer
    integer low_index;
    integer rr_index;
    level_low = {CLASS_W{1'b0}};
    for (c = NUM_CLASSES - 1; c >= 0; c = c - 1) begin
      if (pick_level[c]) level_low = c[CLASS_W-1:0];
    end
    low_index = {{(32 - CLASS_W) {1'b0}}, level_low};
    rr_index  = {{(32 - CLASS_W) {1'b0}}, sel_rr_q};
    for (d = 0; d < NUM_CLASSES; d = d + 1) begin
      level_top[d] = !sel_above_q[low_index*NUM_CLASSES+d] && !sel_above_q[d*NUM_CLASSES+low_index];
      rr_lower[d]  = sel_above_q[d*NUM_CLASSES+rr_index];
    end
    level_ptr = level_low;
    level_ptr_found = 1'b0;
    for (c = NUM_CLASSES - 1; c >= 0; c = c - 1) begin
      if (level_last_q[c] && level_top[c]) begin
        level_ptr = c[CLASS_W-1:0];
        level_ptr_found = 1'b1;
      end
    end
  end

  // from flops: no class of the row above the pointer and one that is not below it
  wire rr_at_top = ((sel_cand & rr_higher) == {NUM_CLASSES{1'b0}}) && ((sel_cand & ~rr_lower) != {NUM_CLASSES{1'b0}});
  wire rr_move = pick_any && !rr_at_top;
  // The pick waits for the load only where the level's own last sender can change the round, which needs a
  // second class of the level beside it.
  wire level_alone = ((pick_level & (pick_level - 1'b1)) == {NUM_CLASSES{1'b0}});
  wire rr_hold = !rr_at_top && ((pick_level & level_last_q) != {NUM_CLASSES{1'b0}}) && !level_alone;

  wire pick_go = pick_allowed && pick_any && pick_send && !rr_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_last_q <= {NUM_CLASSES{1'b0}};
    end else if (pick_go) begin
      level_last_q <= (level_last_q & ~level_top) | ({{(NUM_CLASSES - 1) {1'b0}}, 1'b1} << pick_class);
    end
  end

  // Quanta given by the pick, applied in the next cycle from the pick's registers. Every class of the round
  // before the sender gets its turns, and every class after it, the last sender included, one quantum less.
  reg [NUM_CLASSES-1:0] give_more;
  reg [NUM_CLASSES-1:0] give_less;
  reg [NUM_CLASSES-1:0] give_more_q;
  reg [NUM_CLASSES-1:0] give_less_q;
  reg [NEED_W-1:0] give_turns_q;
  reg [NEED_W-1:0] give_turns_less_q;

  always @(*) begin : pick_gives
    reg ahead;  // the class comes before the first class of the round
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      ahead = 1'b0;
      for (d = 0; d < NUM_CLASSES; d = d + 1) begin
        ahead = ahead || (round_first[d] && round_before[d*NUM_CLASSES+c]);
      end
      give_more[c] = 1'b0;
      give_less[c] = 1'b0;
      if (pick_kind == SEND_RR) begin
        give_more[c] = round[c];
      end else if (pick_kind == SEND_FIRST) begin
        give_more[c] = round[c] && !round_first[c] && ahead;
        give_less[c] = (round[c] && !round_first[c] && !ahead) || (rr_turn && rr_onehot[c]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      give_more_q <= {NUM_CLASSES{1'b0}};
      give_less_q <= {NUM_CLASSES{1'b0}};
    end else begin
      give_more_q <= pick_go ? give_more : {NUM_CLASSES{1'b0}};
      give_less_q <= pick_go ? give_less : {NUM_CLASSES{1'b0}};
    end
  end

  always @(posedge clk) begin
    give_turns_q <= pick_turns;
    give_turns_less_q <= pick_turns_less;
  end

  // A pick by the multiply gives the need registered from it, a cycle after the pick.
  wire [NEED_W-1:0] give_turns = pick_big_q ? apply_need_q : give_turns_q;

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      give[c] = (give_turns & {NEED_W{give_more_q[c]}}) | (give_turns_less_q & {NEED_W{give_less_q[c]}});
      give_any[c] = (give[c] != {NEED_W{1'b0}});
    end
  end

  // The given quanta leave the need and join the count as prefix adds, behind the pick's registers. A need
  // from the multiply is written a cycle after its pair is set up, so gives in that cycle start from it.
  reg [NUM_CLASSES*NEED_W-1:0] need_now;
  wire [NUM_CLASSES*NEED_W-1:0] need_less;

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      need_now[c*NEED_W+:NEED_W] = left_wait_q[c] ? apply_need_q : need_q[c];
    end
  end

  wire [NUM_CLASSES*FOLD_W-1:0] fold_more;

  generate
    for (g = 0; g < NUM_CLASSES; g = g + 1) begin : g_give
      htm_drain_add #(
          .WIDTH(NEED_W)
      ) u_need_less (
          .add_a   (need_now[g*NEED_W+:NEED_W]),
          .add_b   (~give[g]),
          .add_cin (1'b1),
          .add_sum (need_less[g*NEED_W+:NEED_W]),
          /* verilator lint_off PINCONNECTEMPTY */
          .add_cout()
          /* verilator lint_on PINCONNECTEMPTY */
      );

      htm_drain_add #(
          .WIDTH(FOLD_W)
      ) u_fold_more (
          .add_a   (fold_q[g]),
          .add_b   ({{(FOLD_W - NEED_W) {1'b0}}, give[g]}),
          .add_cin (1'b0),
          .add_sum (fold_more[g*FOLD_W+:FOLD_W]),
          /* verilator lint_off PINCONNECTEMPTY */
          .add_cout()
          /* verilator lint_on PINCONNECTEMPTY */
      );
    end
  endgenerate

  // CLASS STATE
  // A pair is established from the registered view terms once they describe the deficit exactly, or from the
  // division when the head needs more than FAST_ROUNDS quanta. A length that differs from the pair's head,
  // an empty class and a sender drop the pair.
  reg [NUM_CLASSES-1:0] quantum_moved_q;  // the register differs and the last change is old enough
  reg [NUM_CLASSES-1:0] establish;
  reg [NUM_CLASSES-1:0] pick_sends;
  reg [NUM_CLASSES-1:0] div_apply;  // a division result is taken
  reg [NUM_CLASSES-1:0] mult_apply;  // the pair is established from the multiply

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      quantum_take[c] = quantum_moved_q[c] && !est_q[c] && (fold_q[c] == {FOLD_W{1'b0}}) &&
          (fold_bits_q[c] == {FOLD_W{1'b0}}) && !give_any[c];
      pick_sends[c] = pick_go && (pick_class == c[CLASS_W-1:0]);
      // From flops, to keep the pick off the divider's load. A division started in the cycle of a send is
      // dropped with the pair.
      establish[c] = !est_q[c] && fresh_ok[c] && !quantum_moved_q[c] && !sel_empty_q[c] &&
          !give_any[c];
      mult_apply[c] = establish[c] && !fast_known[c] && recip_valid_q[c] && (sel_rr_q == c[CLASS_W-1:0]);
      div_start[c] = establish[c] && !fast_known[c] && !mult_apply[c] && (pair_quantum_q[c] != {QUANTUM_W{1'b0}});
      div_apply[c] = div_wait_q[c] && div_have_q[c] && !give_any[c];
    end
  end

  always @(posedge clk or negedge rst_n) begin : class_state
    reg fold_idle;
    if (!rst_n) begin
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        def_q[c] <= {DEF_W{1'b0}};
        fold_q[c] <= {FOLD_W{1'b0}};
        fold_bits_q[c] <= {FOLD_W{1'b0}};
        fold_step_q[c] <= {DEF_W{1'b0}};
        pair_quantum_q[c] <= {QUANTUM_W{1'b0}};
        hold_q[c] <= {HOLD_W{1'b1}};
        settle_q[c] <= 2'd0;
      end
      wait_disp_q <= {NUM_CLASSES{1'b0}};
      est_q <= {NUM_CLASSES{1'b0}};
      div_wait_q <= {NUM_CLASSES{1'b0}};
      div_have_q <= {NUM_CLASSES{1'b0}};
      turns_stale_q <= {NUM_CLASSES{1'b0}};
      quantum_moved_q <= {NUM_CLASSES{1'b0}};
      recip_valid_q <= {NUM_CLASSES{1'b0}};
      left_wait_q <= {NUM_CLASSES{1'b0}};
    end else begin
      left_wait_q <= mult_apply;
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        if (quantum_take[c]) recip_valid_q[c] <= 1'b0;
        else if (recip_done[c]) recip_valid_q[c] <= (pair_quantum_q[c] != {QUANTUM_W{1'b0}});
      end
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        quantum_moved_q[c] <= (csr_quantum[c*QUANTUM_W+:QUANTUM_W] != pair_quantum_q[c]) && (&hold_q[c]) &&
            !quantum_take[c];
        turns_stale_q[c] <= left_wait_q[c];
        if (settle_q[c] != 2'd0) settle_q[c] <= settle_q[c] - 1'b1;
        if (!(&hold_q[c])) hold_q[c] <= hold_q[c] + 1'b1;
        if (xfer_onehot_q1[c]) wait_disp_q[c] <= 1'b0;
        if (div_done[c] && div_wait_q[c]) div_have_q[c] <= 1'b1;
        fold_idle = (fold_q[c] == {FOLD_W{1'b0}}) && (fold_bits_q[c] == {FOLD_W{1'b0}});

        if (pick_sent_q[c]) begin
          // The sender's deficit is exact, and its next head is found from the view. The update is a cycle
          // behind the pick, to keep the pick off the enables of the class state, and the sums already have
          // the deficit.
          def_q[c] <= pick_def_net;
          fold_q[c] <= {FOLD_W{1'b0}};
          fold_bits_q[c] <= {FOLD_W{1'b0}};
          // a quantum taken in the cycle of the pick is not in the sums yet
          settle_q[c] <= (settle_q[c] > 2'd1) ? settle_q[c] - 1'b1 : 2'd1;
          wait_disp_q[c] <= 1'b1;
          est_q[c] <= 1'b0;
          div_wait_q[c] <= 1'b0;
          div_have_q[c] <= 1'b0;
          turns_stale_q[c] <= 1'b1;
        end else if (sel_empty_q[c]) begin
          // an empty class loses its deficit
          if ((def_q[c] != {DEF_W{1'b0}}) || !fold_idle) begin
            def_q[c] <= {DEF_W{1'b0}};
            fold_q[c] <= {FOLD_W{1'b0}};
            fold_bits_q[c] <= {FOLD_W{1'b0}};
            settle_q[c] <= 2'd2;
          end
          if (est_q[c]) turns_stale_q[c] <= 1'b1;
          est_q[c] <= 1'b0;
          div_wait_q[c] <= 1'b0;
          div_have_q[c] <= 1'b0;
        end else begin
          // quanta given by the last pick
          if (give_any[c]) begin
            if (pair_quantum_q[c] != {QUANTUM_W{1'b0}}) fold_q[c] <= fold_more[c*FOLD_W+:FOLD_W];
            turns_stale_q[c] <= 1'b1;
          end

          // fold the counted quanta into the deficit, low bit first
          if (fold_bits_q[c] != {FOLD_W{1'b0}}) begin
            if (fold_bits_q[c][0]) def_q[c] <= def_q[c] + fold_step_q[c];
            fold_bits_q[c] <= fold_bits_q[c] >> 1;
            fold_step_q[c] <= fold_step_q[c] << 1;
            settle_q[c] <= 2'd2;
          end else if (!est_q[c] && (fold_q[c] != {FOLD_W{1'b0}}) && !give_any[c]) begin
            fold_bits_q[c] <= fold_q[c];
            fold_step_q[c] <= {{(DEF_W - QUANTUM_W) {1'b0}}, pair_quantum_q[c]};
            fold_q[c] <= {FOLD_W{1'b0}};
          end

          // A new quantum drops the pair, the deficit is folded with the old one, and the pair is found again
          // with the new one. Changes of one class are at least 2^HOLD_W - 1 cycles apart, so quantum writes
          // in quick succession cannot keep a class from its pair.
          if (quantum_moved_q[c]) begin
            if (est_q[c]) turns_stale_q[c] <= 1'b1;
            est_q[c] <= 1'b0;
            div_wait_q[c] <= 1'b0;
            div_have_q[c] <= 1'b0;
          end else if (est_q[c] && sel_here_q[c] && (sel_len_q[c] != pair_len_q[c])) begin
            // the head changed without a dispatch
            est_q[c] <= 1'b0;
            div_wait_q[c] <= 1'b0;
            div_have_q[c] <= 1'b0;
            turns_stale_q[c] <= 1'b1;
          end else if (establish[c]) begin
            est_q[c] <= 1'b1;
            turns_stale_q[c] <= 1'b1;
            div_have_q[c] <= 1'b0;
            div_wait_q[c] <= div_start[c];
          end else if (div_apply[c]) begin
            div_wait_q[c] <= 1'b0;
            div_have_q[c] <= 1'b0;
            turns_stale_q[c] <= 1'b1;
          end
        end

        // A class takes a new quantum once its deficit is folded in the old one, and an empty class at once.
        // A sender does not take it in the cycle its new deficit is written, and takes it later.
        if (quantum_take[c] && !pick_sent_q[c]) begin
          pair_quantum_q[c] <= csr_quantum[c*QUANTUM_W+:QUANTUM_W];
          hold_q[c] <= {HOLD_W{1'b0}};
          settle_q[c] <= 2'd3;
        end
      end
    end
  end

  // PAIR VALUES
  // Written apart from the pick, so the pick reaches only the flags above. Values written in the cycle of a
  // send or of a dropped pair are not used.
  always @(posedge clk or negedge rst_n) begin : pair_values
    if (!rst_n) begin
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        need_q[c] <= {NEED_W{1'b0}};
        left_q[c] <= {DEF_W{1'b0}};
        pair_len_q[c] <= {LEN_W{1'b0}};
      end
      exact_q <= {NUM_CLASSES{1'b0}};
    end else begin
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        if (left_wait_q[c]) begin
          need_q[c] <= apply_need_q;
          left_q[c] <= big_left;
        end
        if (give_any[c]) begin
          if (need_now[c*NEED_W+:NEED_W] != NEED_NEVER) need_q[c] <= need_less[c*NEED_W+:NEED_W];
        end else if (establish[c]) begin
          pair_len_q[c] <= sel_len_q[c];
          if (fast_known[c]) begin
            need_q[c]  <= fast_need[c];
            left_q[c]  <= fast_left_need[c*DEF_W+:DEF_W];
            exact_q[c] <= 1'b1;
          end else if (pair_quantum_q[c] == {QUANTUM_W{1'b0}}) begin
            need_q[c]  <= NEED_NEVER;
            left_q[c]  <= {DEF_W{1'b0}};
            exact_q[c] <= 1'b1;
          end else if (mult_apply[c]) begin
            exact_q[c] <= 1'b1;
          end else begin
            need_q[c]  <= NEED_FLOOR;
            exact_q[c] <= 1'b0;
          end
        end else if (div_apply[c]) begin
          // the bound less the quanta given since the division started
          need_q[c] <= div_rounds[c*NEED_W+:NEED_W] - NEED_FLOOR + need_q[c];
          left_q[c] <= div_left[c*DEF_W+:DEF_W];
          exact_q[c] <= 1'b1;
        end
      end
    end
  end

  // DISPATCH
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upl_disp_valid <= 1'b0;
      disp_class_q <= {CLASS_W{1'b0}};
      disp_wire_q <= {WIRE_W{1'b0}};
      sel_rr_q <= {CLASS_W{1'b0}};
      sel_cool_q <= 1'b0;
      sel_turn_q <= 1'b0;
      xfer_onehot_q1 <= {NUM_CLASSES{1'b0}};
      pick_sent_q <= {NUM_CLASSES{1'b0}};
      pick_big_q <= 1'b0;
      pick_def_q <= {DEF_W{1'b0}};
      pick_len_q <= {LEN_W{1'b0}};
    end else begin
      pick_sent_q <= pick_sends;
      pick_big_q <= pick_go && pick_big;
      pick_def_q <= pick_def;
      pick_len_q <= pick_less ? sel_len_q[pick_class] : {LEN_W{1'b0}};
      xfer_onehot_q1 <= disp_xfer ? ({{(NUM_CLASSES - 1) {1'b0}}, 1'b1} << disp_class_q) : {NUM_CLASSES{1'b0}};
      sel_cool_q <= pick_go || disp_xfer;
      if (disp_xfer) begin
        upl_disp_valid <= 1'b0;
      end
      if (pick_go) begin
        upl_disp_valid <= 1'b1;
        disp_class_q <= pick_class;
        disp_wire_q <= sel_wire_q[pick_class];
        sel_rr_q <= pick_class;
        sel_turn_q <= 1'b1;
      end else if (rr_move) begin
        sel_rr_q <= level_ptr;
        sel_turn_q <= level_ptr_found;
      end
    end
  end

endmodule
