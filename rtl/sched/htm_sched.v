// Schedule and remap tables, slot timer, read-ahead of slot entries and commit control.
module htm_sched (
    clk,
    rst_n,
    timebase_ns,
    csr_commit_pending,
    csr_sched_commit,
    sched_commit_done,
    csr_sch_rd,
    csr_sch_addr,
    csr_sch_wr,
    csr_sch_wdata,
    csr_sch_strb,
    sched_csr_rdata,
    sched_csr_busy,
    csr_num_slots_shadow,
    csr_epoch_shadow,
    csr_guard_shadow,
    csr_remap_shadow,
    csr_preselect_ns,
    csr_handback_ns,
    sched_act_num_slots,
    sched_act_epoch,
    sched_act_guard,
    sched_act_remap,
    sched_running,
    sched_slot,
    sched_thr_load,
    sched_drn_running,
    sched_drn_boundary,
    sched_drn_cur_valid,
    sched_drn_cur_row,
    sched_drn_cur_end,
    sched_drn_cur_deadline,
    sched_drn_next_locked,
    sched_drn_next_valid,
    sched_drn_next_row,
    sched_drn_next_start,
    sched_drn_next_deadline,
    sched_drn_hb_rows,
    sched_drn_idle,
    sched_drn_start_hold,
    sched_ev_commit,
    sched_ev_dup_row
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  // The shared layout file declares constants that this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam P = NUM_PORTS;
  localparam COMMIT_SCHED = 0;
  localparam COMMIT_REMAP = 1;
  localparam COMMIT_THR = 2;
  localparam NUM_COMMITS = 3;
  localparam HALF_W = 32;
  localparam NSLOT_W = 7;
  localparam WORD_W = 32;
  localparam SCH_ADDR_W = 1 + SLOT_W + 5;
  localparam MIN_LEAD_NS = 32;  // smallest preselection lead, covers the drain's preselection
  localparam MIN_LOCK_NS = 64;  // smallest commit lead, covers a refetch of the next slot
  localparam START_LEAD_NS = 64;  // slot 0 start when EPOCH has already passed
  localparam LEAD_W = 16;
  localparam ALARM_W = 17;
  localparam REMAP_W = NUM_DESTS * ROW_W;
  localparam ENTRIES_W = P * SCHED_ENTRY_W;
  localparam AHEAD = 4;  // slots read ahead of the current one
  localparam AQ_IDX_W = 2;
  localparam AQ_PTR_W = AQ_IDX_W + 1;
  localparam HOLD_CYCLES = 16;  // packet-path hold after a COMMIT write that starts a schedule
  localparam HOLD_W = 5;

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] timebase_ns;
  input wire [NUM_COMMITS-1:0] csr_commit_pending;
  input wire csr_sched_commit;  // access phase of a COMMIT write that sets SCHEDULE
  output reg [NUM_COMMITS-1:0] sched_commit_done;
  input wire csr_sch_rd;
  input wire [SCH_ADDR_W-1:0] csr_sch_addr;
  input wire csr_sch_wr;
  input wire [WORD_W-1:0] csr_sch_wdata;
  input wire [3:0] csr_sch_strb;
  output wire [WORD_W-1:0] sched_csr_rdata;
  output wire sched_csr_busy;
  input wire [NSLOT_W-1:0] csr_num_slots_shadow;
  input wire [TIME_W-1:0] csr_epoch_shadow;
  input wire [NS_W-1:0] csr_guard_shadow;
  input wire [REMAP_W-1:0] csr_remap_shadow;
  input wire [LEAD_W-1:0] csr_preselect_ns;
  input wire [LEAD_W-1:0] csr_handback_ns;
  output wire [NSLOT_W-1:0] sched_act_num_slots;
  output wire [TIME_W-1:0] sched_act_epoch;
  output wire [NS_W-1:0] sched_act_guard;
  output wire [REMAP_W-1:0] sched_act_remap;
  output wire sched_running;
  output wire [SLOT_W-1:0] sched_slot;
  output reg sched_thr_load;
  output wire sched_drn_running;
  output reg sched_drn_boundary;
  output reg [P-1:0] sched_drn_cur_valid;
  output reg [P*ROW_W-1:0] sched_drn_cur_row;
  output reg [TIME_W-1:0] sched_drn_cur_end;
  output reg [TIME_W-1:0] sched_drn_cur_deadline;
  output reg sched_drn_next_locked;
  output reg [P-1:0] sched_drn_next_valid;
  output reg [P*ROW_W-1:0] sched_drn_next_row;
  output reg [TIME_W-1:0] sched_drn_next_start;
  output reg [TIME_W-1:0] sched_drn_next_deadline;
  output wire [NUM_DESTS-1:0] sched_drn_hb_rows;
  output wire sched_drn_idle;  // no schedule running or waiting for slot 0
  output wire sched_drn_start_hold;
  output reg sched_ev_commit;
  output reg [P-1:0] sched_ev_dup_row;

  // ACTIVE TABLES
  reg [NSLOT_W-1:0] act_num_slots_q;
  reg [TIME_W-1:0] act_epoch_q;
  reg [NS_W-1:0] act_guard_q;
  reg [REMAP_W-1:0] act_remap_q;

  // SLOT STATE
  reg sch_running_q;
  reg sch_wait_q;  // schedule committed, waiting for slot 0
  reg [SLOT_W-1:0] sch_slot_q;
  reg [TIME_W-1:0] sch_end_q;  // end of the current slot
  reg [TIME_W-1:0] sch_start_q;  // start of slot 0 while waiting
  reg sch_reload_q;  // the boundary target changed last cycle
  reg [NUM_DESTS-1:0] sch_cur_rows_q;
  reg [NUM_COMMITS-1:0] sch_locked_q;  // decided, not yet applied
  reg [NUM_COMMITS-1:0] sch_done_d1_q;  // applied bits still visible as pending
  reg [NUM_COMMITS-1:0] sch_done_d2_q;

  // LEADS
  reg [TIME_W-1:0] sch_tb_q;
  reg [HALF_W:0] sch_lead_lo_s1;
  reg [HALF_W-1:0] sch_lead_hi_s1;
  reg [TIME_W-1:0] sch_lead_q;  // timebase plus START_LEAD_NS, a few cycles old
  reg [ALARM_W-1:0] presel_lead_q;
  reg [ALARM_W-1:0] hb_lead_q;
  reg [ALARM_W-1:0] lock_lead_q;

  // ALARM EVENTS
  reg lk_fire_q;
  reg [NUM_COMMITS-1:0] lk_bits_q;
  reg hb_fire_q;
  reg presel_done_q;

  // READ-AHEAD
  wire [AQ_PTR_W-1:0] aq_head;
  wire [AQ_PTR_W-1:0] lk_ptr;
  wire [AQ_PTR_W-1:0] hb_ptr;
  wire head_present;
  wire head_decided;
  wire head_seen;
  wire lk_present;
  wire hb_present;
  wire [AQ_PTR_W-1:0] lk_offset;
  wire [AQ_PTR_W-1:0] hb_offset;
  wire [TIME_W-1:0] head_start;
  wire [TIME_W-1:0] head_end;
  wire [TIME_W-1:0] head_deadline;
  wire [P-1:0] head_valid;
  wire [P-1:0] head_dup;
  wire [P*ROW_W-1:0] head_row;
  wire [NUM_DESTS-1:0] head_rows;
  wire [SLOT_W-1:0] head_slot;
  wire head_stop;
  wire [NUM_COMMITS-1:0] head_commit;
  wire [TIME_W-1:0] lk_start;
  wire [ENTRIES_W-1:0] lk_dest;
  wire [TIME_W-1:0] hb_start;
  wire [AHEAD*NUM_DESTS-1:0] queued_rows;

  integer v;

  // PENDING COMMITS
  // A commit stays pending in the registers for up to two cycles after its done pulse.
  wire [NUM_COMMITS-1:0] sch_pending = csr_commit_pending & ~sched_commit_done & ~sch_done_d1_q &
      ~sch_done_d2_q & ~sch_locked_q;
  wire sch_idle = !sch_running_q && !sch_wait_q;
  wire sch_active = sch_running_q || sch_wait_q;

  // TIMERS
  wire bnd_fire;
  wire bnd_late;
  wire lk_fire;
  wire hb_fire;
  wire presel_fire;
  wire [TIME_W-1:0] bnd_target = sch_wait_q ? sch_start_q : sch_end_q;
  wire bnd_target_ok = sch_active && head_decided && !sch_reload_q;

  wire sch_start = sch_wait_q && bnd_fire && !bnd_late;
  wire sch_restart = sch_wait_q && bnd_fire && bnd_late;
  wire sch_boundary = sch_running_q && bnd_fire;
  wire sch_pop = sch_start || sch_boundary;
  wire [NUM_COMMITS-1:0] pop_bits = head_commit;
  wire pop_stop = sch_boundary && head_stop;
  wire pop_flip = sch_pop && pop_bits[COMMIT_SCHED];

  // Commits applied at once when no schedule runs. A schedule with slots waits for EPOCH.
  wire [NUM_COMMITS-1:0] sch_now_bits = sch_running_q ? {NUM_COMMITS{1'b0}} :
      (sch_pending & {1'b1, 1'b1, sch_idle && (csr_num_slots_shadow == {NSLOT_W{1'b0}})});
  wire sch_enter_wait = sch_idle && sch_pending[COMMIT_SCHED] && (csr_num_slots_shadow != {NSLOT_W{1'b0}});

  // LOCK DECISIONS
  wire lk_apply = lk_fire_q && sch_active;
  wire lk_flush = lk_apply && (lk_bits_q[COMMIT_SCHED] || lk_bits_q[COMMIT_REMAP]);
  wire wait_refill = sch_wait_q && (sch_now_bits[COMMIT_REMAP] || sch_restart);
  wire fe_kill = lk_flush || wait_refill || pop_stop || sch_enter_wait;
  wire head_kill = fe_kill && !(lk_flush && (lk_offset != {AQ_PTR_W{1'b0}}));

  // TABLE RAM
  wire tbl_active;
  wire fe_rd;
  wire fe_half;
  wire [SLOT_W-1:0] fe_slot;
  wire fe_grant;
  wire [SLOT_ENTRY_W-1:0] fe_entry;
  wire [SLOT_ENTRY_W-1:0] shadow_slot0;

  htm_sched_tbl #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_tbl (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_sch_rd      (csr_sch_rd),
      .csr_sch_addr    (csr_sch_addr),
      .csr_sch_wr      (csr_sch_wr),
      .csr_sch_wdata   (csr_sch_wdata),
      .csr_sch_strb    (csr_sch_strb),
      .sched_csr_rdata (sched_csr_rdata),
      .sched_csr_busy  (sched_csr_busy),
      .tbl_flip        (pop_flip || sch_now_bits[COMMIT_SCHED]),
      .tbl_active      (tbl_active),
      .tbl_fetch_rd    (fe_rd),
      .tbl_fetch_half  (fe_half),
      .tbl_fetch_slot  (fe_slot),
      .tbl_fetch_grant (fe_grant),
      .tbl_fetch_entry (fe_entry),
      .tbl_shadow_slot0(shadow_slot0)
  );

  // READ-AHEAD
  htm_sched_ahead #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_ahead (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_num_slots_shadow(csr_num_slots_shadow),
      .csr_epoch_shadow    (csr_epoch_shadow),
      .csr_guard_shadow    (csr_guard_shadow),
      .csr_remap_shadow    (csr_remap_shadow),
      .act_num_slots       (act_num_slots_q),
      .act_guard           (act_guard_q),
      .act_remap           (act_remap_q),
      .sch_active          (sch_active),
      .sch_wait            (sch_wait_q),
      .sch_start_time      (sch_start_q),
      .sch_lead_time       (sch_lead_q),
      .sch_pop             (sch_pop),
      .sch_restart         (sch_restart),
      .sch_enter_wait      (sch_enter_wait),
      .sch_flip_now        (sch_now_bits[COMMIT_SCHED]),
      .pop_flip            (pop_flip),
      .pop_remap           (sch_pop && pop_bits[COMMIT_REMAP]),
      .pop_stop            (pop_stop),
      .lk_apply            (lk_apply),
      .lk_flush            (lk_flush),
      .lk_bits             (lk_bits_q),
      .hb_advance          (hb_fire_q),
      .wait_refill         (wait_refill),
      .fe_kill             (fe_kill),
      .head_kill           (head_kill),
      .sched_csr_busy      (sched_csr_busy),
      .tbl_active          (tbl_active),
      .tbl_fetch_rd        (fe_rd),
      .tbl_fetch_half      (fe_half),
      .tbl_fetch_slot      (fe_slot),
      .tbl_fetch_grant     (fe_grant),
      .tbl_fetch_entry     (fe_entry),
      .aq_head             (aq_head),
      .lk_ptr              (lk_ptr),
      .hb_ptr              (hb_ptr),
      .head_present        (head_present),
      .head_decided        (head_decided),
      .head_seen           (head_seen),
      .lk_present          (lk_present),
      .hb_present          (hb_present),
      .lk_offset           (lk_offset),
      .hb_offset           (hb_offset),
      .head_start          (head_start),
      .head_end            (head_end),
      .head_deadline       (head_deadline),
      .head_valid          (head_valid),
      .head_dup            (head_dup),
      .head_row            (head_row),
      .head_rows           (head_rows),
      .head_slot           (head_slot),
      .head_stop           (head_stop),
      .head_commit         (head_commit),
      .lk_start            (lk_start),
      .lk_dest             (lk_dest),
      .hb_start            (hb_start),
      .queued_rows         (queued_rows)
  );

  // ALARMS
  htm_sched_timer u_bnd_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .timebase_ns  (timebase_ns),
      .tmr_target   (bnd_target),
      .tmr_target_ok(bnd_target_ok),
      .tmr_fire     (bnd_fire),
      .tmr_late     (bnd_late)
  );

  htm_sched_alarm u_lock_alarm (
      .clk         (clk),
      .rst_n       (rst_n),
      .timebase_ns (timebase_ns),
      .alm_base    (lk_start),
      .alm_lead    (lock_lead_q),
      .alm_base_ok (sch_active && lk_present && !lk_fire_q),
      .alm_base_new(lk_apply || fe_kill || (sch_pop && (lk_offset == {AQ_PTR_W{1'b0}}))),
      .alm_fire    (lk_fire)
  );

  htm_sched_alarm u_hb_alarm (
      .clk         (clk),
      .rst_n       (rst_n),
      .timebase_ns (timebase_ns),
      .alm_base    (hb_start),
      .alm_lead    (hb_lead_q),
      .alm_base_ok (sch_active && hb_present && !hb_fire_q),
      .alm_base_new(hb_fire_q || fe_kill || (sch_pop && (hb_offset == {AQ_PTR_W{1'b0}}))),
      .alm_fire    (hb_fire)
  );

  htm_sched_alarm u_presel_alarm (
      .clk         (clk),
      .rst_n       (rst_n),
      .timebase_ns (timebase_ns),
      .alm_base    (head_start),
      .alm_lead    (presel_lead_q),
      .alm_base_ok (sch_running_q && head_present && !presel_done_q),
      .alm_base_new(sch_pop || head_kill),
      .alm_fire    (presel_fire)
  );

  // LEADS
  // The commit lead is the larger of the preselection lead and the handback lead. The decision
  // alarm uses it less one, so that it fires one ns after a write that is exactly one lead
  // before the boundary, and that write still counts.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presel_lead_q <= MIN_LEAD_NS[ALARM_W-1:0];
      hb_lead_q <= HB_MARGIN_NS[ALARM_W-1:0];
      lock_lead_q <= MIN_LOCK_NS[ALARM_W-1:0] - 1'b1;
    end else begin
      presel_lead_q <= (csr_preselect_ns < MIN_LEAD_NS) ? MIN_LEAD_NS[ALARM_W-1:0] : {1'b0, csr_preselect_ns};
      hb_lead_q <= {1'b0, csr_handback_ns} + HB_MARGIN_NS[ALARM_W-1:0];
      if ((presel_lead_q < MIN_LOCK_NS) && (hb_lead_q < MIN_LOCK_NS)) begin
        lock_lead_q <= MIN_LOCK_NS[ALARM_W-1:0] - 1'b1;
      end else begin
        lock_lead_q <= ((presel_lead_q > hb_lead_q) ? presel_lead_q : hb_lead_q) - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    sch_tb_q <= timebase_ns;
    sch_lead_lo_s1 <= {1'b0, sch_tb_q[HALF_W-1:0]} + START_LEAD_NS;
    sch_lead_hi_s1 <= sch_tb_q[TIME_W-1:HALF_W];
    sch_lead_q <= {sch_lead_hi_s1 + sch_lead_lo_s1[HALF_W], sch_lead_lo_s1[HALF_W-1:0]};
  end

  // ALARM EVENTS
  // Fires are registered and acted on in the next cycle, with the pending bits of the fire cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_fire_q <= 1'b0;
      lk_bits_q <= {NUM_COMMITS{1'b0}};
      hb_fire_q <= 1'b0;
      presel_done_q <= 1'b0;
    end else begin
      lk_fire_q <= lk_fire;
      lk_bits_q <= sch_running_q ? sch_pending : {NUM_COMMITS{1'b0}};
      hb_fire_q <= hb_fire;
      if (sch_pop || head_kill || !sch_running_q) begin
        presel_done_q <= 1'b0;
      end else if (presel_fire) begin
        presel_done_q <= 1'b1;
      end
    end
  end

  // SLOT AND COMMIT CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_running_q <= 1'b0;
      sch_wait_q <= 1'b0;
      sch_slot_q <= {SLOT_W{1'b0}};
      sch_end_q <= {TIME_W{1'b0}};
      sch_start_q <= {TIME_W{1'b0}};
      sch_reload_q <= 1'b0;
      sch_cur_rows_q <= {NUM_DESTS{1'b0}};
      sch_locked_q <= {NUM_COMMITS{1'b0}};
      sch_done_d1_q <= {NUM_COMMITS{1'b0}};
      sch_done_d2_q <= {NUM_COMMITS{1'b0}};
      sched_commit_done <= {NUM_COMMITS{1'b0}};
      sched_thr_load <= 1'b0;
      sched_ev_commit <= 1'b0;
      sched_ev_dup_row <= {P{1'b0}};
      sched_drn_boundary <= 1'b0;
      sched_drn_cur_valid <= {P{1'b0}};
      sched_drn_cur_row <= {P * ROW_W{1'b0}};
      sched_drn_cur_end <= {TIME_W{1'b0}};
      sched_drn_cur_deadline <= {TIME_W{1'b0}};
    end else begin
      sch_reload_q <= bnd_fire;
      sch_done_d1_q <= sched_commit_done;
      sch_done_d2_q <= sch_done_d1_q;
      sched_commit_done <= sch_now_bits;
      sched_thr_load <= sch_now_bits[COMMIT_THR];
      sched_ev_commit <= |sch_now_bits;
      sched_ev_dup_row <= {P{1'b0}};
      sched_drn_boundary <= 1'b0;

      if (sch_enter_wait) begin
        sch_wait_q <= 1'b1;
        sch_start_q <= csr_epoch_shadow;
        sch_locked_q[COMMIT_SCHED] <= 1'b1;
      end

      if (sch_restart) begin
        sch_start_q <= sch_lead_q;
      end

      if (lk_apply) begin
        sch_locked_q <= sch_locked_q | lk_bits_q;
      end

      if (sch_pop) begin
        sch_wait_q <= 1'b0;
        sch_running_q <= !pop_stop;
        sch_slot_q <= head_slot;
        sch_end_q <= head_end;
        sch_cur_rows_q <= head_rows;
        sch_locked_q <= (sch_locked_q | (lk_apply ? lk_bits_q : {NUM_COMMITS{1'b0}})) & ~pop_bits;
        sched_commit_done <= pop_bits | sch_now_bits;
        sched_thr_load <= pop_bits[COMMIT_THR] || sch_now_bits[COMMIT_THR];
        sched_ev_commit <= |(pop_bits | sch_now_bits);
        sched_drn_boundary <= 1'b1;
        sched_drn_cur_valid <= head_valid;
        sched_drn_cur_row <= head_row;
        sched_drn_cur_end <= head_end;
        sched_drn_cur_deadline <= head_deadline;
        sched_ev_dup_row <= head_dup;
      end
    end
  end

  // TABLE LOADS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_num_slots_q <= {NSLOT_W{1'b0}};
      act_epoch_q <= {TIME_W{1'b0}};
      act_guard_q <= 32'd100;
      for (v = 0; v < NUM_DESTS; v = v + 1) begin
        act_remap_q[v*ROW_W+:ROW_W] <= v[ROW_W-1:0];
      end
    end else begin
      if (sch_now_bits[COMMIT_SCHED] || pop_flip) begin
        act_num_slots_q <= csr_num_slots_shadow;
        act_guard_q <= csr_guard_shadow;
      end
      if (sch_now_bits[COMMIT_SCHED]) begin
        act_epoch_q <= csr_epoch_shadow;
      end
      if (pop_flip) begin
        act_epoch_q <= sch_wait_q ? sch_start_q : head_start;
      end
      if (sch_now_bits[COMMIT_REMAP] || (sch_pop && pop_bits[COMMIT_REMAP])) begin
        act_remap_q <= csr_remap_shadow;
      end
    end
  end

  // NEXT SLOT
  // The locked flag waits a cycle after the head entry arrives so that the registered
  // copy below is current.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_drn_next_locked <= 1'b0;
    end else begin
      sched_drn_next_locked <= head_decided && head_seen && !sch_pop && !head_kill &&
          (sch_wait_q || presel_done_q);
    end
  end

  always @(posedge clk) begin
    sched_drn_next_valid <= (head_present && !sch_pop && !head_kill) ? head_valid : {P{1'b0}};
    sched_drn_next_row <= head_row;
    sched_drn_next_start <= head_start;
    sched_drn_next_deadline <= head_deadline;
  end

  // HANDBACK ROWS
  htm_sched_hb #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_hb (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_remap_shadow (csr_remap_shadow),
      .csr_epoch_shadow (csr_epoch_shadow),
      .act_remap        (act_remap_q),
      .shadow_slot0     (shadow_slot0),
      .sch_tb           (sch_tb_q),
      .sch_hb_lead      (hb_lead_q),
      .sch_running      (sch_running_q),
      .sch_active       (sch_active),
      .sch_wait         (sch_wait_q),
      .sch_enter_wait   (sch_enter_wait),
      .sch_start_time   (sch_start_q),
      .sch_pop          (sch_pop),
      .sch_cur_rows     (sch_cur_rows_q),
      .table_pending    (sch_pending[COMMIT_SCHED] || sch_pending[COMMIT_REMAP]),
      .lk_flush         (lk_flush),
      .aq_head          (aq_head),
      .lk_ptr           (lk_ptr),
      .hb_ptr           (hb_ptr),
      .lk_present       (lk_present),
      .lk_offset        (lk_offset),
      .hb_offset        (hb_offset),
      .lk_dest          (lk_dest),
      .queued_rows      (queued_rows),
      .sched_drn_hb_rows(sched_drn_hb_rows)
  );

  // PACKET-PATH HOLD AT A START
  // The handback rows of a schedule started from idle reach the packet path's start permission
  // about five cycles after the COMMIT write, and frames of those rows already selected or in
  // dispatch can land in its list some cycles later. The drain therefore stops every packet-path
  // start during the write and for HOLD_CYCLES after it, until the regular handback holds them.
  reg [HOLD_W-1:0] sch_hold_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_hold_cnt_q <= {HOLD_W{1'b0}};
    end else if (csr_sched_commit && sch_idle) begin
      sch_hold_cnt_q <= HOLD_CYCLES[HOLD_W-1:0];
    end else if (sch_hold_cnt_q != {HOLD_W{1'b0}}) begin
      sch_hold_cnt_q <= sch_hold_cnt_q - 1'b1;
    end
  end

  // OUTPUTS
  assign sched_drn_idle = sch_idle;
  assign sched_drn_start_hold = (sch_hold_cnt_q != {HOLD_W{1'b0}});
  assign sched_act_num_slots = act_num_slots_q;
  assign sched_act_epoch = act_epoch_q;
  assign sched_act_guard = act_guard_q;
  assign sched_act_remap = act_remap_q;
  assign sched_running = sch_running_q;
  assign sched_slot = sch_slot_q;
  assign sched_drn_running = sch_running_q;

endmodule
