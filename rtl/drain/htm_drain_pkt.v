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

  localparam RND_W = 16;  // round numbers, compared as differences
  localparam NEED_W = 15;
  localparam OVER_W = 19;
  localparam KEY_W = RND_W + CLASS_W;
  localparam QUICK = 4;  // a new head that needs up to this many quanta is paired at once
  localparam QUICK_DEF_W = (QUICK + 1) * DEF_W;
  localparam QUICK_RND_W = (QUICK + 1) * RND_W;

  reg [ST_W-1:0] pkt_state_q;
  reg [1:0] pkt_wait_q;
  reg [CLASS_W-1:0] pkt_class_q;  // class of the turn, or of the last turn
  reg pkt_turn_q;
  reg turn_looked_q;  // the turn has had a look
  reg late_end_q;  // the look before ended the turn where the flops could not foresee it
  reg late_end_d_q;
  reg [DEF_W-1:0] cur_def_q;  // deficit of the class in turn
  reg [DEF_W-1:0] pkt_renew_q;  // that deficit plus its quantum
  reg [RND_W-1:0] rnd_q;  // round of the turn
  reg [ROW_W-1:0] pkt_rr_row_q[0:NUM_CLASSES-1];
  reg [NUM_CLASSES*QUANTUM_W-1:0] qnt_q;  // quanta the pairs are computed with
  reg [NUM_CLASSES-1:0] qnt_zero_q;
  reg qnt_pend_q;

  // LOOK RESULTS, APPLIED A CYCLE LATER
  reg upd_valid_q;  // a dispatch
  reg upd_keep_q;  // the turn goes on after it
  reg upd_renew_q;  // a lone class sent a head that did not fit
  reg upd_miss_q;  // the head did not fit and ended the turn
  reg upd_drop_q;
  reg upd_known_q;  // the probe was of the class's known head
  reg upd_tail_q;  // the frame behind the head is the class's next head
  reg upd_one_q;  // the missed head needs one more quantum
  reg upd_behind_q;  // the view showed the frame behind the dispatched head
  reg upd_late_q;  // that frame is the class's next head but is not fetched yet
  reg upd_next_paired_q;  // the class's next head had its pair at the look
  reg upd_wrap_q;  // the frame behind the head becomes the class's head
  reg upd_head_paired_q;
  reg upd_lone_row_q;  // the probe's row is the class's only eligible row
  wire wrap_write;  // the frame behind becomes the head with its pair
  reg [DEF_W-1:0] upd_next_left_q;
  reg [QUANTUM_W-1:0] upd_quantum_q;
  reg [CLASS_W-1:0] upd_class_q;
  reg [ROW_W-1:0] upd_row_q;
  reg [LEN_W-1:0] upd_len_q;
  reg upd_fits_q;  // the deficit reached the head
  reg [LEN_W-1:0] upd_head_len_q;
  reg [DEF_W-1:0] upd_base_q;  // deficit before the look
  reg [DEF_W-1:0] upd_renew_base_q;  // that deficit plus the quantum
  reg [RND_W-1:0] upd_rnd_q;
  reg [RND_W-1:0] upd_rnd_next_q;
  reg [QUICK_RND_W-1:0] upd_rounds_q;  // the round of the look plus k at [k*RND_W +: RND_W]
  reg [QUICK_RND_W-1:0] upd_next_fins_q;  // the next head's round plus k

  // PROBE IN FLIGHT
  reg prb_valid_q;
  reg [1:0] prb_age_q;
  reg [ROW_W-1:0] prb_row_q;
  reg prb_known_q;
  reg [ROW_W-1:0] prb_after_q;  // the class's first eligible row after the probe's row
  reg prb_picked_q;  // the probe's row came from the row pick, whose row after is registered a cycle later
  reg [2:0] view_probe_q;  // the view row held the probe's row, now and one and two cycles ago

  // LEARN IN FLIGHT
  reg [2:0] lrn_valid_q;
  reg [CLASS_W-1:0] lrn_class_q[0:2];
  reg [2:0] lrn_next_q;  // the next head, else the head
  reg [2:0] lrn_same_q;  // the next head is behind the head in the same VOQ
  reg [ROW_W-1:0] lrn_row_q[0:2];
  reg [2:0] lrn_own_q;  // named by the class in turn for the row after the frames it knows
  reg [2:0] lrn_after_q;  // that row follows the class's next head, else its probe's row
  reg [ROW_W-1:0] lrn_probe_q[0:2];  // row of the class's probe when named

  // RECENT DISPATCHES, NEWEST FIRST
  reg [VOQ_W-1:0] rct_voq_q[0:NUM_RECENT-1];
  reg [AGE_W-1:0] rct_age_q[0:NUM_RECENT-1];  // cycles since the transfer, zero while it waits

  // ROW PICK PER CLASS
  reg [NUM_CLASSES-1:0] pkt_any_q;
  reg [ROW_W-1:0] pkt_row_pick_q[0:NUM_CLASSES-1];
  reg [ROW_W-1:0] after_head_q[0:NUM_CLASSES-1];  // first eligible row after the known head's
  reg [ROW_W-1:0] after_next_q[0:NUM_CLASSES-1];  // and after the next head's
  reg [ROW_W-1:0] cur_after_next_q;
  reg [ROW_W-1:0] cur_after_pick_q;  // first eligible row after the row pick of the class in turn

  // KNOWN HEADS
  reg [NUM_CLASSES-1:0] hd_valid_q;
  reg [NUM_CLASSES-1:0] hd_moved_q;  // written at the last edge
  reg [ROW_W-1:0] hd_row_q[0:NUM_CLASSES-1];
  reg [LEN_W-1:0] hd_len_q[0:NUM_CLASSES-1];
  reg [NUM_CLASSES-1:0] hd_pair_q;
  reg [RND_W-1:0] hd_fin_q[0:NUM_CLASSES-1];  // round in which the head fits
  reg [DEF_W-1:0] hd_left_q[0:NUM_CLASSES-1];  // deficit after it
  reg [DEF_W-1:0] hd_base_q[0:NUM_CLASSES-1];  // deficit at the end of round hd_ref_q
  reg [RND_W-1:0] hd_ref_q[0:NUM_CLASSES-1];
  reg [NUM_CLASSES-1:0] tl_valid_q;  // the frame behind the class's last dispatched head is known
  reg [ROW_W-1:0] tl_row_q[0:NUM_CLASSES-1];
  reg [LEN_W-1:0] tl_len_q[0:NUM_CLASSES-1];
  reg [NUM_CLASSES-1:0] nx_valid_q;
  reg [ROW_W-1:0] nx_row_q[0:NUM_CLASSES-1];
  reg [LEN_W-1:0] nx_len_q[0:NUM_CLASSES-1];
  reg [NUM_CLASSES-1:0] nx_pair_q;
  reg [RND_W-1:0] nx_fin_q[0:NUM_CLASSES-1];
  reg [DEF_W-1:0] nx_left_q[0:NUM_CLASSES-1];

  // HEAD TAKEN LATE, FOR THE NEXT LOOK
  reg fresh_valid_q;
  reg fresh_only_q;  // it was the one class not known
  reg [CLASS_W-1:0] fresh_class_q;
  reg [KEY_W-1:0] fresh_key_q;
  reg [ROW_W-1:0] fresh_row_q;
  reg [RND_W-1:0] fresh_fin_q;
  reg [DEF_W-1:0] fresh_sum_q;

  // PICK TERMS
  reg others_known_q;
  reg best_valid_q;
  reg [KEY_W-1:0] best_key_q;
  reg [CLASS_W-1:0] best_class_q;
  reg [ROW_W-1:0] best_row_q;
  reg [RND_W-1:0] best_fin_q;
  reg [DEF_W-1:0] best_sum_q;
  reg self_cand_q;
  reg self_known_q;
  reg [KEY_W-1:0] self_key_q;
  reg [DEF_W-1:0] self_sum_q;
  reg next_end_q;  // the class in turn ends it after its known head
  reg [KEY_W-1:0] next_key_q;
  reg [ROW_W-1:0] next_row_q;
  reg [RND_W-1:0] next_fin_q;
  reg [DEF_W-1:0] next_sum_q;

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
  wire quantum_moved_unused = csr_quantum_moved;
  /* verilator lint_on UNUSEDSIGNAL */

  wire pkt_xfer = pkt_disp_valid && pkt_disp_ready;
  wire [VOQ_W-1:0] pkt_probe_voq = {prb_row_q, pkt_class_q};
  wire pkt_closing = (pkt_state_q != ST_SELECT);
  wire select_open = !pkt_hb_close && (pkt_state_q == ST_SELECT);

  integer c;
  integer r;
  integer i;

  // ROUND ROBIN OVER ROWS
  // First eligible row at or after a pointer, else the lowest. Each search is a tree of pairs, because a
  // written loop that keeps the last match becomes a chain through every row.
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

  function [ROW_W-1:0] row_from;  // first row at or after the pointer, wrapping
    input [ROW_SLOTS-1:0] rows;
    input [ROW_W-1:0] pointer;
    reg [ROW_SLOTS-1:0] ahead_rows;
    reg [ROW_W:0] ahead_first;
    reg [ROW_W:0] wrap_first;
    integer slot;
    begin
      for (slot = 0; slot < ROW_SLOTS; slot = slot + 1) begin
        ahead_rows[slot] = rows[slot] && (slot[ROW_W-1:0] >= pointer);
      end
      ahead_first = first_row(ahead_rows);
      wrap_first = first_row(rows);
      row_from = (ahead_first[ROW_W] || !wrap_first[ROW_W]) ? ahead_first[ROW_W-1:0] : wrap_first[ROW_W-1:0];
    end
  endfunction

  reg [ROW_SLOTS-1:0] elig_rows[0:NUM_CLASSES-1];

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      elig_rows[c] = {ROW_SLOTS{1'b0}};
      for (r = 0; r < NUM_DESTS; r = r + 1) begin
        elig_rows[c][r] = pkt_elig[r*NUM_CLASSES+c];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : row_pick
    reg [ROW_W:0] any_first;
    if (!rst_n) begin
      pkt_any_q <= {NUM_CLASSES{1'b0}};
      cur_after_next_q <= {ROW_W{1'b0}};
      cur_after_pick_q <= {ROW_W{1'b0}};
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        pkt_row_pick_q[c] <= {ROW_W{1'b0}};
        after_head_q[c]   <= {ROW_W{1'b0}};
        after_next_q[c]   <= {ROW_W{1'b0}};
      end
    end else begin
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        any_first = first_row(elig_rows[c]);
        pkt_any_q[c] <= any_first[ROW_W];
        pkt_row_pick_q[c] <= row_from(elig_rows[c], pkt_rr_row_q[c]);
        after_head_q[c] <= row_from(elig_rows[c], hd_row_q[c] + 1'b1);
        after_next_q[c] <= row_from(elig_rows[c], nx_row_q[c] + 1'b1);
      end
      cur_after_next_q <= row_from(elig_rows[pkt_class_q], nx_row_q[pkt_class_q] + 1'b1);
      cur_after_pick_q <= row_from(elig_rows[pkt_class_q], pkt_row_pick_q[pkt_class_q] + 1'b1);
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

  // A learn may have taken the view row while the probe waited, and the probe is then named again.
  wire look_due = prb_valid_q && (prb_age_q == LOOK_AGE);
  wire look = look_due && view_probe_q[2];
  wire look_restart = look_due && !view_probe_q[2];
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
  // A class alone on the packet path has no rounds to weigh. It sends every head at once, with the deficit
  // plus one quantum when that reaches the head and with a deficit of zero after it otherwise.
  wire look_lone = ((pkt_any_q & ~({{(NUM_CLASSES - 1) {1'b0}}, 1'b1} << pkt_class_q)) == {NUM_CLASSES{1'b0}});
  wire look_wait = !pkt_hb_close && (!look_room || (pkt_disp_valid && !pkt_disp_ready) || look_unready);
  wire look_go = look && !look_wait;
  wire look_valid = look_shifted ? look_next_valid : (look_head_valid && look_head_ready);
  wire [LEN_W-1:0] look_len = look_shifted ? look_next_len : look_head_len;
  wire look_drop = pkt_hb_close || !pkt_elig[pkt_probe_voq] || !look_valid;
  wire look_fits;  // the deficit reaches the length
  wire look_renew_fits;  // the deficit plus a quantum reaches it
  wire look_renew = !look_fits && look_lone;
  wire look_send = look_fits || look_lone;
  wire look_disp = look_go && !look_drop && look_send;

  // DEFICIT TERMS
  // The length from the view only meets the low bits of the deficit and of the renewed deficit in the fit
  // compares. The deficit left is subtracted a cycle later from registered operands. A look comes at least
  // three cycles after the deficit of its turn was written.
  localparam HIGH_W = DEF_W - LEN_W;
  wire [QUANTUM_W-1:0] cur_quantum = qnt_q[pkt_class_q*QUANTUM_W+:QUANTUM_W];
  wire [DEF_W-1:0] look_deficit = cur_def_q;
  wire [DEF_W-1:0] look_renew_sum = cur_def_q + {{(DEF_W - QUANTUM_W) {1'b0}}, cur_quantum};

  localparam [DEF_W:0] MIN_BYTES = MIN_FRAME;
  wire [DEF_W:0] look_min_less = {1'b0, look_deficit} - MIN_BYTES;
  reg [DEF_W-1:0] min_less_q;
  reg min_short_q;  // the deficit is below a minimum frame

  always @(posedge clk) begin
    min_less_q  <= look_min_less[DEF_W-1:0];
    min_short_q <= look_min_less[DEF_W];
  end

  wire [HIGH_W-1:0] fit_high = look_deficit[DEF_W-1:LEN_W];
  wire [HIGH_W-1:0] renew_high = pkt_renew_q[DEF_W-1:LEN_W];
  // Every class's lengths in the view are compared side by side, and the class of the turn then picks one
  // borrow, so the select of the view by class is not in front of the compares that steer the look.
  reg [NUM_CLASSES-1:0] class_fit_reach;  // no borrow out of the low bits
  reg [NUM_CLASSES-1:0] class_renew_reach;
  reg [NUM_CLASSES-1:0] class_min_reach;

  genvar v;
  generate
    for (v = 0; v < NUM_CLASSES; v = v + 1) begin : g_view_fit
      wire [LEN_W-1:0] length = look_shifted ? pkt_view_next_len[v*LEN_W+:LEN_W] :
          pkt_view_head_len[v*LEN_W+:LEN_W];
      wire fit_reach;
      wire renew_reach;
      wire min_reach;

      /* verilator lint_off PINCONNECTEMPTY */
      htm_drain_add #(
          .WIDTH(LEN_W)
      ) u_fit (
          .add_a(look_deficit[LEN_W-1:0]),
          .add_b(~length),
          .add_cin(1'b1),
          .add_sum(),
          .add_cout(fit_reach)
      );

      htm_drain_add #(
          .WIDTH(LEN_W)
      ) u_renew (
          .add_a(pkt_renew_q[LEN_W-1:0]),
          .add_b(~length),
          .add_cin(1'b1),
          .add_sum(),
          .add_cout(renew_reach)
      );

      htm_drain_add #(
          .WIDTH(LEN_W)
      ) u_min (
          .add_a(min_less_q[LEN_W-1:0]),
          .add_b(~length),
          .add_cin(1'b1),
          .add_sum(),
          .add_cout(min_reach)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      always @(*) begin
        class_fit_reach[v] = fit_reach;
        class_renew_reach[v] = renew_reach;
        class_min_reach[v] = min_reach;
      end
    end
  endgenerate

  wire fit_low_reach = class_fit_reach[pkt_class_q];
  wire renew_low_reach = class_renew_reach[pkt_class_q];
  wire min_low_reach = class_min_reach[pkt_class_q];

  assign look_fits = (fit_high != {HIGH_W{1'b0}}) || fit_low_reach;
  assign look_renew_fits = (renew_high != {HIGH_W{1'b0}}) || renew_low_reach;

  // DEFICIT LEFT
  // A head that neither fits nor fits with one more quantum leaves a deficit of zero, which only a lone
  // class sends.
  wire [DEF_W-1:0] upd_deficit;
  wire [DEF_W-1:0] upd_deficit_from = upd_fits_q ? upd_base_q : upd_renew_base_q;
  wire [DEF_W-1:0] upd_deficit_sum;

  /* verilator lint_off PINCONNECTEMPTY */
  htm_drain_add #(
      .WIDTH(DEF_W)
  ) u_upd_deficit (
      .add_a(upd_deficit_from),
      .add_b(~{{(DEF_W - LEN_W) {1'b0}}, upd_head_len_q}),
      .add_cin(1'b1),
      .add_sum(upd_deficit_sum),
      .add_cout()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign upd_deficit = (upd_fits_q || upd_one_q) ? upd_deficit_sum : {DEF_W{1'b0}};

  // NEXT ROUNDS
  // The increments of rounds are prefix adders too, because synthesis builds a written one as a ripple
  // chain behind the select in front of it. Heads that need up to QUICK quanta are paired at once.
  wire [QUICK_RND_W-1:0] round_plus;  // the present round plus k at [k*RND_W +: RND_W]
  wire [RND_W-1:0] next_round = round_plus[RND_W+:RND_W];

  genvar q;
  generate
    for (q = 0; q <= QUICK; q = q + 1) begin : g_round
      localparam [RND_W-1:0] STEP = q;

      /* verilator lint_off PINCONNECTEMPTY */
      htm_drain_add #(
          .WIDTH(RND_W)
      ) u_plus (
          .add_a(rnd_q),
          .add_b(STEP),
          .add_cin(1'b0),
          .add_sum(round_plus[q*RND_W+:RND_W]),
          .add_cout()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // the next head's round plus k, registered at the look for the frame kept behind it
  wire [QUICK_RND_W-1:0] next_fins;
  wire [RND_W-1:0] next_fin_base = nx_fin_q[pkt_class_q];

  generate
    for (q = 0; q <= QUICK; q = q + 1) begin : g_next_fin
      localparam [RND_W-1:0] STEP = q;

      /* verilator lint_off PINCONNECTEMPTY */
      htm_drain_add #(
          .WIDTH(RND_W)
      ) u_plus (
          .add_a(next_fin_base),
          .add_b(STEP),
          .add_cin(1'b0),
          .add_sum(next_fins[q*RND_W+:RND_W]),
          .add_cout()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // first k whose sum reaches, one-hot, for reach bits that rise with k
  function [QUICK:0] first_reach;
    input [QUICK:0] reach;
    integer k;
    begin
      for (k = 0; k <= QUICK; k = k + 1) begin
        first_reach[k] = reach[k] && ((k == 0) || !reach[(k>0)?k-1:0]);
      end
    end
  endfunction

  function [DEF_W-1:0] pick_def;
    input [QUICK:0] reach;
    input [QUICK_DEF_W-1:0] values;
    reg [QUICK:0] first;
    integer k;
    begin
      first = first_reach(reach);
      pick_def = values[QUICK*DEF_W+:DEF_W] & {DEF_W{!reach[QUICK]}};
      for (k = 0; k <= QUICK; k = k + 1) begin
        pick_def = pick_def | ({DEF_W{first[k]}} & values[k*DEF_W+:DEF_W]);
      end
    end
  endfunction

  function [RND_W-1:0] pick_rnd;
    input [QUICK:0] reach;
    input [QUICK_RND_W-1:0] values;
    reg [QUICK:0] first;
    integer k;
    begin
      first = first_reach(reach);
      pick_rnd = values[QUICK*RND_W+:RND_W] & {RND_W{!reach[QUICK]}};
      for (k = 0; k <= QUICK; k = k + 1) begin
        pick_rnd = pick_rnd | ({RND_W{first[k]}} & values[k*RND_W+:RND_W]);
      end
    end
  endfunction

  // FRAME BEHIND A LONE ROW
  // A class learns nothing while it holds the turn, so a class whose only row is that of its known head
  // takes the frame behind the head from the view of the look. The rounds of that frame are weighed in the
  // look from the deficit the head leaves, and the next turn can then be picked ahead as for a known head.
  // The deficit left and its sums with up to QUICK quanta are registered a cycle ahead of the look, so
  // the view's length meets flops in the compares.
  wire [DEF_W-1:0] head_left = hd_left_q[pkt_class_q];
  wire [DEF_W-1:0] cur_triple;
  wire [QUICK_DEF_W-1:0] head_sums;

  /* verilator lint_off PINCONNECTEMPTY */
  htm_drain_add #(
      .WIDTH(DEF_W)
  ) u_triple (
      .add_a({{(DEF_W - QUANTUM_W) {1'b0}}, cur_quantum}),
      .add_b({{(DEF_W - QUANTUM_W - 1) {1'b0}}, cur_quantum, 1'b0}),
      .add_cin(1'b0),
      .add_sum(cur_triple),
      .add_cout()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  generate
    for (q = 0; q <= QUICK; q = q + 1) begin : g_head_sum
      wire [DEF_W-1:0] multiple = (q == 3) ? cur_triple : ({{(DEF_W - QUANTUM_W) {1'b0}}, cur_quantum} << (q / 2));

      /* verilator lint_off PINCONNECTEMPTY */
      htm_drain_add #(
          .WIDTH(DEF_W)
      ) u_sum (
          .add_a(head_left),
          .add_b((q == 0) ? {DEF_W{1'b0}} : multiple),
          .add_cin(1'b0),
          .add_sum(head_sums[q*DEF_W+:DEF_W]),
          .add_cout()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  reg [QUICK_DEF_W-1:0] wrap_sums_q;  // deficit left plus k quanta at [k*DEF_W +: DEF_W]
  reg wrap_ready_q;  // the head of the class in turn had its pair a cycle ago
  reg [CLASS_W-1:0] wrap_class_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrap_ready_q <= 1'b0;
      wrap_class_q <= {CLASS_W{1'b0}};
    end else begin
      wrap_ready_q <= hd_valid_q[pkt_class_q] && hd_pair_q[pkt_class_q];
      wrap_class_q <= pkt_class_q;
    end
  end

  always @(posedge clk) begin
    wrap_sums_q <= head_sums;
  end

  // every class's frame behind against the sums, picked by the class of the turn at the end
  reg [NUM_CLASSES-1:0] class_behind[0:QUICK];
  reg [QUICK:0] behind_fits;  // bit k: the deficit left plus k quanta reaches the frame behind

  generate
    for (v = 0; v < NUM_CLASSES; v = v + 1) begin : g_view_behind
      wire [LEN_W-1:0] length = pkt_view_next_len[v*LEN_W+:LEN_W];

      for (q = 0; q <= QUICK; q = q + 1) begin : g_quanta
        wire reach;

        /* verilator lint_off PINCONNECTEMPTY */
        htm_drain_add #(
            .WIDTH(LEN_W)
        ) u_reach (
            .add_a(wrap_sums_q[q*DEF_W+:LEN_W]),
            .add_b(~length),
            .add_cin(1'b1),
            .add_sum(),
            .add_cout(reach)
        );
        /* verilator lint_on PINCONNECTEMPTY */

        always @(*) begin
          class_behind[q][v] = reach;
        end
      end
    end
  endgenerate

  always @(*) begin
    for (i = 0; i <= QUICK; i = i + 1) begin
      behind_fits[i] = (wrap_sums_q[i*DEF_W+LEN_W+:HIGH_W] != {HIGH_W{1'b0}}) || class_behind[i][pkt_class_q];
    end
  end

  wire wrap_row = (hd_row_q[pkt_class_q] == prb_row_q) && (after_head_q[pkt_class_q] == prb_row_q);
  // A head written at the last edge has no registered sums yet. Only writes that set hd_moved_q change a
  // paired head.
  wire wrap_sums_ok = wrap_ready_q && (wrap_class_q == pkt_class_q) && !hd_moved_q[pkt_class_q];
  // a next head learned behind the head in the same VOQ and not yet paired is the frame behind
  wire wrap_next_open = !nx_valid_q[pkt_class_q] || ((nx_row_q[pkt_class_q] == prb_row_q) && !nx_pair_q[pkt_class_q]);
  wire wrap_cand = prb_known_q && !look_shifted && !look_lone && hd_valid_q[pkt_class_q] &&
      hd_pair_q[pkt_class_q] && wrap_sums_ok && wrap_next_open && wrap_row &&
      (hd_fin_q[pkt_class_q] == rnd_q);
  wire look_wrap = wrap_cand && look_next_valid;
  wire wrap_out = look_wrap && !behind_fits[0];  // the frame behind ends the turn

  // END OF TURN
  // A turn also ends at the dispatch that leaves less than a minimum frame of deficit, because no legal
  // frame can fit after it and a probe to find that out would cost a whole look. The compare is split
  // like the deficit, with the deficit less a minimum frame registered ahead of the look.
  wire look_keep = !min_short_q && ((min_less_q[DEF_W-1:LEN_W] != {HIGH_W{1'b0}}) || min_low_reach);

  // Below two minimum frames every head ends the turn, whether it fits or not, so the turn end is known
  // from flops before the view. That covers every turn of 64-byte frames.
  localparam [DEF_W-1:0] TWO_MIN_BYTES = 2 * MIN_FRAME;
  reg twice_short_q;

  always @(posedge clk) begin
    twice_short_q <= (look_deficit < TWO_MIN_BYTES);
  end

  // HEAD TAKEN LATE
  // A head taken late reaches the registered pick terms a cycle after its pair, so the look in that cycle
  // weighs it from the flops written at the take.
  wire fresh_use = fresh_valid_q && (fresh_class_q != pkt_class_q) && pkt_any_q[fresh_class_q] &&
      hd_valid_q[fresh_class_q] && hd_pair_q[fresh_class_q];
  wire fresh_first = fresh_use && (!best_valid_q || (fresh_key_q < best_key_q));
  wire others_known = others_known_q || (fresh_use && fresh_only_q);
  wire best_valid = best_valid_q || fresh_use;
  wire [KEY_W-1:0] best_key = fresh_first ? fresh_key_q : best_key_q;
  wire [CLASS_W-1:0] best_class = fresh_first ? fresh_class_q : best_class_q;
  wire [ROW_W-1:0] best_row = fresh_first ? fresh_row_q : best_row_q;
  wire [RND_W-1:0] best_fin = fresh_first ? fresh_fin_q : best_fin_q;
  wire [DEF_W-1:0] best_sum = fresh_first ? fresh_sum_q : best_sum_q;

  // PICK
  // The next turn goes to the class whose known head fits in the earliest round, lowest class first within
  // a round. Rounds in which no class can send are skipped in that step, because every waiting class holds
  // the round in which its head fits (hd_fin_q) and the deficit left after it. The class of the last turn
  // is compared on its own, with its exact round where known and one round ahead otherwise.
  wire [KEY_W-1:0] self_bound = {{(RND_W - 1) {1'b0}}, 1'b1, pkt_class_q};
  wire known_end = prb_known_q && next_end_q;
  wire [KEY_W-1:0] ahead_self_key = known_end ? next_key_q : self_bound;
  wire ahead_best = others_known && best_valid && (best_key < ahead_self_key);
  wire ahead_self = others_known && known_end && (!best_valid || (next_key_q < best_key));
  wire look_take = look_go && !look_drop;
  wire end_if_fits = (!look_keep || known_end || wrap_out) && !look_lone;
  wire look_end = look_take && (look_fits ? end_if_fits : !look_lone);

  // A frame behind that needs up to QUICK quanta has its exact round, and one that needs more is at least
  // QUICK + 1 rounds ahead. Every key is compared from flops and the view's signs pick one.
  wire wrap_end = wrap_out && look_fits;
  reg [QUICK+1:0] best_before;  // bit k: the best class comes before the class's own round k
  reg [QUICK+1:0] self_before;

  always @(*) begin
    for (i = 1; i <= QUICK + 1; i = i + 1) begin
      best_before[i] = best_key < {i[RND_W-1:0], pkt_class_q};
      self_before[i] = {i[RND_W-1:0], pkt_class_q} < best_key;
    end
    best_before[0] = 1'b0;
    self_before[0] = 1'b0;
  end

  wire [QUICK:0] behind_first = first_reach(behind_fits);
  reg wrap_best_key;
  reg wrap_self_key;

  always @(*) begin
    wrap_best_key = best_before[QUICK+1] && !behind_fits[QUICK];
    wrap_self_key = 1'b0;
    for (i = 1; i <= QUICK; i = i + 1) begin
      wrap_best_key = wrap_best_key || (behind_first[i] && best_before[i]);
      wrap_self_key = wrap_self_key || (behind_first[i] && self_before[i]);
    end
  end

  wire wrap_best = others_known && best_valid && wrap_best_key;
  wire wrap_self = others_known && behind_fits[QUICK] && (!best_valid || wrap_self_key);
  wire end_ahead = look_take && !look_lone && (wrap_end ? (wrap_best || wrap_self) :
      ((twice_short_q || known_end) && (ahead_best || ahead_self)));

  // The state of the last class is written a cycle after its look and reaches the registered terms a cycle
  // later, so until then only its bound is used.
  wire self_stale = late_end_q || late_end_d_q;
  wire self_exact = self_known_q && !self_stale;
  wire [KEY_W-1:0] idle_self_key = self_exact ? self_key_q : self_bound;
  wire idle_best = others_known && best_valid && (!self_cand_q || (best_key < idle_self_key));
  wire idle_self = others_known && self_cand_q && self_exact && (!best_valid || (self_key_q < best_key));
  wire idle_open = select_open && !pkt_turn_q && (!prb_valid_q || late_end_q);
  wire idle_pick = idle_open && (idle_best || idle_self);

  wire pick_best = end_ahead ? (wrap_end ? wrap_best : ahead_best) : (idle_pick && idle_best);
  wire pick_fire = end_ahead || idle_pick;
  wire [CLASS_W-1:0] pick_class = pick_best ? best_class : pkt_class_q;
  wire [ROW_W-1:0] ahead_row = wrap_end ? prb_row_q : next_row_q;
  wire [RND_W-1:0] ahead_fin = wrap_end ? pick_rnd(behind_fits, round_plus) : next_fin_q;
  wire [DEF_W-1:0] ahead_sum = wrap_end ? pick_def(behind_fits, wrap_sums_q) : next_sum_q;
  wire [ROW_W-1:0] pick_row = pick_best ? best_row : (end_ahead ? ahead_row : hd_row_q[pkt_class_q]);
  wire [RND_W-1:0] pick_fin = pick_best ? best_fin : (end_ahead ? ahead_fin : hd_fin_q[pkt_class_q]);
  wire [DEF_W-1:0] pick_sum = pick_best ? best_sum : (end_ahead ? ahead_sum : self_sum_q);

  // PROBE
  // The next probe of the class in turn is named in the look cycle, so a probe is decided every three cycles.
  // It takes the known next head when the look is of the known head, else the row after the pointer.
  wire probe_ready = pkt_turn_q && pkt_any_q[pkt_class_q] && select_open;
  wire stay_known = prb_valid_q ? (prb_known_q && (nx_valid_q[pkt_class_q] || look_wrap)) :
      hd_valid_q[pkt_class_q];
  wire [ROW_W-1:0] stay_row = !stay_known ? pkt_row_pick_q[pkt_class_q] : (!prb_valid_q ? hd_row_q[pkt_class_q] :
      (nx_valid_q[pkt_class_q] ? nx_row_q[pkt_class_q] : prb_row_q));
  wire stay_issue = look ? (look_go && !end_ahead && probe_ready) : (!prb_valid_q && probe_ready);
  wire probe_issue = pick_fire || look_restart || (stay_issue && !late_end_q);
  wire [ROW_W-1:0] probe_row = pick_fire ? pick_row : (look_restart ? prb_row_q : stay_row);
  wire probe_known = pick_fire ? 1'b1 : (look_restart ? prb_known_q : stay_known);
  wire [ROW_W-1:0] next_after = (next_row_q == hd_row_q[pkt_class_q]) ? after_head_q[pkt_class_q] : cur_after_next_q;
  wire [ROW_W-1:0] pick_after = pick_best ? after_head_q[best_class] : (end_ahead ? next_after :
      after_head_q[pkt_class_q]);
  wire [ROW_W-1:0] stay_after = !prb_valid_q ? after_head_q[pkt_class_q] : cur_after_next_q;
  wire [ROW_W-1:0] probe_after = pick_fire ? pick_after : (look_restart ? prb_after_q : stay_after);

  // LEARN
  // A class out of turn learns the length of its head, then of the frame after it, from a view of its own.
  // A learn takes the view row for the cycle after a probe is named, and the probe's row is named again for
  // its look cycle, so a dispatch still leaves from the row the view showed. A VOQ with a dispatch that the
  // view does not show yet is left for later.
  reg [NUM_CLASSES-1:0] lrn_want;
  reg [NUM_CLASSES-1:0] lrn_busy;
  reg [ROW_W-1:0] lrn_target[0:NUM_CLASSES-1];
  reg [NUM_CLASSES-1:0] lrn_clean;

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      lrn_busy[c] = 1'b0;
      for (i = 0; i < 3; i = i + 1) begin
        if (lrn_valid_q[i] && (lrn_class_q[i] == c[CLASS_W-1:0])) begin
          lrn_busy[c] = 1'b1;
        end
      end
      lrn_target[c] = hd_valid_q[c] ? after_head_q[c] : pkt_row_pick_q[c];
      lrn_clean[c] = !(prb_valid_q && (pkt_probe_voq == {lrn_target[c], c[CLASS_W-1:0]}));
      for (i = 0; i < NUM_RECENT; i = i + 1) begin
        if ((rct_voq_q[i] == {lrn_target[c], c[CLASS_W-1:0]}) && (rct_age_q[i] != AGE_SEEN)) begin
          lrn_clean[c] = 1'b0;
        end
      end
      lrn_want[c] = pkt_any_q[c] && !(pkt_turn_q && (pkt_class_q == c[CLASS_W-1:0])) && !lrn_busy[c] &&
          !hd_moved_q[c] && (!hd_valid_q[c] || !nx_valid_q[c]) && lrn_clean[c];
    end
  end

  reg [CLASS_W-1:0] lrn_pick;

  always @(*) begin
    lrn_pick = {CLASS_W{1'b0}};
    for (c = NUM_CLASSES - 1; c >= 0; c = c - 1) begin
      if (lrn_want[c]) begin
        lrn_pick = c[CLASS_W-1:0];
      end
    end
  end

  // The class in turn learns the row after the last frame it knows, in the slot after each of its probes,
  // because a class of several rows would leave its turn with no head otherwise. That learn lands in the
  // cycle in which its probe's look is applied and follows the dispatch there.
  // The rows after are registered when the probe is named, from the search that found its row.
  wire own_after_next = nx_valid_q[pkt_class_q] && (nx_row_q[pkt_class_q] != prb_row_q);
  wire [ROW_W-1:0] own_target = own_after_next ? after_next_q[pkt_class_q] :
      (prb_picked_q ? cur_after_pick_q : prb_after_q);
  reg own_clean;

  always @(*) begin
    own_clean = 1'b1;
    for (i = 0; i < NUM_RECENT; i = i + 1) begin
      if ((rct_voq_q[i] == {own_target, pkt_class_q}) && (rct_age_q[i] != AGE_SEEN)) begin
        own_clean = 1'b0;
      end
    end
  end

  wire own_want = pkt_turn_q && prb_valid_q && (own_target != prb_row_q) && !lrn_busy[pkt_class_q] && own_clean;
  wire lrn_slot = select_open && !probe_issue && (!prb_valid_q || (prb_age_q == 2'd0));
  wire lrn_issue = lrn_slot && (own_want || (lrn_want != {NUM_CLASSES{1'b0}}));
  wire lrn_own = lrn_slot && own_want;

  // the view of a learn, two cycles after it was named
  wire [CLASS_W-1:0] seen_class = lrn_class_q[2];
  wire [VOQ_W-1:0] seen_voq = {lrn_row_q[2], seen_class};
  wire seen_head_ok = pkt_view_head_valid[seen_class] && pkt_view_head_ready[seen_class];
  // A learn named before its class's turn still lands until the first look of that turn.
  wire seen_ok = lrn_valid_q[2] && !lrn_own_q[2] && select_open && pkt_elig[seen_voq] &&
      !(pkt_turn_q && (pkt_class_q == seen_class) && turn_looked_q) && (lrn_same_q[2] ?
      (seen_head_ok && pkt_view_next_valid[seen_class]) : seen_head_ok);
  wire seen_head = seen_ok && !lrn_next_q[2] && !hd_valid_q[seen_class];
  wire seen_next = seen_ok && lrn_next_q[2] && hd_valid_q[seen_class] && !nx_valid_q[seen_class] &&
      (lrn_same_q[2] == (hd_row_q[seen_class] == lrn_row_q[2]));
  wire [LEN_W-1:0] seen_len = lrn_same_q[2] ? pkt_view_next_len[seen_class*LEN_W+:LEN_W] :
      pkt_view_head_len[seen_class*LEN_W+:LEN_W];

  // An own learn lands only on the look of its probe. Without a known next head the learned frame becomes
  // the head, paired from the deficit the dispatch left. After a next head it becomes the next head, paired
  // from the deficit that one leaves.
  wire own_look = upd_valid_q && !upd_renew_q && (upd_class_q == seen_class) && (upd_row_q == lrn_probe_q[2]);
  wire own_seen = lrn_valid_q[2] && lrn_own_q[2] && select_open && pkt_elig[seen_voq] && seen_head_ok && own_look;
  wire own_head = own_seen && !lrn_after_q[2] && !upd_known_q && !upd_wrap_q;
  wire own_next = own_seen && lrn_after_q[2] && upd_known_q && !upd_tail_q;

  // PAIRS
  // Each class works out the round and the deficit left of its head from the base deficit, and of its next
  // head from what the head leaves. One quantum or less is found at once, more by the divider.
  reg [NUM_CLASSES-1:0] job_live_q;
  reg [NUM_CLASSES-1:0] job_next_q;
  reg [RND_W-1:0] job_from_q[0:NUM_CLASSES-1];  // round the job counts from
  reg [NUM_CLASSES-1:0] touch_head;  // the head or the quanta change at this edge
  reg [NUM_CLASSES-1:0] touch_next;  // the next head changes at this edge
  reg [NUM_CLASSES-1:0] tl_move;  // a kept frame becomes the next head
  reg [NUM_CLASSES-1:0] touch_rest;  // head changes other than the class's own look
  reg [NUM_CLASSES-1:0] touch_kept;  // those not from a view
  reg [NUM_CLASSES-1:0] touch_start;  // head changes from flops, which hold a divide's start
  reg [NUM_CLASSES-1:0] start_void;  // the others, which stop it a cycle later
  reg [NUM_CLASSES-1:0] job_void_q;
  reg [NUM_CLASSES-1:0] touch_next_kept;
  reg [NUM_CLASSES-1:0] shift;  // the next head becomes the head
  reg [NUM_CLASSES-1:0] relabel;
  reg [NUM_CLASSES-1:0] shift_done;  // the divide of the next head ends as it moves up
  wire [NUM_CLASSES-1:0] job_next;
  wire [NUM_CLASSES-1:0] job_quick;
  wire [NUM_CLASSES-1:0] job_start;
  wire [NUM_CLASSES-1:0] job_done;
  wire [NUM_CLASSES*DEF_W-1:0] quick_left;
  wire [NUM_CLASSES*2-1:0] quick_reach;
  wire [NUM_CLASSES*NEED_W-1:0] div_need;
  wire [NUM_CLASSES*DEF_W-1:0] div_left;

  reg [NUM_CLASSES-1:0] start_here;  // the class's next turn is in the present round

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      start_here[c] = (pkt_turn_q && (pkt_class_q == c[CLASS_W-1:0])) || (c[CLASS_W-1:0] > pkt_class_q);
    end
  end

  wire [NUM_CLASSES*RND_W-1:0] pair_fin_all;
  reg [NUM_CLASSES-1:0] took_valid_q;
  reg [NUM_CLASSES*2-1:0] took_reach_q;  // the deficit reaches the head with no quantum, with one
  reg [DEF_W-1:0] took_left_q[0:NUM_CLASSES-1];
  reg [NUM_CLASSES-1:0] took_quick;  // a registered quick pair is written now
  reg [NUM_CLASSES-1:0] pair_head;
  reg [NUM_CLASSES-1:0] pair_next;
  reg [DEF_W-1:0] pair_left[0:NUM_CLASSES-1];
  reg [RND_W-1:0] pair_fin[0:NUM_CLASSES-1];

  genvar g;
  generate
    for (g = 0; g < NUM_CLASSES; g = g + 1) begin : g_pair
      wire [QUANTUM_W-1:0] quantum = qnt_q[g*QUANTUM_W+:QUANTUM_W];
      wire head_job = hd_valid_q[g] && !hd_pair_q[g];
      wire next_job = hd_valid_q[g] && hd_pair_q[g] && nx_valid_q[g] && !nx_pair_q[g];
      wire [OVER_W-1:0] head_over;
      wire [OVER_W-1:0] next_over;
      wire [2:0] head_reach;  // base + kQ reaches the length, k = 0, 1, 2
      wire [2:0] next_reach;
      wire [3*DEF_W-1:0] head_lefts;
      wire [3*DEF_W-1:0] next_lefts;

      // The sums are formed for the head and for the next head side by side and picked at the end, so
      // the choice of job is not in front of the adders.
      htm_drain_pkt_sums #(
          .LEN_W(LEN_W),
          .DEF_W(DEF_W),
          .QUANTUM_W(QUANTUM_W),
          .OVER_W(OVER_W)
      ) u_head_sums (
          .sums_length (hd_len_q[g]),
          .sums_base   (hd_base_q[g]),
          .sums_quantum(quantum),
          .sums_over   (head_over),
          .sums_reach  (head_reach),
          .sums_lefts  (head_lefts)
      );

      htm_drain_pkt_sums #(
          .LEN_W(LEN_W),
          .DEF_W(DEF_W),
          .QUANTUM_W(QUANTUM_W),
          .OVER_W(OVER_W)
      ) u_next_sums (
          .sums_length (nx_len_q[g]),
          .sums_base   (hd_left_q[g]),
          .sums_quantum(quantum),
          .sums_over   (next_over),
          .sums_reach  (next_reach),
          .sums_lefts  (next_lefts)
      );

      wire [OVER_W-1:0] over = head_job ? head_over : next_over;
      wire [2:0] reach = head_job ? head_reach : next_reach;
      wire [3*DEF_W-1:0] lefts = head_job ? head_lefts : next_lefts;
      wire over_two = reach[2];

      assign job_next[g] = next_job;
      assign job_quick[g] = over_two;
      // A learn or a late frame only writes a head that is not known, which no divide is for. A head that
      // leaves or is lost stops its divide a cycle after the start. The divide starts for a quick pair
      // too, and the quick pair stops it a cycle later. The view, the eligible rows and the sums thus stay
      // off the divider's load enables.
      // A zero quantum never gives a head its round, so such a class has no pairs.
      assign job_start[g] = !job_live_q[g] && !touch_start[g] && !qnt_zero_q[g] && (head_job || next_job);
      assign quick_reach[g*2+:2] = reach[1:0];
      assign quick_left[g*DEF_W+:DEF_W] = reach[0] ? lefts[0+:DEF_W] :
          (reach[1] ? lefts[DEF_W+:DEF_W] : lefts[2*DEF_W+:DEF_W]);

      htm_drain_need #(
          .OVER_W(OVER_W),
          .QUANTUM_W(QUANTUM_W),
          .ROUNDS_W(NEED_W),
          .LEFT_W(DEF_W)
      ) u_need (
          .clk         (clk),
          .rst_n       (rst_n),
          .need_start  (job_start[g]),
          .need_over   (over),
          .need_quantum(quantum),
          /* verilator lint_off PINCONNECTEMPTY */
          .need_busy   (),
          /* verilator lint_on PINCONNECTEMPTY */
          .need_done   (job_done[g]),
          .need_rounds (div_need[g*NEED_W+:NEED_W]),
          .need_left   (div_left[g*DEF_W+:DEF_W])
      );

      // ROUND OF THE PAIR
      // A head learned after its deficit's round is clamped to the class's next turn. Every candidate is
      // clamped from flops and the signs of the quick sums only pick one.
      wire clamp = !job_next_q[g];
      wire [RND_W-1:0] from_round = job_from_q[g];
      wire [RND_W-1:0] div_rounds = {{(RND_W - NEED_W) {1'b0}}, div_need[g*NEED_W+:NEED_W]};
      wire [RND_W-1:0] from_one;
      wire [RND_W-1:0] from_two;
      wire [RND_W-1:0] div_round;
      wire [RND_W-1:0] behind_here;  // from_round less the present round
      wire [RND_W-1:0] behind_next;  // from_round less the next round
      wire [RND_W-1:0] div_behind_here;
      wire [RND_W-1:0] div_behind_next;

      /* verilator lint_off PINCONNECTEMPTY */
      htm_drain_add #(
          .WIDTH(RND_W)
      ) u_from_one (
          .add_a(from_round),
          .add_b({RND_W{1'b0}}),
          .add_cin(1'b1),
          .add_sum(from_one),
          .add_cout()
      );

      htm_drain_add #(
          .WIDTH(RND_W)
      ) u_from_two (
          .add_a(from_round),
          .add_b({{(RND_W - 2) {1'b0}}, 2'd2}),
          .add_cin(1'b0),
          .add_sum(from_two),
          .add_cout()
      );

      // less the next round, as the inverted present round with no carry in
      htm_drain_add #(
          .WIDTH(RND_W)
      ) u_behind_here (
          .add_a(from_round),
          .add_b(~rnd_q),
          .add_cin(1'b1),
          .add_sum(behind_here),
          .add_cout()
      );

      htm_drain_add #(
          .WIDTH(RND_W)
      ) u_behind_next (
          .add_a(from_round),
          .add_b(~rnd_q),
          .add_cin(1'b0),
          .add_sum(behind_next),
          .add_cout()
      );

      htm_drain_add #(
          .WIDTH(RND_W)
      ) u_div_round (
          .add_a(from_round),
          .add_b(div_rounds),
          .add_cin(1'b0),
          .add_sum(div_round),
          .add_cout()
      );

      // The divided round less the present round is one carry-save layer and one adder, not two adders.
      wire [RND_W-1:0] div_save = from_round ^ div_rounds ^ ~rnd_q;
      wire [RND_W-2:0] div_carry = (from_round[RND_W-2:0] & div_rounds[RND_W-2:0]) |
          (from_round[RND_W-2:0] & ~rnd_q[RND_W-2:0]) | (div_rounds[RND_W-2:0] & ~rnd_q[RND_W-2:0]);

      htm_drain_add #(
          .WIDTH(RND_W)
      ) u_div_behind_here (
          .add_a(div_save),
          .add_b({div_carry, 1'b0}),
          .add_cin(1'b1),
          .add_sum(div_behind_here),
          .add_cout()
      );

      htm_drain_add #(
          .WIDTH(RND_W)
      ) u_div_behind_next (
          .add_a(div_save),
          .add_b({div_carry, 1'b0}),
          .add_cin(1'b0),
          .add_sum(div_behind_next),
          .add_cout()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      // Both rounds a head can start from are compared at once and the class's place in the round picks
      // one, because that place is a wide decode of the class of the turn.
      wire [RND_W-1:0] start_round = start_here[g] ? rnd_q : next_round;
      wire [RND_W-1:0] behind_by = start_here[g] ? behind_here : behind_next;
      wire div_behind = start_here[g] ? div_behind_here[RND_W-1] : div_behind_next[RND_W-1];
      wire behind_zero = behind_by[RND_W-1];
      wire behind_one = behind_zero && (behind_by != {RND_W{1'b1}});
      wire behind_two = behind_one && (behind_by != {{(RND_W - 1) {1'b1}}, 1'b0});
      wire [RND_W-1:0] fin_zero = (clamp && behind_zero) ? start_round : from_round;
      wire [RND_W-1:0] fin_one = (clamp && behind_one) ? start_round : from_one;
      wire [RND_W-1:0] fin_two = (clamp && behind_two) ? start_round : from_two;
      wire [RND_W-1:0] fin_div = (clamp && div_behind) ? start_round : div_round;
      wire [1:0] took = took_reach_q[g*2+:2];

      assign pair_fin_all[g*RND_W+:RND_W] = !took_quick[g] ? fin_div :
          (took[0] ? fin_zero : (took[1] ? fin_one : fin_two));
    end
  endgenerate

  // A pair is written only while its job is live, and the round it counts from holds until then, so that
  // round is registered at the start and the choice of head is not in front of the adders. When the head
  // moves up during a divide, its round becomes the reference of the new head, which is the same value.
  always @(posedge clk) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      if (job_start[c]) begin
        job_from_q[c] <= job_next[c] ? hd_fin_q[c] : hd_ref_q[c];
      end
    end
  end

  // QUICK PAIRS
  // A pair of two quanta or fewer is registered from the sums and written a cycle later while its divide is
  // still live, because the sums and the writes of a pair do not fit in one cycle.

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      took_valid_q <= {NUM_CLASSES{1'b0}};
      job_void_q <= {NUM_CLASSES{1'b0}};
      took_reach_q <= {NUM_CLASSES * 2{1'b0}};
    end else begin
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        took_valid_q[c] <= job_start[c] && job_quick[c] && !start_void[c];
        job_void_q[c] <= job_start[c] && start_void[c];
        took_reach_q[c*2+:2] <= quick_reach[c*2+:2];
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      took_left_q[c] <= quick_left[c*DEF_W+:DEF_W];
    end
  end

  // results written at this edge, from the quick path or the divider
  always @(*) begin : pair_terms
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      took_quick[c] = took_valid_q[c] && job_live_q[c];
      // A learn or a late frame writes only a head that is not known and clears its pair after this write,
      // so the view stays off these enables.
      pair_head[c] = !touch_kept[c] && !touch_start[c] && job_live_q[c] && (took_quick[c] || job_done[c]) &&
          !job_next_q[c];
      pair_next[c] = !touch_kept[c] && !touch_start[c] && !touch_next_kept[c] && job_live_q[c] &&
          (took_quick[c] || job_done[c]) && job_next_q[c];
      pair_left[c] = took_quick[c] ? took_left_q[c] : div_left[c*DEF_W+:DEF_W];
      pair_fin[c] = pair_fin_all[c*RND_W+:RND_W];
    end
  end

  // PICK TERMS
  // Every key is the class's round less the present one, then the class, and the smallest key is taken.
  // The rounds are compared in pairs side by side and the winner is picked one-hot, because a loop that
  // keeps the lowest key so far becomes a chain through every class. A pair compares the difference of its
  // two rounds, which orders them as the keys do because every known round is within 2^15 of the present
  // one, and keeps the present round off the compares.
  wire [NUM_CLASSES*RND_W-1:0] key_round;
  wire [NUM_CLASSES*NUM_CLASSES-1:0] key_beats;  // [c*NUM_CLASSES+d]: class c comes before class d
  reg [NUM_CLASSES-1:0] key_valid;
  reg [NUM_CLASSES-1:0] key_win;
  reg [DEF_W-1:0] head_sum[0:NUM_CLASSES-1];

  genvar h;
  generate
    for (g = 0; g < NUM_CLASSES; g = g + 1) begin : g_key
      /* verilator lint_off PINCONNECTEMPTY */
      htm_drain_add #(
          .WIDTH(RND_W)
      ) u_key (
          .add_a(hd_fin_q[g]),
          .add_b(~rnd_q),
          .add_cin(1'b1),
          .add_sum(key_round[g*RND_W+:RND_W]),
          .add_cout()
      );
      /* verilator lint_on PINCONNECTEMPTY */
      assign key_beats[g*NUM_CLASSES+g] = 1'b1;
      for (h = g + 1; h < NUM_CLASSES; h = h + 1) begin : g_versus
        wire [RND_W-1:0] apart;  // round of class h less that of class g
        htm_drain_add #(
            .WIDTH(RND_W)
        ) u_cmp (
            .add_a(hd_fin_q[h]),
            .add_b(~hd_fin_q[g]),
            .add_cin(1'b1),
            .add_sum(apart),
            /* verilator lint_off PINCONNECTEMPTY */
            .add_cout()
            /* verilator lint_on PINCONNECTEMPTY */
        );
        wire not_later = !apart[RND_W-1];  // the round of class h is not before that of class g
        assign key_beats[g*NUM_CLASSES+h] = not_later;
        assign key_beats[h*NUM_CLASSES+g] = !not_later;
      end
    end
  endgenerate

  always @(*) begin : key_pick
    reg others_clear;
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      key_valid[c] = pkt_any_q[c] && (qnt_q[c*QUANTUM_W+:QUANTUM_W] != {QUANTUM_W{1'b0}}) &&
          (c[CLASS_W-1:0] != pkt_class_q) && hd_valid_q[c] && hd_pair_q[c];
      head_sum[c] = {{(DEF_W - LEN_W) {1'b0}}, hd_len_q[c]} + hd_left_q[c];
    end
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      others_clear = 1'b1;
      for (i = 0; i < NUM_CLASSES; i = i + 1) begin
        if (key_valid[i] && !key_beats[c*NUM_CLASSES+i]) begin
          others_clear = 1'b0;
        end
      end
      key_win[c] = key_valid[c] && others_clear;
    end
  end

  reg [NUM_CLASSES-1:0] others_unknown;

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      others_unknown[c] = pkt_any_q[c] && (qnt_q[c*QUANTUM_W+:QUANTUM_W] != {QUANTUM_W{1'b0}}) &&
          (c[CLASS_W-1:0] != pkt_class_q) && !(hd_valid_q[c] && hd_pair_q[c]);
    end
  end

  always @(posedge clk or negedge rst_n) begin : pick_terms
    reg all_known;
    reg [KEY_W-1:0] low_key;
    reg [CLASS_W-1:0] low_class;
    reg [ROW_W-1:0] low_row;
    reg [RND_W-1:0] low_fin;
    reg [DEF_W-1:0] low_sum;
    reg head_late;
    reg lone_zero;
    reg [CLASS_W-1:0] lone_class;
    if (!rst_n) begin
      others_known_q <= 1'b0;
      best_valid_q <= 1'b0;
      best_key_q <= {KEY_W{1'b0}};
      best_class_q <= {CLASS_W{1'b0}};
      best_row_q <= {ROW_W{1'b0}};
      best_fin_q <= {RND_W{1'b0}};
      best_sum_q <= {DEF_W{1'b0}};
      self_cand_q <= 1'b0;
      self_known_q <= 1'b0;
      self_key_q <= {KEY_W{1'b0}};
      self_sum_q <= {DEF_W{1'b0}};
      next_end_q <= 1'b0;
      next_key_q <= {KEY_W{1'b0}};
      next_row_q <= {ROW_W{1'b0}};
      next_fin_q <= {RND_W{1'b0}};
      next_sum_q <= {DEF_W{1'b0}};
    end else begin
      all_known = 1'b1;
      low_key = {KEY_W{1'b0}};
      low_class = {CLASS_W{1'b0}};
      low_row = {ROW_W{1'b0}};
      low_fin = {RND_W{1'b0}};
      low_sum = {DEF_W{1'b0}};
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        if (others_unknown[c]) begin
          all_known = 1'b0;
        end
        // one-hot select
        low_key = low_key | ({KEY_W{key_win[c]}} & {key_round[c*RND_W+:RND_W], c[CLASS_W-1:0]});
        low_class = low_class | ({CLASS_W{key_win[c]}} & c[CLASS_W-1:0]);
        low_row = low_row | ({ROW_W{key_win[c]}} & hd_row_q[c]);
        low_fin = low_fin | ({RND_W{key_win[c]}} & hd_fin_q[c]);
        low_sum = low_sum | ({DEF_W{key_win[c]}} & head_sum[c]);
      end
      // A class alone with a zero quantum has no round, and it is offered as the best class in the present
      // round with no deficit, because a class alone sends whatever its deficit.
      lone_zero = 1'b0;
      lone_class = {CLASS_W{1'b0}};
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        if ((pkt_any_q == ({{(NUM_CLASSES - 1) {1'b0}}, 1'b1} << c)) && qnt_zero_q[c]) begin
          lone_zero  = 1'b1;
          lone_class = c[CLASS_W-1:0];
        end
      end
      others_known_q <= all_known || lone_zero;
      best_valid_q <= (key_valid != {NUM_CLASSES{1'b0}}) || lone_zero;
      best_key_q <= lone_zero ? {{RND_W{1'b0}}, lone_class} : low_key;
      best_class_q <= lone_zero ? lone_class : low_class;
      best_row_q <= lone_zero ? pkt_row_pick_q[lone_class] : low_row;
      best_fin_q <= lone_zero ? rnd_q : low_fin;
      best_sum_q <= lone_zero ? {DEF_W{1'b0}} : low_sum;
      self_cand_q <= pkt_any_q[pkt_class_q] && (cur_quantum != {QUANTUM_W{1'b0}});
      self_known_q <= hd_valid_q[pkt_class_q] && hd_pair_q[pkt_class_q];
      self_key_q <= {hd_fin_q[pkt_class_q] - rnd_q, pkt_class_q};
      self_sum_q <= {{(DEF_W - LEN_W) {1'b0}}, hd_len_q[pkt_class_q]} + hd_left_q[pkt_class_q];

      // A known head of a later round is missed by its look, and the class then comes back for that head
      // and not for the one behind it.
      head_late = hd_fin_q[pkt_class_q] != rnd_q;
      next_end_q <= hd_valid_q[pkt_class_q] && hd_pair_q[pkt_class_q] && (head_late ||
          (nx_valid_q[pkt_class_q] && nx_pair_q[pkt_class_q] && (nx_fin_q[pkt_class_q] != hd_fin_q[pkt_class_q])));
      next_key_q <= head_late ? {hd_fin_q[pkt_class_q] - rnd_q, pkt_class_q} :
          {nx_fin_q[pkt_class_q] - rnd_q, pkt_class_q};
      next_row_q <= head_late ? hd_row_q[pkt_class_q] : nx_row_q[pkt_class_q];
      next_fin_q <= head_late ? hd_fin_q[pkt_class_q] : nx_fin_q[pkt_class_q];
      next_sum_q <= head_late ? ({{(DEF_W - LEN_W) {1'b0}}, hd_len_q[pkt_class_q]} + hd_left_q[pkt_class_q]) :
          ({{(DEF_W - LEN_W) {1'b0}}, nx_len_q[pkt_class_q]} + nx_left_q[pkt_class_q]);
    end
  end

  // DEFICIT ROUND ROBIN OVER CLASSES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_state_q <= ST_SELECT;
      pkt_wait_q <= 2'd0;
      pkt_class_q <= {CLASS_W{1'b0}};
      pkt_turn_q <= 1'b0;
      turn_looked_q <= 1'b0;
      late_end_q <= 1'b0;
      late_end_d_q <= 1'b0;
      cur_def_q <= {DEF_W{1'b0}};
      pkt_renew_q <= {DEF_W{1'b0}};
      rnd_q <= {RND_W{1'b0}};
      pkt_view_row <= {ROW_W{1'b0}};
      prb_valid_q <= 1'b0;
      prb_age_q <= 2'd0;
      prb_row_q <= {ROW_W{1'b0}};
      prb_known_q <= 1'b0;
      prb_after_q <= {ROW_W{1'b0}};
      prb_picked_q <= 1'b0;
      view_probe_q <= 3'd0;
      lrn_valid_q <= 3'd0;
      lrn_next_q <= 3'd0;
      lrn_same_q <= 3'd0;
      lrn_own_q <= 3'd0;
      lrn_after_q <= 3'd0;
      for (i = 0; i < 3; i = i + 1) begin
        lrn_class_q[i] <= {CLASS_W{1'b0}};
        lrn_row_q[i]   <= {ROW_W{1'b0}};
        lrn_probe_q[i] <= {ROW_W{1'b0}};
      end
      pkt_disp_valid <= 1'b0;
      pkt_disp_voq <= {VOQ_W{1'b0}};
    end else begin
      if (pkt_xfer) begin
        pkt_disp_valid <= 1'b0;
      end
      if (prb_valid_q && (prb_age_q != LOOK_AGE)) begin
        prb_age_q <= prb_age_q + 1'b1;
      end
      late_end_d_q <= late_end_q;

      // look
      if (look_go) begin
        prb_valid_q <= 1'b0;
        turn_looked_q <= 1'b1;
      end
      pkt_renew_q <= look_renew_sum;
      if (look_disp) begin
        pkt_disp_valid <= 1'b1;
        pkt_disp_voq   <= pkt_probe_voq;
      end
      late_end_q <= look_end && !end_ahead;
      if (look_end && !end_ahead) begin
        pkt_turn_q <= 1'b0;
      end
      if (upd_valid_q && upd_keep_q) begin
        cur_def_q <= upd_deficit;
      end
      if (upd_renew_q) begin
        rnd_q <= next_round;
      end
      if (late_end_q) begin
        prb_valid_q <= 1'b0;
      end

      // a turn without an eligible row ends once its probe is back
      if (pkt_turn_q && !pkt_any_q[pkt_class_q] && !prb_valid_q) begin
        pkt_turn_q <= 1'b0;
      end

      // the next turn, from the pick
      if (pick_fire) begin
        pkt_class_q <= pick_class;
        pkt_turn_q  <= 1'b1;
        turn_looked_q <= 1'b0;
        rnd_q       <= pick_fin;
        cur_def_q   <= pick_sum;
      end

      // probe and learn names share the view row
      lrn_valid_q <= {lrn_valid_q[1:0], 1'b0};
      lrn_next_q <= {lrn_next_q[1:0], 1'b0};
      lrn_same_q <= {lrn_same_q[1:0], 1'b0};
      lrn_own_q <= {lrn_own_q[1:0], 1'b0};
      lrn_after_q <= {lrn_after_q[1:0], 1'b0};
      lrn_probe_q[1] <= lrn_probe_q[0];
      lrn_probe_q[2] <= lrn_probe_q[1];
      lrn_class_q[1] <= lrn_class_q[0];
      lrn_class_q[2] <= lrn_class_q[1];
      lrn_row_q[1] <= lrn_row_q[0];
      lrn_row_q[2] <= lrn_row_q[1];
      view_probe_q <= {view_probe_q[1:0], view_probe_q[0]};
      // the probe of a row whose head an own learn has just given is a probe of the known head
      if (own_head && prb_valid_q && pkt_turn_q && (pkt_class_q == seen_class) && (prb_row_q == lrn_row_q[2])) begin
        prb_known_q <= 1'b1;
      end
      if (probe_issue) begin
        pkt_view_row <= probe_row;
        prb_row_q <= probe_row;
        prb_known_q <= probe_known;
        prb_after_q <= probe_after;
        prb_picked_q <= !pick_fire && !look_restart && !stay_known;
        prb_valid_q <= 1'b1;
        prb_age_q <= 2'd0;
        view_probe_q[0] <= 1'b1;
      end else if (lrn_own) begin
        pkt_view_row <= own_target;
        view_probe_q[0] <= 1'b0;
        lrn_valid_q[0] <= 1'b1;
        lrn_own_q[0] <= 1'b1;
        lrn_after_q[0] <= own_after_next;
        lrn_class_q[0] <= pkt_class_q;
        lrn_row_q[0] <= own_target;
        lrn_probe_q[0] <= prb_row_q;
      end else if (lrn_issue) begin
        pkt_view_row <= lrn_target[lrn_pick];
        view_probe_q[0] <= 1'b0;
        lrn_valid_q[0] <= 1'b1;
        lrn_class_q[0] <= lrn_pick;
        lrn_row_q[0] <= lrn_target[lrn_pick];
        lrn_next_q[0] <= hd_valid_q[lrn_pick];
        lrn_same_q[0] <= hd_valid_q[lrn_pick] && (after_head_q[lrn_pick] == hd_row_q[lrn_pick]);
      end else if (prb_valid_q && (prb_age_q == 2'd1)) begin
        pkt_view_row <= prb_row_q;
        view_probe_q[0] <= 1'b1;
      end

      case (pkt_state_q)
        ST_SELECT: begin
          // a dispatch in flight is accepted before the close
          if (!prb_valid_q && pkt_hb_close && !pkt_disp_valid) begin
            pkt_state_q <= ST_CLOSE;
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

  // LOOK RESULTS
  // The class's own state after a look is written a cycle late, so the look reaches a few flops and not
  // every class. The frame behind a dispatched head is kept as the next head when the class comes back to
  // that row next.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q <= 1'b0;
      upd_keep_q <= 1'b0;
      upd_renew_q <= 1'b0;
      upd_miss_q <= 1'b0;
      upd_drop_q <= 1'b0;
      upd_known_q <= 1'b0;
      upd_tail_q <= 1'b0;
      upd_one_q <= 1'b0;
      upd_behind_q <= 1'b0;
      upd_late_q <= 1'b0;
      upd_next_paired_q <= 1'b0;
      upd_wrap_q <= 1'b0;
      upd_head_paired_q <= 1'b0;
      upd_lone_row_q <= 1'b0;
      upd_next_left_q <= {DEF_W{1'b0}};
      upd_quantum_q <= {QUANTUM_W{1'b0}};
      upd_class_q <= {CLASS_W{1'b0}};
      upd_row_q <= {ROW_W{1'b0}};
      upd_len_q <= {LEN_W{1'b0}};
      upd_fits_q <= 1'b0;
      upd_head_len_q <= {LEN_W{1'b0}};
      upd_base_q <= {DEF_W{1'b0}};
      upd_renew_base_q <= {DEF_W{1'b0}};
      upd_rnd_q <= {RND_W{1'b0}};
      upd_rnd_next_q <= {RND_W{1'b0}};
      upd_rounds_q <= {QUICK_RND_W{1'b0}};
      upd_next_fins_q <= {QUICK_RND_W{1'b0}};
    end else begin
      upd_valid_q <= look_disp;
      upd_keep_q <= !look_end;
      upd_renew_q <= look_disp && look_renew;
      upd_miss_q <= look_take && !look_send;
      upd_drop_q <= look_go && look_drop;
      upd_known_q <= prb_known_q && nx_valid_q[pkt_class_q];
      upd_tail_q <= prb_known_q && nx_valid_q[pkt_class_q] && (cur_after_next_q == prb_row_q) &&
          (nx_row_q[pkt_class_q] != prb_row_q) && !look_shifted && look_next_valid;
      upd_one_q <= look_renew_fits;
      upd_behind_q <= !look_shifted && look_next_valid;
      upd_late_q <= prb_known_q && nx_valid_q[pkt_class_q] && (cur_after_next_q == prb_row_q) &&
          (nx_row_q[pkt_class_q] != prb_row_q) && !look_shifted && !look_next_valid;
      upd_class_q <= pkt_class_q;
      upd_next_paired_q <= nx_pair_q[pkt_class_q];
      upd_wrap_q <= look_wrap;
      upd_head_paired_q <= hd_pair_q[pkt_class_q];
      upd_lone_row_q <= (pkt_row_pick_q[pkt_class_q] == prb_row_q) && !look_shifted && !look_lone;
      // the frame behind is paired from the next head's deficit, or from the head's at a lone row
      upd_next_left_q <= (nx_valid_q[pkt_class_q] && nx_pair_q[pkt_class_q]) ? nx_left_q[pkt_class_q] :
          hd_left_q[pkt_class_q];
      upd_quantum_q <= cur_quantum;
      upd_row_q <= prb_row_q;
      upd_len_q <= look_send ? look_next_len : look_len;
      upd_fits_q <= look_fits;
      upd_head_len_q <= look_len;
      upd_base_q <= look_deficit;
      upd_renew_base_q <= pkt_renew_q;
      upd_rnd_q <= rnd_q;
      upd_rnd_next_q <= next_round;
      upd_rounds_q <= round_plus;
      upd_next_fins_q <= next_fins;
    end
  end

  // QUANTA
  // Quanta are taken at a turn start or while no class waits, and the pairs are then worked out again. A
  // write therefore holds the picks for at most one divide after each turn start.
  // The test for waiting classes is registered because the take fans out to every pair's divider enables.
  // A take a cycle after a class starts to wait only recomputes its pair.
  reg pick_fired_q;
  reg none_waiting_q;
  wire [NUM_CLASSES-1:0] waiting = pkt_any_q & ~({{(NUM_CLASSES - 1) {1'b0}}, pkt_turn_q} << pkt_class_q);
  wire qnt_take = pick_fired_q || none_waiting_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qnt_q <= {NUM_CLASSES * QUANTUM_W{1'b0}};
      qnt_zero_q <= {NUM_CLASSES{1'b1}};
      qnt_pend_q <= 1'b1;
      pick_fired_q <= 1'b0;
      none_waiting_q <= 1'b1;
    end else begin
      pick_fired_q <= pick_fire;
      none_waiting_q <= (waiting == {NUM_CLASSES{1'b0}});
      if (qnt_q != csr_quantum) begin
        qnt_pend_q <= 1'b1;
      end
      if (qnt_take && qnt_pend_q) begin
        qnt_q <= csr_quantum;
        qnt_pend_q <= 1'b0;
        for (c = 0; c < NUM_CLASSES; c = c + 1) begin
          qnt_zero_q[c] <= (csr_quantum[c*QUANTUM_W+:QUANTUM_W] == {QUANTUM_W{1'b0}});
        end
      end
    end
  end

  // KNOWN HEADS
  wire heads_lost = !select_open;

  // LATE TAIL
  // When the look of a known head finds the frame behind it not yet fetched, that frame is taken from the
  // view of the same row two cycles later, which still shows the VOQ from before the dispatch. It becomes
  // the class's next head if nothing else has written one.
  reg tail_wait_q;
  reg late_wait_q;  // a class left its turn at a lone row with the frame behind not yet seen
  reg [CLASS_W-1:0] tail_class_q;
  reg [ROW_W-1:0] tail_row_q;
  reg [ROW_W-1:0] tail_head_q;  // row of the class's head once the dispatch is applied
  reg [ROW_W-1:0] view_row_d1_q;
  reg [ROW_W-1:0] view_row_d2_q;  // the row the view shows now

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_wait_q <= 1'b0;
      late_wait_q <= 1'b0;
      tail_class_q <= {CLASS_W{1'b0}};
      tail_row_q <= {ROW_W{1'b0}};
      tail_head_q <= {ROW_W{1'b0}};
      view_row_d1_q <= {ROW_W{1'b0}};
      view_row_d2_q <= {ROW_W{1'b0}};
    end else begin
      view_row_d1_q <= pkt_view_row;
      view_row_d2_q <= view_row_d1_q;
      tail_wait_q <= upd_valid_q && upd_known_q && !upd_renew_q && upd_late_q;
      late_wait_q <= upd_valid_q && !upd_keep_q && !upd_known_q && !upd_wrap_q && !upd_renew_q && upd_lone_row_q;
      tail_class_q <= upd_class_q;
      tail_row_q <= upd_row_q;
      tail_head_q <= nx_row_q[upd_class_q];
    end
  end

  wire [VOQ_W-1:0] tail_voq = {tail_row_q, tail_class_q};
  wire tail_take = tail_wait_q && select_open && (view_row_d2_q == tail_row_q) && pkt_elig[tail_voq] &&
      hd_valid_q[tail_class_q] && (hd_row_q[tail_class_q] == tail_head_q) && !nx_valid_q[tail_class_q] &&
      pkt_view_head_valid[tail_class_q] && pkt_view_next_valid[tail_class_q];

  // OWN LEARN, LANDED
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OVER_W-1:0] own_over;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUICK:0] own_reach;
  wire [QUICK_DEF_W-1:0] own_lefts;

  htm_drain_pkt_sums #(
      .LEN_W(LEN_W),
      .DEF_W(DEF_W),
      .QUANTUM_W(QUANTUM_W),
      .OVER_W(OVER_W),
      .QUANTA(QUICK)
  ) u_own_sums (
      .sums_length (seen_len),
      .sums_base   (lrn_after_q[2] ? upd_next_left_q : upd_deficit),
      .sums_quantum(upd_quantum_q),
      .sums_over   (own_over),
      .sums_reach  (own_reach),
      .sums_lefts  (own_lefts)
  );

  wire [DEF_W-1:0] own_left = pick_def(own_reach, own_lefts);

  // LATE FRAME BEHIND A LONE ROW
  // A class that ends its turn at its only row before the frame behind is fetched takes that frame as its
  // head from the view two cycles later, paired from the deficit and round its dispatch left.
  wire [DEF_W-1:0] late_base = hd_base_q[tail_class_q];
  wire [RND_W-1:0] late_ref = hd_ref_q[tail_class_q];
  wire [QUANTUM_W-1:0] late_quantum = qnt_q[tail_class_q*QUANTUM_W+:QUANTUM_W];
  wire [LEN_W-1:0] late_len = pkt_view_next_len[tail_class_q*LEN_W+:LEN_W];
  wire late_take = late_wait_q && select_open && (view_row_d2_q == tail_row_q) && pkt_elig[tail_voq] &&
      (pkt_row_pick_q[tail_class_q] == tail_row_q) &&
      !hd_valid_q[tail_class_q] && !(pkt_turn_q && (pkt_class_q == tail_class_q)) &&
      pkt_view_head_valid[tail_class_q] && pkt_view_next_valid[tail_class_q];
  // The head is never divided here, so its difference is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OVER_W-1:0] late_over;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUICK:0] late_reach;
  wire [QUICK_DEF_W-1:0] late_lefts;

  htm_drain_pkt_sums #(
      .LEN_W(LEN_W),
      .DEF_W(DEF_W),
      .QUANTUM_W(QUANTUM_W),
      .OVER_W(OVER_W),
      .QUANTA(QUICK)
  ) u_late_sums (
      .sums_length (late_len),
      .sums_base   (late_base),
      .sums_quantum(late_quantum),
      .sums_over   (late_over),
      .sums_reach  (late_reach),
      .sums_lefts  (late_lefts)
  );

  // candidates from flops, as prefix adders, so the view only picks one
  wire [QUICK_RND_W-1:0] late_refs;  // the reference round plus k
  wire [QUICK_RND_W-1:0] late_rels;  // that less the present round, for the key
  wire [QUICK_DEF_W-1:0] late_bases;  // the base deficit plus k quanta
  wire [DEF_W-1:0] late_triple;

  /* verilator lint_off PINCONNECTEMPTY */
  htm_drain_add #(
      .WIDTH(DEF_W)
  ) u_late_triple (
      .add_a({{(DEF_W - QUANTUM_W) {1'b0}}, late_quantum}),
      .add_b({{(DEF_W - QUANTUM_W - 1) {1'b0}}, late_quantum, 1'b0}),
      .add_cin(1'b0),
      .add_sum(late_triple),
      .add_cout()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  generate
    for (q = 0; q <= QUICK; q = q + 1) begin : g_late
      localparam [RND_W-1:0] STEP = q;
      wire [DEF_W-1:0] multiple = (q == 3) ? late_triple :
          ({{(DEF_W - QUANTUM_W) {1'b0}}, late_quantum} << (q / 2));

      /* verilator lint_off PINCONNECTEMPTY */
      htm_drain_add #(
          .WIDTH(RND_W)
      ) u_ref (
          .add_a(late_ref),
          .add_b(STEP),
          .add_cin(1'b0),
          .add_sum(late_refs[q*RND_W+:RND_W]),
          .add_cout()
      );

      htm_drain_add #(
          .WIDTH(RND_W)
      ) u_rel (
          .add_a(late_refs[q*RND_W+:RND_W]),
          .add_b(~rnd_q),
          .add_cin(1'b1),
          .add_sum(late_rels[q*RND_W+:RND_W]),
          .add_cout()
      );

      htm_drain_add #(
          .WIDTH(DEF_W)
      ) u_base (
          .add_a(late_base),
          .add_b((q == 0) ? {DEF_W{1'b0}} : multiple),
          .add_cin(1'b0),
          .add_sum(late_bases[q*DEF_W+:DEF_W]),
          .add_cout()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  wire late_paired = late_reach[QUICK] && !qnt_zero_q[tail_class_q];
  wire [RND_W-1:0] late_fin = pick_rnd(late_reach, late_refs);
  wire [DEF_W-1:0] late_left = pick_def(late_reach, late_lefts);
  wire [DEF_W-1:0] late_sum = pick_def(late_reach, late_bases);
  wire [RND_W-1:0] late_key_round = pick_rnd(late_reach, late_rels);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_valid_q <= 1'b0;
      fresh_only_q <= 1'b0;
      fresh_class_q <= {CLASS_W{1'b0}};
      fresh_key_q <= {KEY_W{1'b0}};
      fresh_row_q <= {ROW_W{1'b0}};
      fresh_fin_q <= {RND_W{1'b0}};
      fresh_sum_q <= {DEF_W{1'b0}};
    end else begin
      // only while the present round holds to the next cycle
      fresh_valid_q <= late_take && late_paired && !(qnt_take && qnt_pend_q) && !pick_fire && !upd_renew_q;
      fresh_only_q <= (others_unknown == ({{(NUM_CLASSES - 1) {1'b0}}, 1'b1} << tail_class_q));
      fresh_class_q <= tail_class_q;
      fresh_key_q <= {late_key_round, tail_class_q};
      fresh_row_q <= tail_row_q;
      fresh_fin_q <= late_fin;
      fresh_sum_q <= late_sum;
    end
  end

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      tl_move[c] = tl_valid_q[c] && hd_valid_q[c] && !nx_valid_q[c] && !hd_moved_q[c] &&
          (after_head_q[c] == tl_row_q[c]) && (hd_row_q[c] != tl_row_q[c]);
      touch_kept[c] = heads_lost || (!pkt_any_q[c]) || (hd_valid_q[c] && !pkt_elig[{hd_row_q[c], c[CLASS_W-1:0]}]) ||
          (qnt_take && qnt_pend_q);
      touch_rest[c] = touch_kept[c] || (seen_head && (seen_class == c[CLASS_W-1:0])) ||
          (late_take && (tail_class_q == c[CLASS_W-1:0]));
      touch_start[c] = (!pkt_any_q[c]) || (qnt_take && qnt_pend_q) ||
          ((upd_valid_q || upd_miss_q || upd_drop_q) && (upd_class_q == c[CLASS_W-1:0]));
      touch_head[c] = touch_kept[c] || touch_start[c] || (seen_head && (seen_class == c[CLASS_W-1:0])) ||
          (late_take && (tail_class_q == c[CLASS_W-1:0]));
      shift[c] = upd_valid_q && upd_known_q && !upd_renew_q && !wrap_write && (upd_class_q == c[CLASS_W-1:0]);
      // the divide of the next head goes on as that of the head when the head moves up
      relabel[c] = shift[c] && job_live_q[c] && job_next_q[c] && !job_done[c] && !took_quick[c] &&
          !job_void_q[c] && !touch_rest[c];
      shift_done[c] = shift[c] && job_live_q[c] && job_next_q[c] && (job_done[c] || took_quick[c]) &&
          !touch_rest[c];
      touch_next_kept[c] = (nx_valid_q[c] && !pkt_elig[{nx_row_q[c], c[CLASS_W-1:0]}]) || tl_move[c];
      touch_next[c] = touch_next_kept[c] || (seen_next && (seen_class == c[CLASS_W-1:0])) ||
          (tail_take && (tail_class_q == c[CLASS_W-1:0]));
      start_void[c] = touch_kept[c] || (job_next[c] && touch_next_kept[c]);
    end
  end

  // The frame behind a dispatched head that becomes the next head gets its pair at once when it needs at
  // most two quanta, so the turn after the next can already be picked from flops. Its sums start from the
  // deficit and quantum registered at the look, which hold while the next head stays paired.
  // The frame behind a head is never divided here, so its difference is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OVER_W-1:0] tail_over;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUICK:0] tail_reach;
  wire [QUICK_DEF_W-1:0] tail_lefts;

  htm_drain_pkt_sums #(
      .LEN_W(LEN_W),
      .DEF_W(DEF_W),
      .QUANTUM_W(QUANTUM_W),
      .OVER_W(OVER_W),
      .QUANTA(QUICK)
  ) u_tail_sums (
      .sums_length (upd_len_q),
      .sums_base   (upd_next_left_q),
      .sums_quantum(upd_quantum_q),
      .sums_over   (tail_over),
      .sums_reach  (tail_reach),
      .sums_lefts  (tail_lefts)
  );

  wire tail_quick = tail_reach[QUICK];
  // A learned next head behind the head that is being divided moves up with its divide instead.
  assign wrap_write = upd_wrap_q && (tail_quick || !upd_known_q);
  wire [DEF_W-1:0] tail_left = pick_def(tail_reach, tail_lefts);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_valid_q <= {NUM_CLASSES{1'b0}};
      hd_moved_q <= {NUM_CLASSES{1'b0}};
      hd_pair_q <= {NUM_CLASSES{1'b0}};
      nx_valid_q <= {NUM_CLASSES{1'b0}};
      nx_pair_q <= {NUM_CLASSES{1'b0}};
      tl_valid_q <= {NUM_CLASSES{1'b0}};
      job_live_q <= {NUM_CLASSES{1'b0}};
      job_next_q <= {NUM_CLASSES{1'b0}};
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        pkt_rr_row_q[c] <= {ROW_W{1'b0}};
        hd_base_q[c] <= {DEF_W{1'b0}};
        hd_ref_q[c] <= {RND_W{1'b0}};
      end
    end else begin
      hd_moved_q <= {NUM_CLASSES{1'b0}};

      // The pointer moves past every row probed and back to a missed head. It moves in the cycle after the
      // probe, from flops, and the row pick of the class still sees it before the next probe. A probe
      // dropped at a late turn end has not been looked at and leaves the pointer.
      if (prb_valid_q && (prb_age_q == 2'd0) && !late_end_q) begin
        pkt_rr_row_q[pkt_class_q] <= prb_row_q + 1'b1;
      end

      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        // divider
        if (job_start[c]) begin
          job_live_q[c] <= 1'b1;
          job_next_q[c] <= job_next[c];
        end else if (relabel[c]) begin
          job_next_q[c] <= 1'b0;
        end else if (job_done[c] || took_quick[c] || job_void_q[c] || touch_head[c] ||
                     (job_next_q[c] && touch_next[c])) begin
          job_live_q[c] <= 1'b0;
        end
        if (pair_head[c]) begin
          hd_pair_q[c] <= 1'b1;
          hd_fin_q[c]  <= pair_fin[c];
          hd_left_q[c] <= pair_left[c];
        end
        if (pair_next[c]) begin
          nx_pair_q[c] <= 1'b1;
          nx_fin_q[c]  <= pair_fin[c];
          nx_left_q[c] <= pair_left[c];
        end

        if (tail_take && (tail_class_q == c[CLASS_W-1:0])) begin
          nx_valid_q[c] <= 1'b1;
          nx_pair_q[c]  <= 1'b0;
          nx_row_q[c]   <= tail_row_q;
          nx_len_q[c]   <= pkt_view_next_len[c*LEN_W+:LEN_W];
        end
        if (late_take && (tail_class_q == c[CLASS_W-1:0])) begin
          hd_valid_q[c] <= 1'b1;
          hd_moved_q[c] <= 1'b1;
          hd_pair_q[c] <= late_paired;
          hd_row_q[c] <= tail_row_q;
          hd_len_q[c] <= late_len;
          hd_fin_q[c] <= late_fin;
          hd_left_q[c] <= late_left;
          nx_valid_q[c] <= 1'b0;
        end

        // learns
        if (seen_head && (seen_class == c[CLASS_W-1:0])) begin
          hd_valid_q[c] <= 1'b1;
          hd_moved_q[c] <= 1'b1;
          hd_pair_q[c] <= 1'b0;
          hd_row_q[c] <= lrn_row_q[2];
          hd_len_q[c] <= seen_len;
          pkt_rr_row_q[c] <= lrn_row_q[2];
        end
        if (seen_next && (seen_class == c[CLASS_W-1:0])) begin
          nx_valid_q[c] <= 1'b1;
          nx_pair_q[c]  <= 1'b0;
          nx_row_q[c]   <= lrn_row_q[2];
          nx_len_q[c]   <= seen_len;
        end

        // a kept frame behind an earlier dispatch becomes the next head once the class comes to its row
        if (tl_move[c]) begin
          nx_valid_q[c] <= 1'b1;
          nx_pair_q[c] <= 1'b0;
          nx_row_q[c] <= tl_row_q[c];
          nx_len_q[c] <= tl_len_q[c];
          tl_valid_q[c] <= 1'b0;
        end

        // the class's own look
        if (upd_class_q == c[CLASS_W-1:0]) begin
          if (upd_valid_q) begin
            hd_moved_q[c] <= 1'b1;
            tl_valid_q[c] <= upd_behind_q && !upd_tail_q && !upd_renew_q && !upd_wrap_q;
            tl_row_q[c] <= upd_row_q;
            tl_len_q[c] <= upd_len_q;
            if (wrap_write) begin
              hd_valid_q[c] <= 1'b1;
              hd_pair_q[c] <= tail_quick && hd_pair_q[c] && upd_head_paired_q;
              hd_row_q[c] <= upd_row_q;
              hd_len_q[c] <= upd_len_q;
              hd_fin_q[c] <= pick_rnd(tail_reach, upd_rounds_q);
              hd_left_q[c] <= tail_left;
              hd_base_q[c] <= hd_left_q[c];
              hd_ref_q[c] <= hd_fin_q[c];
              nx_valid_q[c] <= 1'b0;
            end else if (upd_known_q && !upd_renew_q) begin
              hd_valid_q[c] <= 1'b1;
              hd_pair_q[c] <= nx_pair_q[c] || shift_done[c];
              hd_row_q[c] <= nx_row_q[c];
              hd_len_q[c] <= nx_len_q[c];
              hd_fin_q[c] <= shift_done[c] ? pair_fin[c] : nx_fin_q[c];
              hd_left_q[c] <= shift_done[c] ? pair_left[c] : nx_left_q[c];
              hd_base_q[c] <= hd_left_q[c];
              hd_ref_q[c] <= hd_fin_q[c];
              nx_valid_q[c] <= upd_tail_q;
              nx_pair_q[c] <= tail_quick && nx_pair_q[c] && upd_next_paired_q;
              nx_row_q[c] <= upd_row_q;
              nx_len_q[c] <= upd_len_q;
              nx_fin_q[c] <= pick_rnd(tail_reach, upd_next_fins_q);
              nx_left_q[c] <= tail_left;
              if (own_next) begin
                nx_valid_q[c] <= 1'b1;
                nx_pair_q[c] <= own_reach[QUICK] && nx_pair_q[c] && upd_next_paired_q;
                nx_row_q[c] <= lrn_row_q[2];
                nx_len_q[c] <= seen_len;
                nx_fin_q[c] <= pick_rnd(own_reach, upd_next_fins_q);
                nx_left_q[c] <= own_left;
              end
            end else if (own_head) begin
              hd_valid_q[c] <= 1'b1;
              hd_pair_q[c] <= own_reach[QUICK] && !qnt_zero_q[c];
              hd_row_q[c] <= lrn_row_q[2];
              hd_len_q[c] <= seen_len;
              hd_fin_q[c] <= pick_rnd(own_reach, upd_rounds_q);
              hd_left_q[c] <= own_left;
              hd_base_q[c] <= upd_deficit;
              hd_ref_q[c] <= upd_rnd_q;
              nx_valid_q[c] <= 1'b0;
            end else begin
              hd_valid_q[c] <= 1'b0;
              nx_valid_q[c] <= 1'b0;
              hd_base_q[c]  <= upd_deficit;
              hd_ref_q[c]   <= upd_renew_q ? upd_rnd_next_q : upd_rnd_q;
            end
          end
          if (upd_miss_q) begin
            // the missed head stays the class's head, one round ahead when a quantum reaches it
            hd_valid_q[c] <= 1'b1;
            hd_moved_q[c] <= 1'b1;
            hd_pair_q[c] <= upd_one_q;
            hd_row_q[c] <= upd_row_q;
            hd_len_q[c] <= upd_len_q;
            hd_fin_q[c] <= upd_rnd_next_q;
            hd_left_q[c] <= upd_deficit;
            hd_base_q[c] <= upd_base_q;
            hd_ref_q[c] <= upd_rnd_q;
            nx_valid_q[c] <= 1'b0;
            pkt_rr_row_q[c] <= upd_row_q;
          end
          if (upd_drop_q) begin
            hd_valid_q[c] <= 1'b0;
            nx_valid_q[c] <= 1'b0;
          end
        end

        // heads that leave
        if (nx_valid_q[c] && !pkt_elig[{nx_row_q[c], c[CLASS_W-1:0]}]) begin
          nx_valid_q[c] <= 1'b0;
        end
        if (hd_valid_q[c] && !pkt_elig[{hd_row_q[c], c[CLASS_W-1:0]}]) begin
          hd_valid_q[c] <= 1'b0;
          nx_valid_q[c] <= 1'b0;
        end
        if (qnt_take && qnt_pend_q) begin
          if (!(pick_fired_q && (pkt_class_q == c[CLASS_W-1:0]))) begin
            hd_pair_q[c] <= 1'b0;
          end
          nx_pair_q[c] <= 1'b0;
        end
        if (tl_valid_q[c] && !pkt_elig[{tl_row_q[c], c[CLASS_W-1:0]}]) begin
          tl_valid_q[c] <= 1'b0;
        end
        // a class without an eligible row loses its deficit
        if (!pkt_any_q[c] && !(pkt_turn_q && (pkt_class_q == c[CLASS_W-1:0]))) begin
          hd_valid_q[c] <= 1'b0;
          nx_valid_q[c] <= 1'b0;
          hd_base_q[c]  <= {DEF_W{1'b0}};
          hd_ref_q[c]   <= (c[CLASS_W-1:0] > pkt_class_q) ? (rnd_q - 1'b1) : rnd_q;
        end
        if (heads_lost) begin
          hd_valid_q[c] <= 1'b0;
          nx_valid_q[c] <= 1'b0;
          tl_valid_q[c] <= 1'b0;
        end
      end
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
  assign pkt_probe_row = prb_row_q;

endmodule
