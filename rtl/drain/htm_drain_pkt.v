// Packet-path selection, deficit round robin over classes and round robin over rows.
module htm_drain_pkt (
    clk,
    rst_n,
    csr_quantum,
    csr_quantum_moved,
    pkt_elig,
    pkt_hb_close,
    pkt_view_row,
    pkt_view_head_valid,
    pkt_view_head_len,
    pkt_view_head_ready,
    pkt_view_next_valid,
    pkt_view_next_len,
    pkt_disp_valid,
    pkt_disp_voq,
    pkt_disp_seq,
    pkt_disp_ready,
    pkt_disp_desc,
    pkt_start,
    pkt_retire,
    pkt_close_ack,
    pkt_close_req,
    pkt_start_ok,
    pkt_start_ok_seq,
    pkt_rew_valid,
    pkt_rew_voq,
    pkt_rew_desc,
    pkt_rew_pop,
    pkt_probe_active,
    pkt_probe_row,
    pkt_entry_valid,
    pkt_entry_voq,
    pkt_entry_unstarted
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  // The shared layout file declares constants that this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_ENTRIES = 1 << SEQ_W;
  localparam REL_W = 34;
  localparam WIRE_W = 24;
  localparam DEF_W = 18;
  localparam LCNT_W = SEQ_W + 1;
  localparam [LCNT_W-1:0] DISP_LIMIT = DISP_MAX[LCNT_W-1:0];
  localparam [1:0] LOOK_AGE = 2'd2;  // the view shows a row two cycles after it is named
  localparam NUM_RECENT = 2;  // probes look at most every three cycles
  localparam AGE_W = 2;
  localparam [AGE_W-1:0] AGE_SEEN = 2'd2;  // from this age the view shows the dispatch

  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_SELECT = 2'd0;
  localparam [ST_W-1:0] ST_CLOSE = 2'd1;
  localparam [ST_W-1:0] ST_REWIND = 2'd2;
  localparam [ST_W-1:0] ST_SETTLE = 2'd3;  // restores reach the view

  input wire clk;
  input wire rst_n;
  input wire [NUM_CLASSES*QUANTUM_W-1:0] csr_quantum;
  input wire csr_quantum_moved;  // the quanta changed at the last edge
  input wire [NUM_VOQS-1:0] pkt_elig;  // nonempty, on the packet path, row not blocked
  input wire pkt_hb_close;  // unstarted frames of a row being handed back
  output reg [ROW_W-1:0] pkt_view_row;
  input wire [NUM_CLASSES-1:0] pkt_view_head_valid;
  input wire [NUM_CLASSES*LEN_W-1:0] pkt_view_head_len;
  input wire [NUM_CLASSES-1:0] pkt_view_head_ready;
  input wire [NUM_CLASSES-1:0] pkt_view_next_valid;
  input wire [NUM_CLASSES*LEN_W-1:0] pkt_view_next_len;
  output reg pkt_disp_valid;
  output reg [VOQ_W-1:0] pkt_disp_voq;
  output wire [SEQ_W-1:0] pkt_disp_seq;
  input wire pkt_disp_ready;
  input wire [DESC_W-1:0] pkt_disp_desc;
  input wire pkt_start;
  input wire pkt_retire;
  input wire pkt_close_ack;
  output wire pkt_close_req;
  output reg pkt_start_ok;
  output reg [SEQ_W-1:0] pkt_start_ok_seq;
  output wire pkt_rew_valid;
  output wire [VOQ_W-1:0] pkt_rew_voq;
  output wire [DESC_W-1:0] pkt_rew_desc;
  input wire pkt_rew_pop;
  output wire pkt_probe_active;
  output wire [ROW_W-1:0] pkt_probe_row;
  output wire [NUM_ENTRIES-1:0] pkt_entry_valid;
  output wire [NUM_ENTRIES*VOQ_W-1:0] pkt_entry_voq;
  output wire [NUM_ENTRIES-1:0] pkt_entry_unstarted;

  reg [ST_W-1:0] pkt_state_q;
  reg [1:0] pkt_wait_q;
  reg [CLASS_W-1:0] pkt_class_q;
  reg pkt_turn_q;  // the class has had its quantum for this turn
  reg pkt_grant_q;  // the quantum of a new turn is added in this cycle
  reg late_end_q;  // the look before ended the turn where the flops could not foresee it
  reg upd_valid_q;  // the deficit after a dispatch is written in this cycle
  reg [CLASS_W-1:0] upd_class_q;
  reg [DEF_W-1:0] upd_deficit_q;
  reg [DEF_W-1:0] pkt_deficit_q[0:NUM_CLASSES-1];
  reg [DEF_W-1:0] pkt_renew_q;  // deficit of the current class plus its quantum
  reg [ROW_W-1:0] pkt_rr_row_q[0:NUM_CLASSES-1];

  // EMPTY ROUNDS
  reg top_hold_q;  // no new probe while the empty rounds are counted
  reg top_apply_q;  // the deficits with the empty rounds are written in this cycle
  reg [NUM_CLASSES-1:0] top_mask_q;
  reg [DEF_W-1:0] top_sum_q[0:NUM_CLASSES-1];  // deficit plus the quanta of the rounds found so far

  // PROBE IN FLIGHT
  reg prb_valid_q;
  reg [1:0] prb_age_q;

  // RECENT DISPATCHES, NEWEST FIRST
  reg [VOQ_W-1:0] rct_voq_q[0:NUM_RECENT-1];
  reg [AGE_W-1:0] rct_age_q[0:NUM_RECENT-1];  // cycles since the transfer, zero while it waits

  // ROW PICK PER CLASS
  reg [NUM_CLASSES-1:0] pkt_any_q;
  reg [ROW_W-1:0] pkt_row_pick_q[0:NUM_CLASSES-1];

  // LIST
  wire [SEQ_W-1:0] lst_tail_seq;
  wire [LCNT_W-1:0] lst_count;
  wire [LCNT_W-1:0] lst_unstarted;
  // No deadline on the packet path, so the wire and latest fields are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire lst_oldest_valid;
  wire [SEQ_W-1:0] lst_oldest_seq;
  wire lst_in_progress;
  wire [WIRE_W-1:0] lst_oldest_wire;
  wire [REL_W-1:0] lst_oldest_latest;
  wire [REL_W-1:0] lst_pend_wire;
  wire [NUM_CLASSES-1:0] lst_class_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  wire pkt_xfer = pkt_disp_valid && pkt_disp_ready;
  wire [VOQ_W-1:0] pkt_probe_voq = {pkt_view_row, pkt_class_q};
  wire pkt_closing = (pkt_state_q != ST_SELECT);

  integer c;
  integer r;
  integer i;
  integer k;

  // ROUND ROBIN OVER ROWS
  // First eligible row at or after the class's pointer, else the lowest. Each search is a tree of
  // pairs, because a written loop that keeps the last match becomes a chain through every row.
  localparam ROW_SLOTS = 1 << ROW_W;

  function [ROW_W:0] first_row;  // {found, row}, lowest row first
    input [ROW_SLOTS-1:0] rows;
    reg [ROW_SLOTS-1:0] node_found;
    reg [ROW_SLOTS*ROW_W-1:0] node_row;
    integer level;
    integer node;
    begin
      node_found = rows;
      node_row   = {(ROW_SLOTS * ROW_W) {1'b0}};
      for (level = 0; level < ROW_W; level = level + 1) begin
        for (node = 0; node < (ROW_SLOTS >> (level + 1)); node = node + 1) begin
          node_row[node*ROW_W+:ROW_W] = node_found[2*node] ? node_row[2*node*ROW_W+:ROW_W] :
              (node_row[(2*node+1)*ROW_W+:ROW_W] | ({{(ROW_W - 1) {1'b0}}, 1'b1} << level));
          node_found[node] = node_found[2*node] || node_found[2*node+1];
        end
      end
      first_row = {node_found[0], node_row[0+:ROW_W] & {ROW_W{node_found[0]}}};
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin : row_pick
    reg [ROW_SLOTS-1:0] elig_rows;
    reg [ROW_SLOTS-1:0] ahead_rows;
    reg [ROW_W:0] ahead_first;
    reg [ROW_W:0] wrap_first;
    if (!rst_n) begin
      pkt_any_q <= {NUM_CLASSES{1'b0}};
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        pkt_row_pick_q[c] <= {ROW_W{1'b0}};
      end
    end else begin
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        elig_rows  = {ROW_SLOTS{1'b0}};
        ahead_rows = {ROW_SLOTS{1'b0}};
        for (r = 0; r < NUM_DESTS; r = r + 1) begin
          elig_rows[r]  = pkt_elig[r*NUM_CLASSES+c];
          ahead_rows[r] = pkt_elig[r*NUM_CLASSES+c] && (r[ROW_W-1:0] >= pkt_rr_row_q[c]);
        end
        ahead_first = first_row(ahead_rows);
        wrap_first  = first_row(elig_rows);
        pkt_any_q[c] <= wrap_first[ROW_W];
        pkt_row_pick_q[c] <= ahead_first[ROW_W] ? ahead_first[ROW_W-1:0] : wrap_first[ROW_W-1:0];
      end
    end
  end

  // LOOK
  // A probe names its row, waits for the view, and decides in the look cycle. A VOQ dispatched in the last two
  // cycles still shows the dispatched frame as its head, so its next fields stand for the head.
  reg look_shifted;

  always @(*) begin
    look_shifted = 1'b0;
    for (i = NUM_RECENT - 1; i >= 0; i = i - 1) begin
      if ((rct_voq_q[i] == pkt_probe_voq) && (rct_age_q[i] != AGE_SEEN)) begin
        look_shifted = 1'b1;
      end
    end
  end

  wire look = prb_valid_q && (prb_age_q == LOOK_AGE);
  wire look_room = ({1'b0, lst_count} + {{LCNT_W{1'b0}}, pkt_disp_valid}) < {1'b0, DISP_LIMIT};
  wire look_head_valid = pkt_view_head_valid[pkt_class_q];
  wire look_head_ready = pkt_view_head_ready[pkt_class_q];
  wire look_next_valid = pkt_view_next_valid[pkt_class_q];
  wire [LEN_W-1:0] look_head_len = pkt_view_head_len[pkt_class_q*LEN_W+:LEN_W];
  wire [LEN_W-1:0] look_next_len = pkt_view_next_len[pkt_class_q*LEN_W+:LEN_W];
  // The probe stays on a VOQ whose next head is not ready yet, and looks again in the next cycle with the
  // view of the same row. The wait is short and a lone VOQ would lose a whole probe otherwise.
  wire look_unready = pkt_elig[pkt_probe_voq] && (look_shifted ? !look_next_valid :
      (look_head_valid && !look_head_ready));
  wire look_wait = !pkt_hb_close && (!look_room || (pkt_disp_valid && !pkt_disp_ready) || look_unready);
  wire look_go = look && !look_wait;
  wire look_valid = look_shifted ? look_next_valid : (look_head_valid && look_head_ready);
  wire [LEN_W-1:0] look_len = look_shifted ? look_next_len : look_head_len;
  wire look_drop = pkt_hb_close || !pkt_elig[pkt_probe_voq] || !look_valid;
  wire look_fits;  // the deficit reaches the length
  wire look_renew_fits;  // the deficit plus a quantum reaches it
  // A class alone on the packet path starts its next turn at once, as the round would.
  wire look_lone = ((pkt_any_q & ~({{(NUM_CLASSES - 1) {1'b0}}, 1'b1} << pkt_class_q)) == {NUM_CLASSES{1'b0}});
  wire look_renew = !look_fits && look_lone && look_renew_fits;
  wire look_disp = look_go && !look_drop && (look_fits || look_renew);

  // DEFICIT TERMS
  // The length from the view only meets the low bits of the deficit and of the renewed deficit, and the high
  // bits less one come from flops a cycle behind. A look comes at least three cycles after the class and two
  // after the deficit last changed, which is written in the cycle after a dispatch or a turn start.
  localparam HIGH_W = DEF_W - LEN_W;
  wire [DEF_W-1:0] look_deficit = pkt_deficit_q[pkt_class_q];
  wire [DEF_W-1:0] look_renew_sum = look_deficit + {{(DEF_W - QUANTUM_W) {1'b0}}, csr_quantum[pkt_class_q*QUANTUM_W+:QUANTUM_W]};
  reg [HIGH_W-1:0] def_high_less_q;
  reg [HIGH_W-1:0] renew_high_less_q;

  always @(posedge clk) begin
    def_high_less_q   <= look_deficit[DEF_W-1:LEN_W] - 1'b1;
    renew_high_less_q <= look_renew_sum[DEF_W-1:LEN_W] - 1'b1;
  end

  wire [HIGH_W-1:0] fit_high = look_deficit[DEF_W-1:LEN_W];
  wire [HIGH_W-1:0] renew_high = pkt_renew_q[DEF_W-1:LEN_W];
  wire [LEN_W-1:0] fit_low;
  wire [LEN_W-1:0] renew_low;
  wire fit_low_reach;  // no borrow out of the low bits
  wire renew_low_reach;

  // The low subtracts are prefix adders, because the fits and the borrows into the high bits steer the whole
  // look and a written subtract becomes a ripple chain.
  htm_drain_add #(
      .WIDTH(LEN_W)
  ) u_fit_low (
      .add_a(look_deficit[LEN_W-1:0]),
      .add_b(~look_len),
      .add_cin(1'b1),
      .add_sum(fit_low),
      .add_cout(fit_low_reach)
  );

  htm_drain_add #(
      .WIDTH(LEN_W)
  ) u_renew_low (
      .add_a(pkt_renew_q[LEN_W-1:0]),
      .add_b(~look_len),
      .add_cin(1'b1),
      .add_sum(renew_low),
      .add_cout(renew_low_reach)
  );

  wire [DEF_W-1:0] look_def_after_fit = {fit_low_reach ? fit_high : def_high_less_q, fit_low};
  wire [DEF_W-1:0] look_def_after_renew = {
    renew_low_reach ? renew_high : renew_high_less_q, renew_low
  };

  assign look_fits = (fit_high != {HIGH_W{1'b0}}) || fit_low_reach;
  assign look_renew_fits = (renew_high != {HIGH_W{1'b0}}) || renew_low_reach;

  // END OF TURN
  // A turn also ends at the dispatch that leaves less than a minimum frame of deficit, because no legal
  // frame can fit after it and a probe to find that out would cost a whole look. The compare is split
  // like the deficit, with the deficit less a minimum frame registered ahead of the look.
  localparam [DEF_W:0] MIN_BYTES = MIN_FRAME;
  wire [DEF_W:0] look_min_less = {1'b0, look_deficit} - MIN_BYTES;
  reg [DEF_W-1:0] min_less_q;
  reg min_short_q;  // the deficit is below a minimum frame

  always @(posedge clk) begin
    min_less_q  <= look_min_less[DEF_W-1:0];
    min_short_q <= look_min_less[DEF_W];
  end

  wire min_low_reach;

  htm_drain_add #(
      .WIDTH(LEN_W)
  ) u_min_low (
      .add_a(min_less_q[LEN_W-1:0]),
      .add_b(~look_len),
      .add_cin(1'b1),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_sum(),
      /* verilator lint_on PINCONNECTEMPTY */
      .add_cout(min_low_reach)
  );

  wire look_keep = !min_short_q && ((min_less_q[DEF_W-1:LEN_W] != {HIGH_W{1'b0}}) || min_low_reach);

  // Below two minimum frames every head ends the turn, whether it fits or not, so the turn end is known
  // from flops before the view. That covers every turn of 64-byte frames.
  localparam [DEF_W-1:0] TWO_MIN_BYTES = 2 * MIN_FRAME;
  reg twice_short_q;

  always @(posedge clk) begin
    twice_short_q <= (look_deficit < TWO_MIN_BYTES);
  end

  // NEXT TURN
  // The next class with an eligible row after the current one, or from the current one when it has no
  // turn. The pick is registered and checked against the live row bits. The class and the turn are at
  // least three cycles old when a turn ends in the look.
  wire [CLASS_W-1:0] grant_start = pkt_class_q + {{(CLASS_W - 1) {1'b0}}, pkt_turn_q};
  wire [2*NUM_CLASSES-1:0] grant_twice = {pkt_any_q, pkt_any_q} >> grant_start;
  reg [CLASS_W-1:0] grant_step;
  reg [CLASS_W-1:0] grant_class_q;

  always @(*) begin
    grant_step = {CLASS_W{1'b0}};
    for (k = NUM_CLASSES - 1; k >= 0; k = k - 1) begin
      if (grant_twice[k]) begin
        grant_step = k[CLASS_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_class_q <= {CLASS_W{1'b0}};
    end else begin
      grant_class_q <= grant_start + grant_step;
    end
  end

  wire grant_found = pkt_any_q[grant_class_q];
  wire [CLASS_W-1:0] grant_class = grant_class_q;
  wire [ROW_W-1:0] grant_row = pkt_row_pick_q[grant_class];

  // A class picked again keeps its turn, and while it is alone its next head is taken with a renewed
  // deficit.
  wire look_take = look_go && !look_drop;
  wire grant_other = (grant_class != pkt_class_q);
  wire end_if_fits = !look_keep && grant_other;
  wire end_if_short = !(look_lone && look_renew_fits);
  wire look_end = look_take && (look_fits ? end_if_fits : end_if_short);

  // The next probe and class follow the turn end known from flops. Any other turn end is taken from a
  // register in the next cycle, which drops the probe just named and names one of the next class. The
  // lengths from the view then reach only the dispatch and the deficit.
  wire end_ahead = look_take && twice_short_q && !look_lone && grant_other;
  wire end_now = end_ahead || late_end_q;

  // PROBE
  // The next probe is named in the look cycle, so a probe is decided every three cycles.
  wire probe_open = !pkt_hb_close && (pkt_state_q == ST_SELECT) && !top_hold_q;
  wire probe_ready = pkt_turn_q && pkt_any_q[pkt_class_q] && probe_open;
  wire probe_grant = grant_found && probe_open;
  wire probe_issue = late_end_q ? probe_grant : look ? (look_go && (end_ahead ? probe_grant : probe_ready)) :
      (!prb_valid_q && probe_ready);
  wire [ROW_W-1:0] row_stay = probe_ready ? pkt_row_pick_q[pkt_class_q] : pkt_view_row;
  wire [ROW_W-1:0] row_end = probe_grant ? grant_row : pkt_view_row;
  wire [ROW_W-1:0] probe_row = late_end_q ? row_end :
      look ? (look_go ? (end_ahead ? row_end : row_stay) : pkt_view_row) :
      (prb_valid_q ? pkt_view_row : row_stay);

  // DEFICIT ROUND ROBIN OVER CLASSES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_state_q <= ST_SELECT;
      pkt_wait_q <= 2'd0;
      pkt_class_q <= {CLASS_W{1'b0}};
      pkt_turn_q <= 1'b0;
      pkt_grant_q <= 1'b0;
      late_end_q <= 1'b0;
      upd_valid_q <= 1'b0;
      upd_class_q <= {CLASS_W{1'b0}};
      upd_deficit_q <= {DEF_W{1'b0}};
      pkt_renew_q <= {DEF_W{1'b0}};
      pkt_view_row <= {ROW_W{1'b0}};
      prb_valid_q <= 1'b0;
      prb_age_q <= 2'd0;
      pkt_disp_valid <= 1'b0;
      pkt_disp_voq <= {VOQ_W{1'b0}};
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        pkt_deficit_q[c] <= {DEF_W{1'b0}};
        pkt_rr_row_q[c]  <= {ROW_W{1'b0}};
      end
    end else begin
      if (pkt_xfer) begin
        pkt_disp_valid <= 1'b0;
      end
      if (prb_valid_q && (prb_age_q != LOOK_AGE)) begin
        prb_age_q <= prb_age_q + 1'b1;
      end

      if (top_apply_q) begin
        for (c = 0; c < NUM_CLASSES; c = c + 1) begin
          if (top_mask_q[c]) begin
            pkt_deficit_q[c] <= top_sum_q[c];
          end
        end
      end

      // a class without an eligible row loses its deficit, the current one only once its probe is back
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        if (!pkt_any_q[c] && ((c[CLASS_W-1:0] != pkt_class_q) || !prb_valid_q)) begin
          pkt_deficit_q[c] <= {DEF_W{1'b0}};
        end
      end

      // quantum of the turn started in the cycle before
      pkt_grant_q <= 1'b0;
      if (pkt_grant_q) begin
        pkt_deficit_q[pkt_class_q] <= look_renew_sum;
      end

      // The deficit after a dispatch is written a cycle late, so the look reaches a few flops and not
      // every deficit. The class looks again three cycles after its dispatch.
      upd_valid_q   <= look_disp;
      upd_class_q   <= pkt_class_q;
      upd_deficit_q <= look_fits ? look_def_after_fit : look_def_after_renew;
      if (upd_valid_q) begin
        pkt_deficit_q[upd_class_q] <= upd_deficit_q;
      end

      // look
      if (look_go) begin
        prb_valid_q <= 1'b0;
      end
      pkt_renew_q <= look_renew_sum;
      if (look_disp) begin
        pkt_disp_valid <= 1'b1;
        pkt_disp_voq   <= pkt_probe_voq;
      end
      late_end_q <= look_end && !end_ahead;
      if (end_now) begin
        if (grant_found) begin
          pkt_class_q <= grant_class;
          pkt_grant_q <= 1'b1;
        end else begin
          pkt_turn_q <= 1'b0;
        end
      end

      pkt_view_row <= probe_row;
      if (late_end_q) begin
        prb_valid_q <= probe_issue;
      end
      if (probe_issue) begin
        prb_valid_q <= 1'b1;
        prb_age_q   <= 2'd0;
      end

      // The pointer moves past every row probed, whatever the look finds. It moves in the cycle after the
      // probe, from flops, and the row pick of the class still sees it before the next probe. A probe
      // dropped at a late turn end has not been looked at and leaves the pointer.
      if (prb_valid_q && (prb_age_q == 2'd0) && !late_end_q) begin
        pkt_rr_row_q[pkt_class_q] <= pkt_view_row + 1'b1;
      end

      case (pkt_state_q)
        ST_SELECT: begin
          if (!prb_valid_q) begin
            if (pkt_hb_close) begin
              // a dispatch in flight is accepted before the close
              if (!pkt_disp_valid) begin
                pkt_state_q <= ST_CLOSE;
              end
            end else if (!late_end_q && (!pkt_turn_q || !pkt_any_q[pkt_class_q])) begin
              pkt_turn_q  <= grant_found;
              pkt_grant_q <= grant_found;
              if (grant_found) begin
                pkt_class_q <= grant_class;
              end
            end
          end
        end
        ST_CLOSE: begin
          if (pkt_close_ack) begin
            pkt_state_q <= ST_REWIND;
          end
        end
        ST_REWIND: begin
          if (lst_unstarted == {LCNT_W{1'b0}}) begin
            pkt_wait_q  <= 2'd0;
            pkt_state_q <= ST_SETTLE;
          end
        end
        ST_SETTLE: begin
          pkt_wait_q <= pkt_wait_q + 1'b1;
          if (pkt_wait_q == 2'd2) begin
            pkt_state_q <= ST_SELECT;
          end
        end
        default: pkt_state_q <= ST_SELECT;
      endcase
    end
  end

  // EMPTY ROUNDS
  // A head longer than the deficit plus one quantum would cost rounds in which no class sends, each a
  // probe per class. Every class keeps the length of its last look that did not dispatch. Once every class
  // with an eligible row is short of that length by more than a quantum, the probes stop, and the largest
  // k for which every such class still has D + kQ below its length is found one bit a cycle from the
  // registered state. Every such class then gets kQ at once and the probes go on from the current turn.
  // A class whose quantum is zero never reaches its length and takes no part.
  localparam [3:0] TOP_BIT_FIRST = LEN_W - 1;
  localparam [1:0] TOP_IDLE = 2'd0;
  localparam [1:0] TOP_HOLD = 2'd1;
  localparam [1:0] TOP_STEP = 2'd2;
  localparam [1:0] TOP_APPLY = 2'd3;

  reg [NUM_CLASSES-1:0] miss_valid_q;  // the last look of the class did not dispatch
  reg [LEN_W-1:0] miss_len_q[0:NUM_CLASSES-1];
  reg [NUM_CLASSES-1:0] miss_short_q;  // the deficit is below the length
  reg [LEN_W-1:0] miss_rest_q[0:NUM_CLASSES-1];  // the length less the deficit
  reg [NUM_CLASSES-1:0] quantum_zero_q;
  reg [NUM_CLASSES-1:0] miss_far_q;  // more than one quantum short, or no quantum
  reg [1:0] top_phase_q;
  reg [3:0] top_bit_q;
  reg [1:0] top_quiet_q;  // cycles without a probe, a deficit write or a quantum write
  reg [1:0] top_rest_wait_q;  // the flags still show the deficits before a write
  reg [LEN_W-1:0] top_rest_q[0:NUM_CLASSES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_valid_q <= {NUM_CLASSES{1'b0}};
    end else begin
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        if (!pkt_any_q[c] || (upd_valid_q && (upd_class_q == c[CLASS_W-1:0]))) begin
          miss_valid_q[c] <= 1'b0;
        end
      end
      if (look_take) begin
        miss_valid_q[pkt_class_q] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin : miss_terms
    reg [QUANTUM_W-1:0] quantum;
    if (look_take) begin
      miss_len_q[pkt_class_q] <= look_len;
    end
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      quantum = csr_quantum[c*QUANTUM_W+:QUANTUM_W];
      miss_short_q[c] <= miss_valid_q[c] && (pkt_deficit_q[c][DEF_W-1:LEN_W] == {HIGH_W{1'b0}}) &&
          (pkt_deficit_q[c][LEN_W-1:0] < miss_len_q[c]);
      miss_rest_q[c] <= miss_len_q[c] - pkt_deficit_q[c][LEN_W-1:0];
      quantum_zero_q[c] <= (quantum == {QUANTUM_W{1'b0}});
      miss_far_q[c] <= quantum_zero_q[c] ||
          (miss_short_q[c] && ({{(QUANTUM_W - LEN_W) {1'b0}}, miss_rest_q[c]} > quantum));
    end
  end

  wire top_want = ((pkt_any_q & ~quantum_zero_q) != {NUM_CLASSES{1'b0}}) &&
      ((pkt_any_q & ~miss_far_q) == {NUM_CLASSES{1'b0}});
  wire top_calm = !pkt_hb_close && (pkt_state_q == ST_SELECT);
  // A quantum write drops the search. The steps read the quantum in every cycle and the zero flags trail it by
  // a cycle, so a quantum written over a zero one would be added unchecked.
  wire top_quiet = top_calm && !prb_valid_q && !pkt_grant_q && !upd_valid_q && !late_end_q && !top_apply_q &&
      !csr_quantum_moved;
  wire top_keep = top_quiet && (pkt_any_q == top_mask_q);

  reg [NUM_CLASSES-1:0] top_step_ok;
  reg [LEN_W-1:0] top_part[0:NUM_CLASSES-1];

  always @(*) begin : top_step_terms
    reg [LEN_W+QUANTUM_W-1:0] shifted;
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      shifted = {{LEN_W{1'b0}}, csr_quantum[c*QUANTUM_W+:QUANTUM_W]} << top_bit_q;
      top_part[c] = shifted[LEN_W-1:0];
      top_step_ok[c] = !top_mask_q[c] || quantum_zero_q[c] ||
          ((shifted[LEN_W+QUANTUM_W-1:LEN_W] == {QUANTUM_W{1'b0}}) && (shifted[LEN_W-1:0] < top_rest_q[c]));
    end
  end

  always @(posedge clk) begin : top_search
    if ((top_phase_q == TOP_HOLD) && (top_quiet_q == 2'd3)) begin
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        top_rest_q[c] <= miss_rest_q[c];
        top_sum_q[c]  <= pkt_deficit_q[c];
      end
    end else if ((top_phase_q == TOP_STEP) && (&top_step_ok)) begin
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        top_rest_q[c] <= top_rest_q[c] - top_part[c];
        top_sum_q[c]  <= top_sum_q[c] + {{(DEF_W - LEN_W) {1'b0}}, top_part[c]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_phase_q <= TOP_IDLE;
      top_hold_q <= 1'b0;
      top_apply_q <= 1'b0;
      top_bit_q <= 4'd0;
      top_quiet_q <= 2'd0;
      top_rest_wait_q <= 2'd0;
      top_mask_q <= {NUM_CLASSES{1'b0}};
    end else begin
      top_apply_q <= 1'b0;
      if (top_rest_wait_q != 2'd0) begin
        top_rest_wait_q <= top_rest_wait_q - 1'b1;
      end
      case (top_phase_q)
        TOP_IDLE: begin
          top_quiet_q <= 2'd0;
          if (top_want && top_calm && (top_rest_wait_q == 2'd0)) begin
            top_phase_q <= TOP_HOLD;
            top_hold_q  <= 1'b1;
          end
        end
        // the probe in flight comes back and the flags catch up with the last deficit write
        TOP_HOLD: begin
          if (!top_quiet) begin
            top_quiet_q <= 2'd0;
            if (!top_calm) begin
              top_phase_q <= TOP_IDLE;
              top_hold_q  <= 1'b0;
            end
          end else if (top_quiet_q != 2'd3) begin
            top_quiet_q <= top_quiet_q + 1'b1;
          end else if (top_want) begin
            top_phase_q <= TOP_STEP;
            top_bit_q   <= TOP_BIT_FIRST;
            top_mask_q  <= pkt_any_q;
          end else begin
            top_phase_q <= TOP_IDLE;
            top_hold_q  <= 1'b0;
          end
        end
        TOP_STEP: begin
          if (!top_keep) begin
            top_phase_q <= TOP_IDLE;
            top_hold_q  <= 1'b0;
          end else if (top_bit_q == 4'd0) begin
            top_phase_q <= TOP_APPLY;
          end else begin
            top_bit_q <= top_bit_q - 1'b1;
          end
        end
        default: begin
          top_phase_q <= TOP_IDLE;
          top_hold_q <= 1'b0;
          top_rest_wait_q <= 2'd3;
          top_apply_q <= top_keep;
        end
      endcase
    end
  end

  // RECENT DISPATCHES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_RECENT; i = i + 1) begin
        rct_voq_q[i] <= {VOQ_W{1'b0}};
        rct_age_q[i] <= AGE_SEEN;
      end
    end else begin
      for (i = 0; i < NUM_RECENT; i = i + 1) begin
        if ((i == 0) && pkt_xfer) begin
          rct_age_q[i] <= 2'd1;
        end else if ((rct_age_q[i] != 2'd0) && (rct_age_q[i] != AGE_SEEN)) begin
          rct_age_q[i] <= rct_age_q[i] + 1'b1;
        end
      end
      if (look_disp) begin
        for (i = 1; i < NUM_RECENT; i = i + 1) begin
          rct_voq_q[i] <= rct_voq_q[i-1];
          if ((i == 1) && pkt_xfer) begin
            rct_age_q[i] <= 2'd1;
          end else if ((rct_age_q[i-1] != 2'd0) && (rct_age_q[i-1] != AGE_SEEN)) begin
            rct_age_q[i] <= rct_age_q[i-1] + 1'b1;
          end else begin
            rct_age_q[i] <= rct_age_q[i-1];
          end
        end
        rct_voq_q[0] <= pkt_probe_voq;
        rct_age_q[0] <= 2'd0;
      end
      // restores are in the view by the end of the settle state
      if (pkt_state_q == ST_SETTLE) begin
        for (i = 0; i < NUM_RECENT; i = i + 1) begin
          rct_age_q[i] <= AGE_SEEN;
        end
      end
    end
  end

  // START PERMISSION
  // Without a deadline the permission can follow the start pointer itself, one start every other cycle.
  wire [ SEQ_W-1:0] lst_start_seq = lst_tail_seq - lst_unstarted[SEQ_W-1:0];
  wire [LCNT_W-1:0] start_left = lst_unstarted - {{(LCNT_W - 1) {1'b0}}, pkt_start};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_start_ok <= 1'b0;
      pkt_start_ok_seq <= {SEQ_W{1'b0}};
    end else begin
      pkt_start_ok <= !pkt_closing && !pkt_hb_close && (start_left != {LCNT_W{1'b0}});
      pkt_start_ok_seq <= lst_start_seq + {{(SEQ_W - 1) {1'b0}}, pkt_start};
    end
  end

  // DISPATCH LIST
  htm_drain_list #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_list (
      .clk                (clk),
      .rst_n              (rst_n),
      .lst_push           (pkt_xfer),
      .lst_push_voq       (pkt_disp_voq),
      .lst_push_desc      (pkt_disp_desc),
      .lst_push_wire      ({WIRE_W{1'b0}}),
      .lst_push_latest    ({REL_W{1'b0}}),
      .lst_start          (pkt_start),
      .lst_retire         (pkt_retire),
      .lst_rew_pop        (pkt_rew_pop),
      .lst_tail_seq       (lst_tail_seq),
      .lst_count          (lst_count),
      .lst_unstarted      (lst_unstarted),
      .lst_in_progress    (lst_in_progress),
      .lst_oldest_valid   (lst_oldest_valid),
      .lst_oldest_seq     (lst_oldest_seq),
      .lst_oldest_wire    (lst_oldest_wire),
      .lst_oldest_latest  (lst_oldest_latest),
      .lst_pend_wire      (lst_pend_wire),
      .lst_class_mask     (lst_class_mask),
      .lst_entry_valid    (pkt_entry_valid),
      .lst_entry_voq      (pkt_entry_voq),
      .lst_entry_unstarted(pkt_entry_unstarted),
      .lst_rew_voq        (pkt_rew_voq),
      .lst_rew_desc       (pkt_rew_desc)
  );

  // OUTPUTS
  assign pkt_disp_seq = lst_tail_seq;
  assign pkt_close_req = (pkt_state_q == ST_CLOSE);
  assign pkt_rew_valid = (pkt_state_q == ST_REWIND) && (lst_unstarted != {LCNT_W{1'b0}});
  assign pkt_probe_active = prb_valid_q;
  assign pkt_probe_row = pkt_view_row;

endmodule
