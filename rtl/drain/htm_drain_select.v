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
          .wire_overhead  (upl_wire_overhead),
          .wire_flush     (upl_wire_flush),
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
        sel_wait_q[c] <= ctx_view_ok && !upl_blocked[c] && upl_view_head_valid[c] && !cand_shifted[c] &&
            !upl_view_head_ready[c];
        sel_def_ok_q[c] <= cand_def_ok[c];
        sel_turn_ok_q[c] <= cand_turn_ok[c];
        // a low next only says that the frame behind the head is not fetched yet
        sel_empty_q[c] <= ctx_view_ok && !cand_shifted[c] && !upl_view_head_valid[c];
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      sel_wire_q[c] <= cand_wire[c*WIRE_W+:WIRE_W];
      sel_turn_left_q[c] <= cand_turn_left[c*DEF_W+:DEF_W];
      sel_turn_sum_q[c] <= turn_sum_q[c][DEF_W-1:0];
      sel_def_left_q[c] <= cand_def_left[c*DEF_W+:DEF_W];
    end
  end

  // PRIORITY ORDER
  // PRIO is static while traffic flows, so its compares are registered and take effect a cycle late.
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
  // Strict priority first, then deficit round robin among the classes of the top level.
  reg [NUM_CLASSES-1:0] pick_level;
  reg [CLASS_W-1:0] pick_class;
  wire pick_any = |pick_level;

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      pick_level[c] = sel_elig_q[c] &&
          (((sel_elig_q | sel_wait_q) & sel_above_q[c*NUM_CLASSES+:NUM_CLASSES]) == {NUM_CLASSES{1'b0}});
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

  // The eligibility is registered, so in the first cycle of a new view it still reflects the old one, from
  // before a restore or of the previous row. The view age holds the pick back for that cycle.
  wire pick_allowed = sel_pick_ok && !upl_disp_valid && !sel_cool_q;
  // the class holding the turn keeps it while it waits for its head
  wire pick_hold = sel_turn_q && sel_wait_q[sel_rr_q] &&
      (((sel_elig_q | sel_wait_q) & sel_above_q[sel_rr_q*NUM_CLASSES+:NUM_CLASSES]) == {NUM_CLASSES{1'b0}});
  wire pick_go = pick_allowed && pick_any && !pick_hold;

  // A class alone at its level that has run out of deficit starts its next turn at once, as the round would.
  wire pick_single = ((pick_level & (pick_level - 1'b1)) == {NUM_CLASSES{1'b0}});
  wire pick_new_turn = (pick_class != sel_rr_q) || !sel_turn_q || (!sel_def_ok_q[pick_class] && pick_single);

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
      if (pick_go) begin
        if (pick_new_turn) begin
          sel_rr_q   <= pick_class;
          sel_turn_q <= 1'b1;
          if (sel_turn_ok_q[pick_class]) begin
            upl_disp_valid <= 1'b1;
            disp_class_q <= pick_class;
            disp_wire_q <= sel_wire_q[pick_class];
            sel_deficit_q[pick_class] <= sel_turn_left_q[pick_class];
          end else begin
            sel_deficit_q[pick_class] <= sel_turn_sum_q[pick_class];
          end
        end else if (sel_def_ok_q[pick_class]) begin
          upl_disp_valid <= 1'b1;
          disp_class_q <= pick_class;
          disp_wire_q <= sel_wire_q[pick_class];
          sel_deficit_q[pick_class] <= sel_def_left_q[pick_class];
        end else begin
          sel_rr_q   <= pick_class + 1'b1;
          sel_turn_q <= 1'b0;
        end
      end
    end
  end

endmodule
