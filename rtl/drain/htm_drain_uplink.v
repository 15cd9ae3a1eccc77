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
    upl_view_head_ready,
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
  localparam [REL_W-1:0] DISPATCH_LEAD = {{(REL_W - 32) {1'b0}}, DISPATCH_NS[31:0]};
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
  input wire [NUM_CLASSES-1:0] upl_view_head_ready;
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
  reg upl_start_q1;  // the list counts a start one cycle late
  reg upl_open_q1;
  reg open_rebase_q1;
  reg open_wait_q;  // the projection is being rebased for a late ready, selection waits for it
  reg open_wait_q1;
  reg [5:0] stall_acc_q;

  // SELECTION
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
  // the pending wire time never reaches above PEND_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REL_W-1:0] lst_pend_wire;
  /* verilator lint_on UNUSEDSIGNAL */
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
  wire [2:0] upl_tb_step = upl_tb[2:0] - upl_tb_q[2:0];

  // ARITHMETIC
  wire [REL_W-1:0] oldest_margin;  // latest start of the oldest frame less the registered timebase
  wire [REL_W-1:0] room_now_next;
  wire [REL_W-1:0] dl_start_less_wire_next;
  wire [REL_W-1:0] rebase_room_next;
  wire [REL_W-1:0] busy_rebase_next;
  wire [REL_W-1:0] busy_stall_next;
  wire [REL_W-1:0] room_init_next;
  wire [REL_W-1:0] open_room_next;
  wire [REL_W-1:0] room_now_after;
  wire [REL_W-1:0] room_busy_after;
  wire [REL_W-1:0] disp_latest;

  htm_drain_add u_oldest_margin (
      .add_a(lst_oldest_latest),
      .add_b(~upl_tb_q),
      .add_cin(1'b1),
      .add_sum(oldest_margin),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The timebase moved on by upl_tb_step since the register, so the live compare needs only three bits of it.
  wire oldest_fits = !oldest_margin[REL_W-1] && ((|oldest_margin[REL_W-2:3]) || (oldest_margin[2:0] >= upl_tb_step));

  integer c;

  // CONTEXT LOAD
  // The current slot is served first, so a lead longer than the slot cannot skip it.
  wire ctx_load_cur = sched_drn_running && !slot_used_q && upl_cur_valid && !sched_drn_boundary;
  wire ctx_load_next = sched_drn_next_locked && !slot_pre_taken_q && !ctx_load_cur && !sched_drn_boundary;
  wire ctx_close = (upl_state_q == ST_ACTIVE) && (dl_hit_q || (slot_ready_q && slot_dead_q) ||
      sched_drn_boundary || !sched_drn_running || !ctx_valid_q || !upl_cur_valid);

  // A frame dispatched early that no longer fits blocks every frame behind it. After three cycles, so that a
  // stale oldest entry is not mistaken for it, the unstarted frames are returned and selection starts again.
  // This also runs before the ready, so that a late ready finds frames that still fit waiting in the read path.
  wire ctx_stuck = (upl_state_q == ST_ACTIVE) && (stuck_count_q == 2'd3) && !ctx_close && !ctx_close_want_q;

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
            ctx_pre_count_q <= 2'd0;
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
    ctx_dl_disp_q <= ctx_deadline_q - (START_LAG_NS + DISPATCH_NS);
    room_now_q <= room_now_next;
    upl_tb_q2 <= upl_tb_q;
    // The oldest frame is known cycles before its start, so its wire time is taken off ahead.
    dl_start_less_wire_q <= dl_start_less_wire_next;
  end

  htm_drain_add u_room_now (
      .add_a(ctx_dl_disp_q),
      .add_b(~upl_tb_q),
      .add_cin(1'b1),
      .add_sum(room_now_next),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  htm_drain_add u_dl_start_less_wire (
      .add_a(ctx_dl_start_q),
      .add_b(~{{(REL_W - WIRE_W) {1'b0}}, lst_oldest_wire}),
      .add_cin(1'b1),
      .add_sum(dl_start_less_wire_next),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  htm_drain_add u_rebase_room (
      .add_a(dl_start_less_wire_q),
      .add_b(~upl_tb_q2),
      .add_cin(1'b1),
      .add_sum(rebase_room_next),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The pending wire time fits in its PEND_W bits, so the subtract runs over those, and a borrow takes the
  // high bits less one. They are registered a cycle after the rebase room, and the rebase waits two cycles.
  localparam PEND_W = WIRE_W + SEQ_W;
  reg [REL_W-PEND_W-1:0] rebase_high_less_q;
  wire [PEND_W:0] rebase_low;

  always @(posedge clk) begin
    rebase_high_less_q <= rebase_room_q[REL_W-1:PEND_W] - 1'b1;
  end

  htm_drain_add #(
      .WIDTH(PEND_W + 1)
  ) u_busy_rebase (
      .add_a({1'b0, rebase_room_q[PEND_W-1:0]}),
      .add_b(~{1'b0, lst_pend_wire[PEND_W-1:0]}),
      .add_cin(1'b1),
      .add_sum(rebase_low),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign busy_rebase_next = {
    rebase_low[PEND_W] ? rebase_high_less_q : rebase_room_q[REL_W-1:PEND_W], rebase_low[PEND_W-1:0]
  };

  htm_drain_add u_busy_stall (
      .add_a(room_busy_q),
      .add_b(~{{(REL_W - 6) {1'b0}}, stall_acc_q}),
      .add_cin(1'b1),
      .add_sum(busy_stall_next),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  htm_drain_add u_room_init (
      .add_a(ctx_dl_start_q),
      .add_b(~ctx_start_q),
      .add_cin(1'b1),
      .add_sum(room_init_next),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // deadline less the start lag less the timebase, the rebase room for frames that have not started
  htm_drain_add u_open_room (
      .add_a(room_now_q),
      .add_b(DISPATCH_LEAD),
      .add_cin(1'b0),
      .add_sum(open_room_next),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  htm_drain_add u_room_now_after (
      .add_a(room_now_q),
      .add_b(~{{(REL_W - WIRE_W) {1'b0}}, disp_wire_q}),
      .add_cin(1'b1),
      .add_sum(room_now_after),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  htm_drain_add u_room_busy_after (
      .add_a(room_busy_q),
      .add_b(~{{(REL_W - WIRE_W) {1'b0}}, disp_wire_q}),
      .add_cin(1'b1),
      .add_sum(room_busy_after),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  htm_drain_add u_disp_latest (
      .add_a(ctx_dl_start_q),
      .add_b(~{{(REL_W - WIRE_W) {1'b0}}, disp_wire_q}),
      .add_cin(1'b1),
      .add_sum(disp_latest),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // A dispatch moves the projection in the cycle after its transfer, when no other dispatch can be picked, so
  // the compare and the subtractors each get a cycle. Selection in that cycle reads the chosen room at once.
  wire signed [REL_W-1:0] room_busy_xfer = xfer_now_first_q ? xfer_room_now_q : xfer_room_busy_q;
  wire signed [REL_W-1:0] room_busy_eff = room_fresh_q ? room_init_q : (xfer_q1 ? room_busy_xfer : room_busy_q);
  wire [5:0] stall_add = stall_acc_q + (upl_stall ? {3'd0, upl_tb_step} : 6'd0);

  // Frames dispatched before the ready were projected from the start of the slot. When the ready comes later,
  // the projection is moved to the timebase plus their wire time, so nothing is dispatched behind a frame that
  // can no longer fit, only to be returned with it.
  wire open_rebase = (upl_state_q == ST_ACTIVE) && upl_open && !upl_open_q1 && lst_oldest_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_busy_q <= {REL_W{1'b0}};
      room_fresh_q <= 1'b0;
      rebase_room_q <= {REL_W{1'b0}};
      rebase_pending_q <= 1'b0;
      upl_start_q1 <= 1'b0;
      upl_open_q1 <= 1'b0;
      open_rebase_q1 <= 1'b0;
      open_wait_q <= 1'b0;
      open_wait_q1 <= 1'b0;
      stall_acc_q <= 6'd0;
    end else begin
      if (upl_start) begin
        rebase_room_q <= rebase_room_next;
        rebase_pending_q <= 1'b1;
      end else if (open_rebase) begin
        rebase_room_q <= open_room_next;
        rebase_pending_q <= 1'b1;
        open_wait_q <= 1'b1;
      end
      upl_start_q1 <= upl_start;
      upl_open_q1 <= upl_open;
      open_rebase_q1 <= open_rebase;
      open_wait_q1 <= open_wait_q;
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
      end else if (rebase_pending_q && !upl_start && !upl_start_q1 && !open_rebase && !open_rebase_q1) begin
        room_busy_q <= busy_rebase_next;
        rebase_pending_q <= 1'b0;
        open_wait_q <= 1'b0;
        stall_acc_q <= 6'd0;
      end else begin
        // A stall reaches the projection a cycle later than its report, which only the fit at dispatch sees.
        room_busy_q <= busy_stall_next;
        stall_acc_q <= upl_stall ? {3'd0, upl_tb_step} : 6'd0;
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
    room_init_q <= room_init_next;
  end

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
        // The length of a head that is not ready is not known yet, so the wait cannot depend on the fit. Right
        // after a dispatch an unknown next frame may still exist, so the class waits a cycle for the real head.
        sel_wait_q[c] <= ctx_view_ok && !upl_blocked[c] && upl_view_head_valid[c] &&
            (cand_shifted[c] ? !upl_view_next_valid[c] : !upl_view_head_ready[c]);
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
  wire pick_allowed = (upl_state_q == ST_ACTIVE) && ctx_view_ok && !ctx_close_want_q && !ctx_close && !ctx_stuck &&
      !open_rebase && !open_wait_q && !open_wait_q1 && ctx_valid_q && sched_drn_running && !dl_hit_q &&
      (upl_open || (ctx_pre_count_q != PRE_MAX[1:0])) && (lst_count < DISP_LIMIT) && !upl_disp_valid && !sel_cool_q;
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
