// Window, frame selection, fit check and close of one uplink.
module htm_drain_uplink (
    clk,
    rst_n,
    upl_tb,
    upl_tb_q,
    sched_drn_running,
    sched_drn_boundary,
    upl_cur_valid,
    upl_cur_row,
    upl_cur_deadline,
    sched_drn_next_locked,
    upl_next_valid,
    upl_next_row,
    upl_next_start,
    upl_next_deadline,
    upl_ready,
    upl_down,
    upl_down_now,
    upl_wire_table,
    upl_wire_overhead,
    upl_wire_flush,
    csr_prio,
    csr_quantum,
    upl_blocked,
    upl_view_row,
    upl_view_head_valid,
    upl_view_head_len,
    upl_view_next_valid,
    upl_view_next_len,
    upl_disp_valid,
    upl_disp_voq,
    upl_disp_seq,
    upl_disp_ready,
    upl_disp_desc,
    upl_start,
    upl_retire,
    upl_stall,
    upl_close_ack,
    upl_close_req,
    upl_close_trunc,
    upl_rd_down,
    upl_start_ok,
    upl_start_ok_seq,
    upl_rew_valid,
    upl_rew_voq,
    upl_rew_desc,
    upl_rew_pop,
    upl_ctx_active,
    upl_ctx_row,
    upl_held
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
  localparam LCNT_W = SEQ_W + 1;
  localparam START_LAG_NS = 8;  // two cycles from the fit check to the first beat, up to 4 ns each
  localparam DISPATCH_NS = 48;  // dispatch to first beat bound, see the unit note
  localparam PRE_MAX = 2;  // frames dispatched before the circuit is ready
  localparam AGE_W = 4;
  // A head is trusted without its fetch seen once its class's last dequeue is this old.
  localparam [AGE_W-1:0] FETCH_CYCLES = 4'd12;
  localparam [LCNT_W-1:0] DISP_LIMIT = DISP_MAX[LCNT_W-1:0];

  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_PRE = 3'd1;  // loaded for the next slot, waiting for its boundary
  localparam [ST_W-1:0] ST_ACTIVE = 3'd2;
  localparam [ST_W-1:0] ST_CLOSE = 3'd3;
  localparam [ST_W-1:0] ST_REWIND = 3'd4;
  localparam [ST_W-1:0] ST_DRAIN = 3'd5;  // waiting for the kept frame to end

  input wire clk;
  input wire rst_n;
  input wire [REL_W-1:0] upl_tb;
  input wire [REL_W-1:0] upl_tb_q;
  input wire sched_drn_running;
  input wire sched_drn_boundary;
  input wire upl_cur_valid;
  input wire [ROW_W-1:0] upl_cur_row;
  input wire [REL_W-1:0] upl_cur_deadline;
  input wire sched_drn_next_locked;
  input wire upl_next_valid;
  input wire [ROW_W-1:0] upl_next_row;
  input wire [REL_W-1:0] upl_next_start;
  input wire [REL_W-1:0] upl_next_deadline;
  input wire upl_ready;
  input wire upl_down;
  input wire upl_down_now;  // circuit_down as sampled, a cycle ahead of upl_down
  input wire [NUM_MULTIPLES*MULT_W-1:0] upl_wire_table;
  input wire [7:0] upl_wire_overhead;
  input wire upl_wire_flush;
  input wire [NUM_CLASSES*PRIO_W-1:0] csr_prio;
  input wire [NUM_CLASSES*QUANTUM_W-1:0] csr_quantum;
  input wire [NUM_CLASSES-1:0] upl_blocked;
  output wire [ROW_W-1:0] upl_view_row;
  input wire [NUM_CLASSES-1:0] upl_view_head_valid;
  input wire [NUM_CLASSES*LEN_W-1:0] upl_view_head_len;
  input wire [NUM_CLASSES-1:0] upl_view_next_valid;
  input wire [NUM_CLASSES*LEN_W-1:0] upl_view_next_len;
  output reg upl_disp_valid;
  output wire [VOQ_W-1:0] upl_disp_voq;
  output wire [SEQ_W-1:0] upl_disp_seq;
  input wire upl_disp_ready;
  input wire [DESC_W-1:0] upl_disp_desc;
  input wire upl_start;
  input wire upl_retire;
  input wire upl_stall;
  input wire upl_close_ack;
  output wire upl_close_req;
  output wire upl_close_trunc;
  output wire upl_rd_down;
  output reg upl_start_ok;
  output reg [SEQ_W-1:0] upl_start_ok_seq;
  output wire upl_rew_valid;
  output wire [VOQ_W-1:0] upl_rew_voq;
  output wire [DESC_W-1:0] upl_rew_desc;
  input wire upl_rew_pop;
  output wire upl_ctx_active;
  output wire [ROW_W-1:0] upl_ctx_row;
  output wire [NUM_CLASSES-1:0] upl_held;

  // CONTEXT
  reg [ST_W-1:0] upl_state_q;
  reg ctx_valid_q;
  reg [ROW_W-1:0] ctx_row_q;
  reg [REL_W-1:0] ctx_deadline_q;
  reg [REL_W-1:0] ctx_start_q;
  reg [REL_W-1:0] ctx_dl_start_q;  // deadline less the start lag
  reg [REL_W-WIRE_W-1:0] ctx_dl_start_high_q;  // its bits above the wire time, less one
  reg [REL_W-1:0] ctx_dl_disp_q;  // deadline less the start lag and the dispatch bound
  reg [1:0] ctx_view_age_q;
  reg ctx_close_want_q;
  reg ctx_reselect_q;  // the close only returns unstarted frames, the slot goes on
  reg [1:0] stuck_count_q;
  reg [1:0] ctx_pre_count_q;

  // SLOT FLAGS
  reg slot_ready_q;
  reg slot_dead_q;
  reg slot_used_q;
  reg slot_pre_taken_q;
  reg dl_hit_q;

  // ROOM BEFORE THE DEADLINE
  reg signed [REL_W-1:0] room_now_q;  // for a frame dispatched now
  reg signed [REL_W-1:0] room_busy_q;  // for a frame behind those already dispatched
  reg signed [REL_W-1:0] rebase_room_q;
  reg [REL_W-1:0] dl_start_less_wire_q;
  reg [REL_W-1:0] upl_tb_q2;
  reg rebase_pending_q;
  reg [5:0] stall_acc_q;

  // SELECTION
  reg [NUM_CLASSES-1:0] sel_elig_q;
  reg [NUM_CLASSES-1:0] sel_wait_q;  // would be eligible but for its head fetch, holds lower levels back
  reg [NUM_CLASSES-1:0] sel_def_ok_q;
  reg [NUM_CLASSES-1:0] sel_turn_ok_q;  // the head fits the deficit plus a new quantum
  reg [DEF_W-1:0] sel_turn_left_q[0:NUM_CLASSES-1];  // deficit plus quantum less the head
  reg [DEF_W-1:0] sel_turn_sum_q[0:NUM_CLASSES-1];  // deficit plus quantum
  reg [DEF_W-1:0] sel_def_left_q[0:NUM_CLASSES-1];  // deficit less the head
  reg [NUM_CLASSES*NUM_CLASSES-1:0] sel_above_q;  // bit c*8+d: class d has a higher PRIO than class c
  reg [NUM_CLASSES-1:0] sel_empty_q;
  reg [NUM_CLASSES-1:0] sel_behind_known_q;  // the frame behind the candidate was fetched
  reg [NUM_CLASSES-1:0] fetch_wait_q;  // the head may still be in its descriptor fetch
  reg [AGE_W-1:0] fetch_age_q[0:NUM_CLASSES-1];
  reg disp_behind_known_q;
  reg [WIRE_W-1:0] sel_wire_q[0:NUM_CLASSES-1];
  reg [DEF_W-1:0] sel_deficit_q[0:NUM_CLASSES-1];
  reg [CLASS_W-1:0] sel_rr_q;
  reg sel_cool_q;
  reg sel_turn_q;  // the class at the pointer has had its quantum

  // DISPATCH
  reg [CLASS_W-1:0] disp_class_q;
  reg [WIRE_W-1:0] disp_wire_q;
  reg signed [REL_W-1:0] xfer_room_now_q;  // rooms after the dispatch, chosen in the next cycle
  reg signed [REL_W-1:0] xfer_room_busy_q;
  reg xfer_now_first_q;
  reg signed [REL_W-1:0] room_init_q;  // projection start of the context
  reg room_fresh_q;  // first cycle with the view, the projection is taken from room_init_q
  reg xfer_q1;
  reg [NUM_CLASSES-1:0] xfer_onehot_q1;  // class of that dispatch

  // LIST
  wire [SEQ_W-1:0] lst_tail_seq;
  wire [LCNT_W-1:0] lst_count;
  wire [LCNT_W-1:0] lst_unstarted;
  wire lst_oldest_valid;
  wire [SEQ_W-1:0] lst_oldest_seq;
  wire [WIRE_W-1:0] lst_oldest_wire;
  wire [REL_W-1:0] lst_oldest_latest;
  wire [REL_W-1:0] lst_pend_wire;
  wire [NUM_CLASSES-1:0] lst_class_mask;
  // The uplink needs no per-entry view of its list.
  /* verilator lint_off UNUSEDSIGNAL */
  wire lst_in_progress;
  wire [(1<<SEQ_W)-1:0] lst_entry_valid;
  wire [(1<<SEQ_W)*VOQ_W-1:0] lst_entry_voq;
  wire [(1<<SEQ_W)-1:0] lst_entry_unstarted;
  /* verilator lint_on UNUSEDSIGNAL */

  wire disp_xfer = upl_disp_valid && upl_disp_ready;
  wire upl_open = slot_ready_q && !slot_dead_q && sched_drn_running && upl_cur_valid;
  wire ctx_view_ok = (ctx_view_age_q == 2'd2);
  wire [REL_W-1:0] upl_tb_minus_dl = upl_tb - ctx_deadline_q;
  wire [REL_W-1:0] start_margin = upl_tb - lst_oldest_latest;
  wire oldest_fits = start_margin[REL_W-1] || (start_margin == {REL_W{1'b0}});
  wire [2:0] upl_tb_step = upl_tb[2:0] - upl_tb_q[2:0];

  integer c;

  // CONTEXT LOAD
  // The current slot is served first, so a lead longer than the slot cannot skip it.
  wire ctx_load_cur = sched_drn_running && !slot_used_q && upl_cur_valid && !sched_drn_boundary;
  wire ctx_load_next = sched_drn_next_locked && !slot_pre_taken_q && !ctx_load_cur && !sched_drn_boundary;
  wire ctx_close = (upl_state_q == ST_ACTIVE) && (dl_hit_q || (slot_ready_q && slot_dead_q) ||
      sched_drn_boundary || !sched_drn_running || !ctx_valid_q || !upl_cur_valid);

  // A frame dispatched early that no longer fits blocks every frame behind it. After three cycles, so that a
  // stale oldest entry is not mistaken for it, the unstarted frames are returned and selection starts again.
  wire ctx_stuck = (upl_state_q == ST_ACTIVE) && upl_open && (stuck_count_q == 2'd3) && !ctx_close &&
      !ctx_close_want_q;

  // SLOT FLAGS
  // A ready sampled with the boundary pulse belongs to the new slot.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ready_q <= 1'b0;
      slot_dead_q <= 1'b0;
      slot_used_q <= 1'b0;
      slot_pre_taken_q <= 1'b0;
    end else begin
      if (sched_drn_boundary) begin
        slot_ready_q <= upl_ready && upl_cur_valid && sched_drn_running;
        slot_dead_q <= upl_ready && upl_down;
        slot_used_q <= (upl_state_q == ST_PRE);
        slot_pre_taken_q <= 1'b0;
      end else begin
        if (upl_ready && !slot_ready_q && !slot_dead_q && upl_cur_valid && sched_drn_running) begin
          slot_ready_q <= 1'b1;
          slot_dead_q  <= upl_down;
        end
        if (upl_down && slot_ready_q) begin
          slot_dead_q <= 1'b1;
        end
        if ((upl_state_q == ST_IDLE) && ctx_load_cur) begin
          slot_used_q <= 1'b1;
        end
        if ((upl_state_q == ST_IDLE) && ctx_load_next) begin
          slot_pre_taken_q <= 1'b1;
        end
      end
    end
  end

  // CONTEXT STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upl_state_q <= ST_IDLE;
      ctx_valid_q <= 1'b0;
      ctx_row_q <= {ROW_W{1'b0}};
      ctx_deadline_q <= {REL_W{1'b0}};
      ctx_start_q <= {REL_W{1'b0}};
      ctx_view_age_q <= 2'd0;
      ctx_close_want_q <= 1'b0;
      ctx_reselect_q <= 1'b0;
      stuck_count_q <= 2'd0;
      ctx_pre_count_q <= 2'd0;
      dl_hit_q <= 1'b0;
    end else begin
      if (lst_oldest_valid && !oldest_fits && !upl_start && (upl_state_q == ST_ACTIVE)) begin
        if (stuck_count_q != 2'd3) begin
          stuck_count_q <= stuck_count_q + 1'b1;
        end
      end else begin
        stuck_count_q <= 2'd0;
      end
      dl_hit_q <= !upl_tb_minus_dl[REL_W-1];
      if (!ctx_view_ok) begin
        ctx_view_age_q <= ctx_view_age_q + 1'b1;
      end
      case (upl_state_q)
        ST_IDLE: begin
          if (ctx_load_cur || ctx_load_next) begin
            upl_state_q <= ctx_load_cur ? ST_ACTIVE : ST_PRE;
            ctx_valid_q <= ctx_load_cur ? upl_cur_valid : upl_next_valid;
            ctx_row_q <= ctx_load_cur ? upl_cur_row : upl_next_row;
            ctx_deadline_q <= ctx_load_cur ? upl_cur_deadline : upl_next_deadline;
            ctx_start_q <= ctx_load_cur ? upl_tb_q : upl_next_start;
            ctx_view_age_q <= 2'd0;
            ctx_close_want_q <= 1'b0;
            ctx_pre_count_q <= 2'd0;
            dl_hit_q <= 1'b0;
          end
        end
        ST_PRE: begin
          if (sched_drn_boundary) begin
            upl_state_q <= ST_ACTIVE;
          end
        end
        ST_ACTIVE: begin
          if (ctx_close) begin
            ctx_close_want_q <= 1'b1;
          end
          if (disp_xfer && !upl_open && (ctx_pre_count_q != PRE_MAX[1:0])) begin
            ctx_pre_count_q <= ctx_pre_count_q + 1'b1;
          end
          // a dispatch in flight is accepted before the close
          if ((ctx_close || ctx_close_want_q) && !upl_disp_valid) begin
            upl_state_q <= (lst_count == {LCNT_W{1'b0}}) ? ST_IDLE : ST_CLOSE;
            ctx_reselect_q <= 1'b0;
          end else if (ctx_stuck && !upl_disp_valid) begin
            upl_state_q <= ST_CLOSE;
            ctx_reselect_q <= 1'b1;
            stuck_count_q <= 2'd0;
          end
        end
        ST_CLOSE: begin
          if (upl_close_ack) begin
            upl_state_q <= (lst_unstarted != {LCNT_W{1'b0}}) ? ST_REWIND : (ctx_reselect_q ? ST_ACTIVE : ST_DRAIN);
            if (ctx_reselect_q && (lst_unstarted == {LCNT_W{1'b0}})) begin
              ctx_view_age_q <= 2'd0;
              ctx_start_q <= upl_tb_q;
              ctx_reselect_q <= 1'b0;
            end
          end
        end
        ST_REWIND: begin
          if ((lst_unstarted == {{(LCNT_W - 1) {1'b0}}, 1'b1}) && upl_rew_pop) begin
            upl_state_q <= ctx_reselect_q ? ST_ACTIVE : ST_DRAIN;
            // the restores reach the view before selection resumes
            ctx_view_age_q <= 2'd0;
            ctx_start_q <= upl_tb_q;
            ctx_reselect_q <= 1'b0;
          end
        end
        ST_DRAIN: begin
          if (lst_count == {LCNT_W{1'b0}}) begin
            upl_state_q <= ST_IDLE;
          end
        end
        default: upl_state_q <= ST_IDLE;
      endcase
    end
  end


  // ROOM
  always @(posedge clk) begin
    ctx_dl_start_q <= ctx_deadline_q - START_LAG_NS;
    ctx_dl_start_high_q <= ctx_dl_start_q[REL_W-1:WIRE_W] - 1'b1;
    ctx_dl_disp_q <= ctx_deadline_q - (START_LAG_NS + DISPATCH_NS);
    room_now_q <= ctx_dl_disp_q - upl_tb_q;
    upl_tb_q2 <= upl_tb_q;
    // The oldest frame is known cycles before its start, so its wire time is taken off ahead.
    dl_start_less_wire_q <= ctx_dl_start_q - {{(REL_W - WIRE_W) {1'b0}}, lst_oldest_wire};
  end

  // The wire time only reaches the low bits, and a borrow selects the decremented high bits.
  wire [WIRE_W:0] now_low_after = {1'b0, room_now_q[WIRE_W-1:0]} - {1'b0, disp_wire_q};
  wire [WIRE_W:0] busy_low_after = {1'b0, room_busy_q[WIRE_W-1:0]} - {1'b0, disp_wire_q};
  wire [REL_W-WIRE_W-1:0] now_high = room_now_q[REL_W-1:WIRE_W];
  wire [REL_W-WIRE_W-1:0] busy_high = room_busy_q[REL_W-1:WIRE_W];
  wire [REL_W-WIRE_W-1:0] now_high_less = now_high - 1'b1;
  wire [REL_W-WIRE_W-1:0] busy_high_less = busy_high - 1'b1;
  wire signed [REL_W-1:0] room_now_after = {
    now_low_after[WIRE_W] ? now_high_less : now_high, now_low_after[WIRE_W-1:0]
  };
  wire signed [REL_W-1:0] room_busy_after = {
    busy_low_after[WIRE_W] ? busy_high_less : busy_high, busy_low_after[WIRE_W-1:0]
  };

  // A dispatch moves the projection in the cycle after its transfer, when no other dispatch can be picked, so
  // the compare and the subtractors each get a cycle. Selection in that cycle reads the chosen room at once.
  wire signed [REL_W-1:0] room_busy_xfer = xfer_now_first_q ? xfer_room_now_q : xfer_room_busy_q;
  wire signed [REL_W-1:0] room_busy_eff = room_fresh_q ? room_init_q : (xfer_q1 ? room_busy_xfer : room_busy_q);
  wire [5:0] stall_add = stall_acc_q + (upl_stall ? {3'd0, upl_tb_step} : 6'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_busy_q <= {REL_W{1'b0}};
      room_fresh_q <= 1'b0;
      rebase_room_q <= {REL_W{1'b0}};
      rebase_pending_q <= 1'b0;
      stall_acc_q <= 6'd0;
    end else begin
      if (upl_start) begin
        rebase_room_q <= dl_start_less_wire_q - upl_tb_q2;
        rebase_pending_q <= 1'b1;
      end
      room_fresh_q <= !ctx_view_ok;
      if (!ctx_view_ok) begin
        stall_acc_q <= 6'd0;
      end else if (room_fresh_q) begin
        room_busy_q <= room_init_q;
        stall_acc_q <= stall_add;
      end else if (disp_xfer) begin
        stall_acc_q <= stall_add;
      end else if (xfer_q1) begin
        room_busy_q <= room_busy_xfer;
        stall_acc_q <= stall_add;
      end else if (rebase_pending_q && !upl_start) begin
        room_busy_q <= rebase_room_q - lst_pend_wire;
        rebase_pending_q <= 1'b0;
        stall_acc_q <= 6'd0;
      end else begin
        room_busy_q <= room_busy_q - {{(REL_W - 6) {1'b0}}, stall_add};
        stall_acc_q <= 6'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_room_now_q  <= {REL_W{1'b0}};
      xfer_room_busy_q <= {REL_W{1'b0}};
      xfer_now_first_q <= 1'b0;
    end else if (disp_xfer) begin
      xfer_room_now_q  <= room_now_after;
      xfer_room_busy_q <= room_busy_after;
      xfer_now_first_q <= (room_now_q < room_busy_q);
    end
  end

  // projection starts at the slot start, or now for a late load
  always @(posedge clk) begin
    room_init_q <= ctx_dl_start_q - ctx_start_q;
  end

  // CANDIDATES
  // The view trails the table by two cycles, so a class dispatched last cycle shows its next frame.
  wire [NUM_CLASSES-1:0] cand_valid;
  wire [NUM_CLASSES*LEN_W-1:0] cand_len;
  wire [NUM_CLASSES-1:0] cand_known;
  wire [NUM_CLASSES*WIRE_W-1:0] cand_wire;
  wire [NUM_CLASSES-1:0] cand_shifted;

  genvar g;
  generate
    for (g = 0; g < NUM_CLASSES; g = g + 1) begin : g_class
      wire shifted = xfer_onehot_q1[g];
      assign cand_shifted[g] = shifted;
      assign cand_valid[g] = shifted ? upl_view_next_valid[g] : upl_view_head_valid[g];
      assign cand_len[g*LEN_W+:LEN_W] = shifted ? upl_view_next_len[g*LEN_W+:LEN_W] :
          upl_view_head_len[g*LEN_W+:LEN_W];

      htm_drain_wire u_wire (
          .clk            (clk),
          .rst_n          (rst_n),
          .wire_table     (upl_wire_table),
          .wire_overhead  (upl_wire_overhead),
          .wire_flush     (upl_wire_flush),
          .wire_head_valid(upl_view_head_valid[g] && ctx_view_ok),
          .wire_head_len  (upl_view_head_len[g*LEN_W+:LEN_W]),
          .wire_next_valid(upl_view_next_valid[g] && ctx_view_ok),
          .wire_next_len  (upl_view_next_len[g*LEN_W+:LEN_W]),
          .wire_shifted   (shifted),
          .wire_known     (cand_known[g]),
          .wire_ns        (cand_wire[g*WIRE_W+:WIRE_W])
      );
    end
  endgenerate

  // HEAD FETCH
  // A class dequeued while the frame behind its head was not yet fetched has a new head whose descriptor may
  // still be on its way. It waits until the view shows that frame fetched, or the frame behind it, or until
  // the fetch must have ended.
  wire [NUM_CLASSES-1:0] fetch_pending;

  generate
    for (g = 0; g < NUM_CLASSES; g = g + 1) begin : g_fetch
      assign fetch_pending[g] = fetch_wait_q[g] && !upl_view_next_valid[g];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fetch_wait_q[g] <= 1'b0;
          fetch_age_q[g]  <= {AGE_W{1'b0}};
        end else if (disp_xfer && (disp_class_q == g[CLASS_W-1:0])) begin
          fetch_wait_q[g] <= !disp_behind_known_q;
          fetch_age_q[g]  <= {AGE_W{1'b0}};
        end else if (fetch_wait_q[g]) begin
          fetch_age_q[g] <= fetch_age_q[g] + 1'b1;
          if ((ctx_view_ok && upl_view_next_valid[g]) || (fetch_age_q[g] == FETCH_CYCLES)) begin
            fetch_wait_q[g] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // ELIGIBILITY
  reg [NUM_CLASSES*(DEF_W+1)-1:0] turn_sum;

  always @(*) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      turn_sum[c*(DEF_W+1)+:DEF_W+1] = {1'b0, sel_deficit_q[c]} +
          {{(DEF_W + 1 - QUANTUM_W) {1'b0}}, csr_quantum[c*QUANTUM_W+:QUANTUM_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin : sel_elig
    reg signed [REL_W-1:0] wire_rel;
    reg elig_base;
    if (!rst_n) begin
      sel_elig_q <= {NUM_CLASSES{1'b0}};
      sel_wait_q <= {NUM_CLASSES{1'b0}};
      sel_def_ok_q <= {NUM_CLASSES{1'b0}};
      sel_turn_ok_q <= {NUM_CLASSES{1'b0}};
      sel_empty_q <= {NUM_CLASSES{1'b0}};
      sel_behind_known_q <= {NUM_CLASSES{1'b0}};
    end else begin
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        wire_rel = {{(REL_W - WIRE_W) {1'b0}}, cand_wire[c*WIRE_W+:WIRE_W]};
        elig_base = ctx_view_ok && cand_valid[c] && cand_known[c] && !upl_blocked[c] && (wire_rel <= room_now_q) &&
            (wire_rel <= room_busy_eff);
        sel_elig_q[c] <= elig_base && !fetch_pending[c];
        sel_wait_q[c] <= elig_base && fetch_pending[c];
        sel_def_ok_q[c] <= sel_deficit_q[c] >= {{(DEF_W - LEN_W) {1'b0}}, cand_len[c*LEN_W+:LEN_W]};
        sel_turn_ok_q[c] <= turn_sum[c*(DEF_W+1)+:DEF_W+1] >= {{(DEF_W + 1 - LEN_W) {1'b0}}, cand_len[c*LEN_W+:LEN_W]};
        // a low next only says that the frame behind the head is not fetched yet
        sel_empty_q[c] <= ctx_view_ok && !cand_shifted[c] && !upl_view_head_valid[c];
        sel_behind_known_q[c] <= !cand_shifted[c] && upl_view_next_valid[c];
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin
      sel_wire_q[c] <= cand_wire[c*WIRE_W+:WIRE_W];
      sel_turn_left_q[c] <= sel_deficit_q[c] + {{(DEF_W - QUANTUM_W) {1'b0}}, csr_quantum[c*QUANTUM_W+:QUANTUM_W]} -
          {{(DEF_W - LEN_W) {1'b0}}, cand_len[c*LEN_W+:LEN_W]};
      sel_turn_sum_q[c] <= turn_sum[c*(DEF_W+1)+:DEF_W];
      sel_def_left_q[c] <= sel_deficit_q[c] - {{(DEF_W - LEN_W) {1'b0}}, cand_len[c*LEN_W+:LEN_W]};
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

  wire pick_allowed = (upl_state_q == ST_ACTIVE) && !ctx_close_want_q && !ctx_close && !ctx_stuck && ctx_valid_q &&
      sched_drn_running && !dl_hit_q && (upl_open || (ctx_pre_count_q != PRE_MAX[1:0])) &&
      (lst_count < DISP_LIMIT) && !upl_disp_valid && !sel_cool_q;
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
      disp_behind_known_q <= 1'b0;
      sel_rr_q <= {CLASS_W{1'b0}};
      sel_cool_q <= 1'b0;
      sel_turn_q <= 1'b0;
      xfer_q1 <= 1'b0;
      xfer_onehot_q1 <= {NUM_CLASSES{1'b0}};
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        sel_deficit_q[c] <= {DEF_W{1'b0}};
      end
    end else begin
      xfer_q1 <= disp_xfer;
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
            disp_behind_known_q <= sel_behind_known_q[pick_class];
            sel_deficit_q[pick_class] <= sel_turn_left_q[pick_class];
          end else begin
            sel_deficit_q[pick_class] <= sel_turn_sum_q[pick_class];
          end
        end else if (sel_def_ok_q[pick_class]) begin
          upl_disp_valid <= 1'b1;
          disp_class_q <= pick_class;
          disp_wire_q <= sel_wire_q[pick_class];
          disp_behind_known_q <= sel_behind_known_q[pick_class];
          sel_deficit_q[pick_class] <= sel_def_left_q[pick_class];
        end else begin
          sel_rr_q   <= pick_class + 1'b1;
          sel_turn_q <= 1'b0;
        end
      end
    end
  end

  // START PERMISSION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upl_start_ok <= 1'b0;
      upl_start_ok_seq <= {SEQ_W{1'b0}};
    end else begin
      // A down stops the permission in the next cycle, and the open flag follows two cycles later.
      upl_start_ok <= (upl_state_q == ST_ACTIVE) && !ctx_close_want_q && !ctx_close && upl_open && !upl_down &&
          !upl_down_now && lst_oldest_valid && oldest_fits;
      upl_start_ok_seq <= lst_oldest_seq;
    end
  end

  // LATEST START
  // The wire time only reaches the low bits, and a borrow selects the decremented high bits.
  wire [WIRE_W:0] latest_low = {1'b0, ctx_dl_start_q[WIRE_W-1:0]} - {1'b0, disp_wire_q};
  wire [REL_W-1:0] disp_latest = {
    latest_low[WIRE_W] ? ctx_dl_start_high_q : ctx_dl_start_q[REL_W-1:WIRE_W],
    latest_low[WIRE_W-1:0]
  };

  // DISPATCH LIST
  htm_drain_list #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_list (
      .clk                (clk),
      .rst_n              (rst_n),
      .lst_push           (disp_xfer),
      .lst_push_voq       (upl_disp_voq),
      .lst_push_desc      (upl_disp_desc),
      .lst_push_wire      (disp_wire_q),
      .lst_push_latest    (disp_latest),
      .lst_start          (upl_start),
      .lst_retire         (upl_retire),
      .lst_rew_pop        (upl_rew_pop),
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
      .lst_entry_valid    (lst_entry_valid),
      .lst_entry_voq      (lst_entry_voq),
      .lst_entry_unstarted(lst_entry_unstarted),
      .lst_rew_voq        (upl_rew_voq),
      .lst_rew_desc       (upl_rew_desc)
  );

  // OUTPUTS
  assign upl_view_row = ctx_row_q;
  assign upl_disp_voq = {ctx_row_q, disp_class_q};
  assign upl_disp_seq = lst_tail_seq;
  // The close at the deadline is raised in the cycle that first sees it, as the state moves to close, so the
  // read path cuts the frame in progress one cycle after the deadline cycle.
  wire close_at_deadline = (upl_state_q == ST_ACTIVE) && dl_hit_q && !upl_disp_valid &&
      (lst_count != {LCNT_W{1'b0}});
  assign upl_close_req = (upl_state_q == ST_CLOSE) || close_at_deadline;
  assign upl_close_trunc = ((upl_state_q == ST_CLOSE) && (!ctx_reselect_q || dl_hit_q || slot_dead_q)) ||
      close_at_deadline;
  // The read path cuts the frame in progress in the cycle after circuit_down, ahead of the close that
  // follows. Only a context that can hold a started frame passes it on, and a down with the boundary pulse
  // belongs to the new slot.
  assign upl_rd_down = upl_down && upl_open && !sched_drn_boundary &&
      ((upl_state_q == ST_ACTIVE) || (upl_state_q == ST_CLOSE));
  assign upl_rew_valid = (upl_state_q == ST_REWIND) && (lst_unstarted != {LCNT_W{1'b0}});
  assign upl_ctx_active = ((upl_state_q == ST_PRE) || (upl_state_q == ST_ACTIVE)) && ctx_valid_q;
  assign upl_ctx_row = ctx_row_q;
  assign upl_held = lst_class_mask | ({{(NUM_CLASSES - 1) {1'b0}}, upl_disp_valid} << disp_class_q);

endmodule
