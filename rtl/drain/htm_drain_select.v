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

  reg [NUM_CLASSES-1:0] sel_elig_q;
  reg [NUM_CLASSES-1:0] sel_wait_q;  // eligible but for a head not yet ready, holds lower levels back
  reg [NUM_CLASSES-1:0] sel_def_ok_q;
  reg [NUM_CLASSES-1:0] sel_turn_ok_q;  // the head fits the deficit plus a new quantum
  reg [DEF_W-1:0] sel_turn_left_q[0:NUM_CLASSES-1];  // deficit plus quantum less the head
  reg [DEF_W-1:0] sel_turn_sum_q[0:NUM_CLASSES-1];  // deficit plus quantum
  reg [DEF_W-1:0] sel_def_left_q[0:NUM_CLASSES-1];  // deficit less the head
  reg [NUM_CLASSES*NUM_CLASSES-1:0] sel_above_q;  // bit c*8+d: class d has a higher PRIO than class c
  reg [NUM_CLASSES-1:0] sel_empty_q;
  reg [WIRE_W-1:0] sel_wire_q[0:NUM_CLASSES-1];
  reg [LEN_W-1:0] sel_len_q[0:NUM_CLASSES-1];
  reg [DEF_W-1:0] sel_deficit_q[0:NUM_CLASSES-1];
  reg [CLASS_W-1:0] sel_rr_q;
  reg sel_cool_q;
  reg sel_turn_q;  // the class at the pointer has had its quantum
  reg [NUM_CLASSES-1:0] xfer_onehot_q1;  // class of the last dispatch, the cycle after it

  wire disp_xfer = upl_disp_valid && upl_disp_ready;
  integer c;

  // CANDIDATES
  // The view trails the table by two cycles, so a class dispatched last cycle shows its next frame.
  wire [NUM_CLASSES-1:0] cand_valid;
  wire [NUM_CLASSES*LEN_W-1:0] cand_len;
  wire [NUM_CLASSES-1:0] cand_known;
  wire [NUM_CLASSES*WIRE_W-1:0] cand_wire;
  wire [NUM_CLASSES-1:0] cand_shifted;
  wire [NUM_CLASSES-1:0] cand_ready;
  wire [NUM_CLASSES-1:0] cand_fits;
  wire [NUM_CLASSES*DEF_W-1:0] cand_turn_left;
  wire [NUM_CLASSES*DEF_W-1:0] cand_def_left;
  wire [NUM_CLASSES-1:0] cand_turn_ok;
  wire [NUM_CLASSES-1:0] cand_def_ok;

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

  // DEFICIT TERMS
  // The length from the view arrives late, so it only meets the low bits of the deficit and of the deficit
  // plus a quantum, and the high bits less one come from flops. Those follow the deficit a cycle late, which
  // matters only for a pick in the second cycle after a write. Such a pick starts a new turn of a class whose
  // head did not fit the last one, and it finds the head still not fitting.
  localparam HIGH_W = DEF_W - LEN_W;
  reg [DEF_W:0] turn_sum_q[0:NUM_CLASSES-1];  // deficit plus quantum
  reg [HIGH_W-1:0] turn_high_less_q[0:NUM_CLASSES-1];
  reg [HIGH_W-1:0] def_high_less_q[0:NUM_CLASSES-1];

  always @(posedge clk) begin : deficit_terms
    reg [DEF_W:0] sum;
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      sum = {1'b0, sel_empty_q[c] ? {DEF_W{1'b0}} : sel_deficit_q[c]} +
          {{(DEF_W + 1 - QUANTUM_W) {1'b0}}, csr_quantum[c*QUANTUM_W+:QUANTUM_W]};
      turn_sum_q[c] <= sum;
      turn_high_less_q[c] <= sum[DEF_W-1:LEN_W] - 1'b1;
      def_high_less_q[c] <= sel_deficit_q[c][DEF_W-1:LEN_W] - 1'b1;
    end
  end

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

      wire [LEN_W:0] turn_low = {1'b0, turn_sum_q[g][LEN_W-1:0]} - {1'b0, cand_len[g*LEN_W+:LEN_W]};
      wire [HIGH_W-1:0] turn_high = turn_sum_q[g][DEF_W-1:LEN_W];
      wire [LEN_W:0] def_low = {1'b0, sel_deficit_q[g][LEN_W-1:0]} - {1'b0, cand_len[g*LEN_W+:LEN_W]};
      wire [HIGH_W-1:0] def_high = sel_deficit_q[g][DEF_W-1:LEN_W];
      assign cand_turn_left[g*DEF_W+:DEF_W] = {
        turn_low[LEN_W] ? turn_high_less_q[g] : turn_high, turn_low[LEN_W-1:0]
      };
      assign cand_turn_ok[g] = turn_sum_q[g][DEF_W] || (turn_high != {HIGH_W{1'b0}}) || !turn_low[LEN_W];
      assign cand_def_left[g*DEF_W+:DEF_W] = {
        def_low[LEN_W] ? def_high_less_q[g] : def_high, def_low[LEN_W-1:0]
      };
      assign cand_def_ok[g] = (def_high != {HIGH_W{1'b0}}) || !def_low[LEN_W];
    end
  endgenerate

  // ELIGIBILITY
  always @(posedge clk or negedge rst_n) begin : sel_elig
    reg elig_base;
    if (!rst_n) begin
      sel_elig_q <= {NUM_CLASSES{1'b0}};
      sel_wait_q <= {NUM_CLASSES{1'b0}};
      sel_def_ok_q <= {NUM_CLASSES{1'b0}};
      sel_turn_ok_q <= {NUM_CLASSES{1'b0}};
      sel_empty_q <= {NUM_CLASSES{1'b0}};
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
        sel_def_ok_q[c] <= cand_def_ok[c];
        sel_turn_ok_q[c] <= cand_turn_ok[c];
        // a low next only says that the frame behind the head is not fetched yet
        sel_empty_q[c] <= ctx_view_ok && !cand_shifted[c] && !upl_view_head_valid[c];
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      sel_len_q[c] <= cand_len[c*LEN_W+:LEN_W];
      sel_wire_q[c] <= cand_wire[c*WIRE_W+:WIRE_W];
      sel_turn_left_q[c] <= cand_turn_left[c*DEF_W+:DEF_W];
      sel_turn_sum_q[c] <= turn_sum_q[c][DEF_W-1:0];
      sel_def_left_q[c] <= cand_def_left[c*DEF_W+:DEF_W];
    end
  end

  // PRIORITY ORDER
  // The compares are registered, so a PRIO write takes effect a cycle late. A write that changes the classes
  // of the top level restarts the search of empty rounds.
  always @(posedge clk or negedge rst_n) begin : prio_order
    integer d;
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

  // PICK
  // Strict priority first, then deficit round robin among the classes of the top level. A class that waits for
  // its head or its wire time keeps its place, so the pick holds when the round robin comes to it.
  reg [NUM_CLASSES-1:0] pick_level;  // eligible or waiting, at the top level
  reg [CLASS_W-1:0] pick_class;
  wire [NUM_CLASSES-1:0] sel_cand = sel_elig_q | sel_wait_q;
  wire pick_any = |pick_level;

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      pick_level[c] = sel_cand[c] && ((sel_cand & sel_above_q[c*NUM_CLASSES+:NUM_CLASSES]) == {NUM_CLASSES{1'b0}});
    end
    pick_class = {CLASS_W{1'b0}};
    for (c = NUM_CLASSES - 1; c >= 0; c = c - 1) begin
      if (pick_level[c]) begin
        pick_class = c[CLASS_W-1:0];
      end
    end
    for (c = NUM_CLASSES - 1; c >= 0; c = c - 1) begin
      if (pick_level[c] && (c[CLASS_W-1:0] >= sel_rr_q)) begin
        pick_class = c[CLASS_W-1:0];
      end
    end
  end

  wire [NUM_CLASSES-1:0] level_elig = pick_level & sel_elig_q;
  wire [NUM_CLASSES-1:0] level_wait = pick_level & sel_wait_q;
  reg sel_settle_q;  // a deficit written without a dispatch, not yet in the fits

  // The eligibility is registered, so in the first cycle of a new view it still reflects the old one, from
  // before a restore or of the previous row. The view age holds the pick back for that cycle. The fits and
  // the deficit sums reach a written deficit two cycles late, so a pick that writes one without a dispatch
  // holds the pick back for a second cycle.
  wire pick_allowed = sel_pick_ok && !upl_disp_valid && !sel_cool_q && !sel_settle_q;
  wire pick_hold = sel_wait_q[pick_class];

  // A class alone at its level that has run out of deficit starts its next turn at once, as the round would.
  wire pick_single = ((pick_level & (pick_level - 1'b1)) == {NUM_CLASSES{1'b0}});
  wire pick_new_turn = (pick_class != sel_rr_q) || !sel_turn_q || (!sel_def_ok_q[pick_class] && pick_single);
  wire pick_keep = !pick_new_turn && sel_def_ok_q[pick_class];  // the turn goes on with the next head

  // NEXT TURN
  // A turn that starts or ends goes round the level from the pointer, or from the class after it when the
  // class at the pointer ends its turn. Every class passed gets its quantum, and the first whose head fits its
  // deficit plus a quantum starts its turn and sends, all in one pick. A waiting class stops the round and
  // takes the pointer. Both starts are searched from flops and the turn state picks one.
  wire pass_after = pick_level[sel_rr_q] && sel_turn_q;
  wire [NUM_CLASSES-1:0] pass_stop = (level_elig & sel_turn_ok_q) | level_wait;
  wire pass_any = |pass_stop;
  reg [NUM_CLASSES-1:0] pass_over_at[0:1];  // by start, the pointer and the class after it
  reg [NUM_CLASSES-1:0] pass_first_at[0:1];

  // The round from its start to class c is a range of the class numbers, or two when it wraps, so every
  // class finds from masks whether the round stops before it or at it, with no rotation.
  always @(*) begin : pass_search
    integer s;
    integer d;
    reg [NUM_CLASSES-1:0] from;  // at or after the start
    reg [NUM_CLASSES-1:0] upto;  // from the start up to class c
    for (s = 0; s < 2; s = s + 1) begin
      for (d = 0; d < NUM_CLASSES; d = d + 1) begin
        from[d] = (s == 0) ? (d[CLASS_W-1:0] >= sel_rr_q) :
            ((d[CLASS_W-1:0] > sel_rr_q) || (sel_rr_q == {CLASS_W{1'b1}}));
      end
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        for (d = 0; d < NUM_CLASSES; d = d + 1) begin
          upto[d] = from[c] ? (from[d] && (d <= c)) : (from[d] || (d <= c));
        end
        pass_over_at[s][c] = (pass_stop & upto) == {NUM_CLASSES{1'b0}};
        pass_first_at[s][c] = pass_stop[c] && ((pass_stop & upto & ~(1 << c)) == {NUM_CLASSES{1'b0}});
      end
    end
  end

  wire [NUM_CLASSES-1:0] pass_over = (pass_after ? pass_over_at[1] : pass_over_at[0]) & level_elig;
  wire [NUM_CLASSES-1:0] pass_first = pass_after ? pass_first_at[1] : pass_first_at[0];
  wire [NUM_CLASSES-1:0] pass_sender = pass_first & ~sel_wait_q;
  wire pass_send = |pass_sender;
  reg [CLASS_W-1:0] pass_class;
  reg [WIRE_W-1:0] pass_wire;

  always @(*) begin
    pass_class = {CLASS_W{1'b0}};
    pass_wire  = {WIRE_W{1'b0}};
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      pass_class = pass_class | (c[CLASS_W-1:0] & {CLASS_W{pass_first[c]}});
      pass_wire  = pass_wire | (sel_wire_q[c] & {WIRE_W{pass_first[c]}});
    end
  end

  // TOP-UP ROUNDS
  // When no class of the level has a head that fits its deficit plus one quantum, rounds follow in which no
  // class sends. The largest number k of such rounds is found from the registered state, one bit of k a cycle
  // from the top, by adding 2^b quanta to every class of the level while none of them reaches its head. The
  // pick that meets such a level then gives every class k quanta, one more to those the last round passes
  // before the first class that can send, and dispatches the head of that class as its turn. Any change of the
  // level's heads, deficits or members starts the search again. A quantum written during the search counts from
  // the step that sees it, and the fits and the sums of one more quantum take the quantum of one cycle, so no
  // deficit can come out below zero. A pick that needs rounds waits for the search, because a single round in
  // its place would write a deficit and start the search over. A class alone at its level has no rounds to
  // weigh and sends its head at once with no deficit left.
  localparam TOP_BITS = LEN_W;  // k is below the longest head
  localparam [2:0] TOP_STEP = 3'd0;
  localparam [2:0] TOP_SUM = 3'd1;
  localparam [2:0] TOP_SEND = 3'd2;
  localparam [2:0] TOP_LEFT = 3'd3;
  localparam [2:0] TOP_DONE = 3'd4;

  reg [2:0] top_phase_q;
  reg [3:0] top_bit_q;
  reg [NUM_CLASSES-1:0] top_mask_q;  // eligible classes of the level
  reg [NUM_CLASSES-1:0] top_short_q;  // the deficit is below the head
  reg [NUM_CLASSES-1:0] top_fits_q;  // the head fits k rounds and one more quantum
  reg top_found_q;  // some class of the level fits
  reg top_retry_q;  // the search ended with no class that fits
  reg [LEN_W-1:0] top_rest_q[0:NUM_CLASSES-1];  // head less the deficit and the quanta added so far
  reg [LEN_W-1:0] top_add_q[0:NUM_CLASSES-1];  // k quanta
  reg [DEF_W-1:0] top_sum_q[0:NUM_CLASSES-1];  // deficit plus k quanta
  reg [DEF_W-1:0] top_sum_next_q[0:NUM_CLASSES-1];  // and one more
  reg [DEF_W-1:0] top_left_q[0:NUM_CLASSES-1];  // and less the head
  // by the class whose turn starts, the class that sends and those passed before it
  reg [CLASS_W-1:0] top_from_send_q[0:NUM_CLASSES-1];
  reg [NUM_CLASSES-1:0] top_from_pass_q[0:NUM_CLASSES-1];
  reg [NUM_CLASSES-1:0] top_level_q1;
  reg [LEN_W-1:0] top_len_q1[0:NUM_CLASSES-1];
  reg pick_write_q1;  // a pick changed a deficit
  reg [QUANTUM_W-1:0] top_quantum_q[0:NUM_CLASSES-1];  // the quantum of the fits

  // Bit b of k can only be set while 2^b Q < L for every class, so the search skips the bits at which some
  // class of the level has a head below 2^b times the top bit of its quantum. The bits left are registered from
  // the lengths and members of the cycle before and the quanta of two cycles before. The lengths and members are
  // those of the search, because a change of either restarts it. A quantum written during the search can skip a
  // bit that it should have added, and the search then ends with no class found and runs again.
  reg [4:0] top_quantum_msb_q[0:NUM_CLASSES-1];
  reg [NUM_CLASSES-1:0] top_quantum_zero_q;
  reg [TOP_BITS-1:0] top_allowed_q;  // from bit 0 up to the highest bit that may be added
  reg [3:0] top_allowed_msb;

  always @(posedge clk) begin : top_bound
    integer o;
    reg [4:0] quantum_msb;
    reg [LEN_W-1:0] len_reach;  // bit i: the length reaches 2^i
    reg [LEN_W-1:0] reach_shifted;
    reg [TOP_BITS-1:0] allowed;
    allowed = {TOP_BITS{1'b1}};
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      quantum_msb = 5'd0;
      for (o = 0; o < QUANTUM_W; o = o + 1) begin
        if (csr_quantum[c*QUANTUM_W+o]) begin
          quantum_msb = o[4:0];
        end
      end
      top_quantum_msb_q[c]  <= quantum_msb;
      top_quantum_zero_q[c] <= (csr_quantum[c*QUANTUM_W+:QUANTUM_W] == {QUANTUM_W{1'b0}});
      for (o = 0; o < LEN_W; o = o + 1) begin
        len_reach[o] = |(sel_len_q[c] >> o);
      end
      reach_shifted = len_reach >> top_quantum_msb_q[c];
      if (level_elig[c] && !top_quantum_zero_q[c]) begin
        allowed = allowed & reach_shifted[TOP_BITS-1:0];
      end
    end
    top_allowed_q <= allowed;
  end

  always @(*) begin : top_allowed_top
    integer o;
    top_allowed_msb = 4'd0;
    for (o = 0; o < TOP_BITS; o = o + 1) begin
      if (top_allowed_q[o]) begin
        top_allowed_msb = o[3:0];
      end
    end
  end

  reg [NUM_CLASSES-1:0] top_len_moved;
  reg [NUM_CLASSES-1:0] top_step_ok;
  reg [LEN_W-1:0] top_part[0:NUM_CLASSES-1];

  always @(*) begin : top_step_terms
    reg [TOP_BITS+QUANTUM_W-1:0] shifted;
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      top_len_moved[c] = sel_len_q[c] != top_len_q1[c];
      shifted = {{TOP_BITS{1'b0}}, csr_quantum[c*QUANTUM_W+:QUANTUM_W]} << top_bit_q;
      top_part[c] = shifted[LEN_W-1:0];
      top_step_ok[c] = !top_mask_q[c] || (top_short_q[c] && (shifted[TOP_BITS+QUANTUM_W-1:LEN_W] == 0) &&
          (shifted[LEN_W-1:0] < top_rest_q[c]));
    end
  end

  // From flops only. A search that finds no class, because every quantum of the level is zero, runs again, so
  // a pick that waits for it takes a quantum written since.
  wire top_restart = pick_write_q1 || top_retry_q || (level_elig != top_level_q1) ||
      ((pick_level & sel_wait_q) != 0) || ((top_len_moved & level_elig) != 0);
  wire top_take = (top_mask_q != 0) && (&top_step_ok);
  wire top_ready = (top_phase_q == TOP_DONE) && !top_restart && top_found_q && top_mask_q[pick_class];
  // no class of the level fits within one more quantum
  wire pick_rounds = !pick_keep && !pass_any && !pick_single;
  wire pick_alone = !pick_keep && !pass_any && pick_single;
  wire pick_wait = pick_rounds && !pass_after && !top_ready;
  wire pick_go = pick_allowed && pick_any && !pick_hold && !pick_wait;
  wire topup_go = pick_go && pick_rounds && top_ready;
  // a turn that ends before the search is done writes nothing and leaves the search running
  wire pick_end = pick_go && pick_rounds && !top_ready;
  // A turn that ends searches on from the class after it, so it takes the search of that class's turn. The
  // rotation is wiring, which keeps an increment off the pick.
  reg [CLASS_W-1:0] top_after_send[0:NUM_CLASSES-1];
  reg [NUM_CLASSES-1:0] top_after_pass[0:NUM_CLASSES-1];

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      top_after_send[c] = top_from_send_q[(c+1)%NUM_CLASSES];
      top_after_pass[c] = top_from_pass_q[(c+1)%NUM_CLASSES];
    end
  end

  wire [CLASS_W-1:0] top_send = pass_after ? top_after_send[pick_class] : top_from_send_q[pick_class];
  wire [NUM_CLASSES-1:0] top_pass = pass_after ? top_after_pass[pick_class] : top_from_pass_q[pick_class];

  always @(posedge clk) begin : top_search
    integer o;
    reg [CLASS_W-1:0] e;
    reg found;
    reg [NUM_CLASSES-1:0] passed;
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      top_len_q1[c] <= sel_len_q[c];
    end
    if (top_restart) begin
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        top_short_q[c] <= (sel_deficit_q[c][DEF_W-1:LEN_W] == 0) && (sel_deficit_q[c][LEN_W-1:0] < sel_len_q[c]);
        top_rest_q[c] <= sel_len_q[c] - sel_deficit_q[c][LEN_W-1:0];
        top_add_q[c] <= {LEN_W{1'b0}};
      end
    end else begin
      case (top_phase_q)
        TOP_STEP: begin
          if (top_take) begin
            for (c = 0; c < NUM_CLASSES; c = c + 1) begin
              top_rest_q[c] <= top_rest_q[c] - top_part[c];
              top_add_q[c]  <= top_add_q[c] + top_part[c];
            end
          end
        end
        TOP_SUM: begin
          for (c = 0; c < NUM_CLASSES; c = c + 1) begin
            top_fits_q[c] <= !top_short_q[c] ||
                ({{(QUANTUM_W - LEN_W) {1'b0}}, top_rest_q[c]} <= csr_quantum[c*QUANTUM_W+:QUANTUM_W]);
            top_sum_q[c] <= sel_deficit_q[c] + {{(DEF_W - LEN_W) {1'b0}}, top_add_q[c]};
            top_quantum_q[c] <= csr_quantum[c*QUANTUM_W+:QUANTUM_W];
          end
        end
        // the first class in round robin order that can send, and the classes passed before it
        TOP_SEND: begin
          for (c = 0; c < NUM_CLASSES; c = c + 1) begin
            top_sum_next_q[c] <= top_sum_q[c] + {{(DEF_W - QUANTUM_W) {1'b0}}, top_quantum_q[c]};
            found  = 1'b0;
            passed = {NUM_CLASSES{1'b0}};
            top_from_send_q[c] <= c[CLASS_W-1:0];
            for (o = 0; o < NUM_CLASSES; o = o + 1) begin
              e = c[CLASS_W-1:0] + o[CLASS_W-1:0];
              if (!found && top_mask_q[e]) begin
                if (top_fits_q[e]) begin
                  found = 1'b1;
                  top_from_send_q[c] <= e;
                end else begin
                  passed[e] = 1'b1;
                end
              end
            end
            top_from_pass_q[c] <= passed;
          end
        end
        TOP_LEFT: begin
          for (c = 0; c < NUM_CLASSES; c = c + 1) begin
            top_left_q[c] <= top_sum_next_q[c] - {{(DEF_W - LEN_W) {1'b0}}, sel_len_q[c]};
          end
        end
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_phase_q <= TOP_STEP;
      top_bit_q <= 4'd0;
      top_mask_q <= {NUM_CLASSES{1'b0}};
      top_level_q1 <= {NUM_CLASSES{1'b0}};
      top_found_q <= 1'b0;
      top_retry_q <= 1'b0;
      pick_write_q1 <= 1'b0;
      sel_settle_q <= 1'b0;
    end else begin
      top_retry_q <= (top_phase_q == TOP_DONE) && !top_restart && !top_found_q && (top_mask_q != 0);
      pick_write_q1 <= pick_go && !pick_end;
      sel_settle_q <= pick_write_q1 && !upl_disp_valid;
      top_level_q1 <= level_elig;
      if (top_restart) begin
        top_mask_q  <= level_elig;
        top_phase_q <= TOP_STEP;
        top_bit_q   <= TOP_BITS - 1;
        top_found_q <= 1'b0;
      end else if (top_phase_q == TOP_STEP) begin
        if (top_bit_q == 4'd0) begin
          top_phase_q <= TOP_SUM;
        end else if (!top_allowed_q[top_bit_q]) begin
          top_bit_q <= top_allowed_msb;
        end else begin
          top_bit_q <= top_bit_q - 1'b1;
        end
      end else if (top_phase_q != TOP_DONE) begin
        top_phase_q <= top_phase_q + 1'b1;
        if (top_phase_q == TOP_SEND) begin
          top_found_q <= (top_mask_q & top_fits_q) != {NUM_CLASSES{1'b0}};
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upl_disp_valid <= 1'b0;
      disp_class_q <= {CLASS_W{1'b0}};
      disp_wire_q <= {WIRE_W{1'b0}};
      sel_rr_q <= {CLASS_W{1'b0}};
      sel_cool_q <= 1'b0;
      sel_turn_q <= 1'b0;
      xfer_onehot_q1 <= {NUM_CLASSES{1'b0}};
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        sel_deficit_q[c] <= {DEF_W{1'b0}};
      end
    end else begin
      xfer_onehot_q1 <= disp_xfer ? ({{(NUM_CLASSES - 1) {1'b0}}, 1'b1} << disp_class_q) : {NUM_CLASSES{1'b0}};
      sel_cool_q <= pick_go || disp_xfer;
      if (disp_xfer) begin
        upl_disp_valid <= 1'b0;
      end
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        if (sel_empty_q[c]) begin
          sel_deficit_q[c] <= {DEF_W{1'b0}};
        end
      end
      // a class gets its quantum when its turn starts and keeps the turn while its head fits the deficit
      if (topup_go) begin
        for (c = 0; c < NUM_CLASSES; c = c + 1) begin
          if (top_mask_q[c]) begin
            sel_deficit_q[c] <= (c[CLASS_W-1:0] == top_send) ? top_left_q[c] :
                top_pass[c] ? top_sum_next_q[c] : top_sum_q[c];
          end
        end
        sel_rr_q <= top_send;
        sel_turn_q <= 1'b1;
        upl_disp_valid <= 1'b1;
        disp_class_q <= top_send;
        disp_wire_q <= sel_wire_q[top_send];
      end else if (pick_go) begin
        if (pick_keep) begin
          upl_disp_valid <= 1'b1;
          disp_class_q <= pick_class;
          disp_wire_q <= sel_wire_q[pick_class];
          sel_deficit_q[pick_class] <= sel_def_left_q[pick_class];
        end else if (pass_any) begin
          for (c = 0; c < NUM_CLASSES; c = c + 1) begin
            if (pass_over[c]) begin
              sel_deficit_q[c] <= sel_turn_sum_q[c];
            end
            if (pass_sender[c]) begin
              sel_deficit_q[c] <= sel_turn_left_q[c];
            end
          end
          sel_rr_q   <= pass_class;
          sel_turn_q <= pass_send;
          if (pass_send) begin
            upl_disp_valid <= 1'b1;
            disp_class_q <= pass_class;
            disp_wire_q <= pass_wire;
          end
        end else if (pick_alone) begin
          upl_disp_valid <= 1'b1;
          disp_class_q <= pick_class;
          disp_wire_q <= sel_wire_q[pick_class];
          sel_deficit_q[pick_class] <= {DEF_W{1'b0}};
          sel_rr_q <= pick_class;
          sel_turn_q <= 1'b1;
        end else begin
          sel_rr_q   <= pick_class + 1'b1;
          sel_turn_q <= 1'b0;
        end
      end
    end
  end

endmodule
