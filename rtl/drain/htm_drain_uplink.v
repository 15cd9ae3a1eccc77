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
  localparam LCNT_W = SEQ_W + 1;
  localparam PRE_MAX = 2;  // frames dispatched before the circuit is ready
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
  output wire upl_disp_valid;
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

  // ROOM AND SELECTION
  wire [REL_W-1:0] ctx_dl_start_q;  // deadline less the start lag
  wire signed [REL_W-1:0] room_now_q;
  wire signed [REL_W-1:0] room_busy_eff;
  wire [REL_W-1:0] disp_latest;
  wire room_hold;
  wire [CLASS_W-1:0] disp_class_q;
  wire [WIRE_W-1:0] disp_wire_q;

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
  wire [(1<<SEQ_W)-1:0] lst_entry_unstarted;
  // The uplink needs no other per-entry view of its list.
  /* verilator lint_off UNUSEDSIGNAL */
  wire lst_in_progress;
  wire [(1<<SEQ_W)-1:0] lst_entry_valid;
  wire [(1<<SEQ_W)*VOQ_W-1:0] lst_entry_voq;
  /* verilator lint_on UNUSEDSIGNAL */

  wire disp_xfer = upl_disp_valid && upl_disp_ready;
  wire upl_open = slot_ready_q && !slot_dead_q && sched_drn_running && upl_cur_valid;
  wire ctx_view_ok = (ctx_view_age_q == 2'd2);
  wire [REL_W-1:0] upl_tb_minus_dl = upl_tb - ctx_deadline_q;
  wire [2:0] upl_tb_step = upl_tb[2:0] - upl_tb_q[2:0];

  // START PERMISSION TERMS
  wire [REL_W-1:0] oldest_margin;  // latest start of the oldest frame less the registered timebase
  wire [REL_W-1:0] second_margin;  // the same for the frame behind it
  wire [REL_W-1:0] second_latest_next;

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
  htm_drain_room #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_room (
      .clk             (clk),
      .rst_n           (rst_n),
      .upl_tb_q        (upl_tb_q),
      .upl_tb_step     (upl_tb_step),
      .ctx_deadline_q  (ctx_deadline_q),
      .ctx_start_q     (ctx_start_q),
      .ctx_view_ok     (ctx_view_ok),
      .upl_active      (upl_state_q == ST_ACTIVE),
      .upl_open        (upl_open),
      .upl_start       (upl_start),
      .upl_stall       (upl_stall),
      .lst_oldest_valid(lst_oldest_valid),
      .lst_oldest_wire (lst_oldest_wire),
      .lst_pend_wire   (lst_pend_wire),
      .disp_xfer       (disp_xfer),
      .disp_wire_q     (disp_wire_q),
      .ctx_dl_start_q  (ctx_dl_start_q),
      .room_now_q      (room_now_q),
      .room_busy_eff   (room_busy_eff),
      .disp_latest     (disp_latest),
      .room_hold       (room_hold)
  );

  // SELECTION
  // The eligibility is registered, so in the first cycle of a new view it still reflects the old one, from
  // before a restore or of the previous row. The view age holds the pick back for that cycle.
  wire sel_pick_ok = (upl_state_q == ST_ACTIVE) && ctx_view_ok && !ctx_close_want_q && !ctx_close && !ctx_stuck &&
      !room_hold && ctx_valid_q && sched_drn_running && !dl_hit_q &&
      (upl_open || (ctx_pre_count_q != PRE_MAX[1:0])) && (lst_count < DISP_LIMIT);

  htm_drain_select #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_select (
      .clk                (clk),
      .rst_n              (rst_n),
      .upl_wire_table     (upl_wire_table),
      .upl_wire_overhead  (upl_wire_overhead),
      .upl_wire_flush     (upl_wire_flush),
      .csr_prio           (csr_prio),
      .csr_quantum        (csr_quantum),
      .upl_blocked        (upl_blocked),
      .upl_view_head_valid(upl_view_head_valid),
      .upl_view_head_len  (upl_view_head_len),
      .upl_view_head_ready(upl_view_head_ready),
      .upl_view_next_valid(upl_view_next_valid),
      .upl_view_next_len  (upl_view_next_len),
      .ctx_view_ok        (ctx_view_ok),
      .room_now_q         (room_now_q),
      .room_busy_eff      (room_busy_eff),
      .sel_pick_ok        (sel_pick_ok),
      .upl_disp_ready     (upl_disp_ready),
      .upl_disp_valid     (upl_disp_valid),
      .disp_class_q       (disp_class_q),
      .disp_wire_q        (disp_wire_q)
  );

  // WIRE TIMES BY SEQUENCE
  // A start moves the permission on to the frame behind it in the next cycle instead of waiting for the
  // list's oldest entry, which keeps frames of 64 bytes starting every third cycle. The wire time of every
  // dispatched frame is therefore kept here by sequence number, and the latest start of the frame behind the
  // oldest is formed ahead from flops.
  reg [WIRE_W-1:0] seq_wire_q[0:(1<<SEQ_W)-1];
  reg [REL_W-1:0] second_latest_q;
  reg second_valid_q;
  wire [SEQ_W-1:0] second_seq = lst_oldest_seq + 1'b1;

  always @(posedge clk) begin
    if (disp_xfer) begin
      seq_wire_q[lst_tail_seq] <= disp_wire_q;
    end
    second_latest_q <= second_latest_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_valid_q <= 1'b0;
    end else begin
      second_valid_q <= lst_oldest_valid && lst_entry_unstarted[second_seq];
    end
  end

  htm_drain_add u_second_latest (
      .add_a(ctx_dl_start_q),
      .add_b(~{{(REL_W - WIRE_W) {1'b0}}, seq_wire_q[second_seq]}),
      .add_cin(1'b1),
      .add_sum(second_latest_next),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  htm_drain_add u_second_margin (
      .add_a(second_latest_q),
      .add_b(~upl_tb_q),
      .add_cin(1'b1),
      .add_sum(second_margin),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire second_fits = !second_margin[REL_W-1] && ((|second_margin[REL_W-2:3]) || (second_margin[2:0] >= upl_tb_step));
  // START PERMISSION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upl_start_ok <= 1'b0;
      upl_start_ok_seq <= {SEQ_W{1'b0}};
    end else begin
      // A down stops the permission in the next cycle, and the open flag follows two cycles later.
      upl_start_ok <= (upl_state_q == ST_ACTIVE) && !ctx_close_want_q && !ctx_close && upl_open && !upl_down &&
          !upl_down_now && (upl_start ? (second_valid_q && second_fits) : (lst_oldest_valid && oldest_fits));
      upl_start_ok_seq <= upl_start ? second_seq : lst_oldest_seq;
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
