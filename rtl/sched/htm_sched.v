// Schedule and remap tables, slot timer, read-ahead of slot entries and commit control.
module htm_sched (
    clk,
    rst_n,
    timebase_ns,
    csr_commit_pending,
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
  localparam QUARTER_W = 16;
  localparam NSLOT_W = 7;
  localparam WORD_W = 32;
  localparam SCH_ADDR_W = 1 + SLOT_W + 5;
  localparam MIN_DURATION_NS = 1024;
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
  localparam [AQ_PTR_W-1:0] AQ_FULL = AHEAD;
  localparam [NSLOT_W-1:0] MAX_SLOTS = NUM_SLOTS;
  localparam [DEST_W:0] DEST_LIMIT = NUM_DESTS[DEST_W:0];

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] timebase_ns;
  input wire [NUM_COMMITS-1:0] csr_commit_pending;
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
  output reg [NUM_DESTS-1:0] sched_drn_hb_rows;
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

  // READ-AHEAD QUEUE
  // Entries from head to tail are the slots after the current one, in order. Those before
  // lk_ptr have their commit decision taken, those before hb_ptr are inside the handback lead.
  reg [TIME_W-1:0] aq_start_q[0:AHEAD-1];
  reg [TIME_W-1:0] aq_end_q[0:AHEAD-1];
  reg [TIME_W-1:0] aq_deadline_q[0:AHEAD-1];
  reg [P-1:0] aq_valid_q[0:AHEAD-1];
  reg [P-1:0] aq_dup_q[0:AHEAD-1];
  reg [P*ROW_W-1:0] aq_row_q[0:AHEAD-1];
  reg [NUM_DESTS-1:0] aq_rows_q[0:AHEAD-1];
  reg [ENTRIES_W-1:0] aq_dest_q[0:AHEAD-1];
  reg [SLOT_W-1:0] aq_slot_q[0:AHEAD-1];
  reg aq_stop_q[0:AHEAD-1];
  reg [NUM_COMMITS-1:0] aq_commit_q[0:AHEAD-1];
  reg [AQ_PTR_W-1:0] aq_head_q;
  reg [AQ_PTR_W-1:0] aq_tail_q;
  reg [AQ_PTR_W-1:0] lk_ptr_q;
  reg [AQ_PTR_W-1:0] hb_ptr_q;
  reg head_seen_q;

  // FETCH
  reg fe_stopped_q;  // a stop entry is queued, nothing follows it
  reg [TIME_W-1:0] fe_base_q;
  reg [SLOT_W-1:0] fe_slot_q;
  reg fe_half_q;
  reg fe_new_sched_q;  // use the shadow slot count and guard
  reg fe_remap_new_q;  // use the remap shadow
  reg [NUM_COMMITS-1:0] fe_commit_q;
  reg fe_stop_q;
  reg fe_req_q;
  reg fe_v_s1;
  reg fe_v_s2;
  reg fe_v_s3;
  reg fe_v_s4;
  reg fe_v_s5;

  // FETCH PIPELINE
  reg [TIME_W-1:0] fe_base_s1;
  reg [SLOT_W-1:0] fe_slot_s1;
  reg [NSLOT_W-1:0] fe_num_s1;
  reg [NS_W-1:0] fe_guard_s1;
  reg fe_remap_new_s1;
  reg [NUM_COMMITS-1:0] fe_commit_s1;
  reg fe_stop_s1;
  reg [SLOT_ENTRY_W-1:0] fe_entry_s2;
  reg [TIME_W-1:0] fe_base_s2;
  reg [SLOT_W-1:0] fe_slot_s2;
  reg [NSLOT_W-1:0] fe_num_s2;
  reg [NS_W-1:0] fe_guard_s2;
  reg fe_remap_new_s2;
  reg [NUM_COMMITS-1:0] fe_commit_s2;
  reg fe_stop_s2;
  reg [P-1:0] fe_valid_s3;
  reg [P*ROW_W-1:0] fe_row_s3;
  reg [QUARTER_W:0] fe_end_a_s3;  // end, bits 15:0 and carry
  reg [TIME_W-1:QUARTER_W] fe_base_s3;
  reg [QUARTER_W-1:0] fe_duration_hi_s3;
  reg [NS_W-1:0] fe_guard_s3;
  reg [SLOT_W-1:0] fe_next_slot_s3;
  reg [P-1:0] fe_valid_s4;
  reg [P-1:0] fe_dup_s4;
  reg [P*ROW_W-1:0] fe_row_s4;
  reg [QUARTER_W-1:0] fe_end_a_s4;
  reg [QUARTER_W:0] fe_end_b_s4;  // end, bits 31:16 and carry
  reg [HALF_W-1:0] fe_base_hi_s4;
  reg [QUARTER_W:0] fe_dl_a_s4;  // deadline, bits 15:0 and borrow
  reg [QUARTER_W-1:0] fe_guard_hi_s4;
  reg [NUM_DESTS-1:0] fe_rows_s5;
  reg [P-1:0] fe_valid_s5;
  reg [P-1:0] fe_dup_s5;
  reg [P*ROW_W-1:0] fe_row_s5;
  reg [TIME_W-1:0] fe_end_s5;
  reg [QUARTER_W-1:0] fe_dl_a_s5;
  reg [QUARTER_W:0] fe_dl_b_s5;  // deadline, bits 31:16 and borrow
  reg [TIME_W-1:0] fe_start_s3;
  reg [TIME_W-1:0] fe_start_s4;
  reg [TIME_W-1:0] fe_start_s5;
  reg [ENTRIES_W-1:0] fe_dest_s3;
  reg [ENTRIES_W-1:0] fe_dest_s4;
  reg [ENTRIES_W-1:0] fe_dest_s5;
  reg [SLOT_W-1:0] fe_slot_s3;
  reg [SLOT_W-1:0] fe_slot_s4;
  reg [SLOT_W-1:0] fe_slot_s5;
  reg [SLOT_W-1:0] fe_next_slot_s4;
  reg [SLOT_W-1:0] fe_next_slot_s5;
  reg [NUM_COMMITS-1:0] fe_commit_s3;
  reg [NUM_COMMITS-1:0] fe_commit_s4;
  reg [NUM_COMMITS-1:0] fe_commit_s5;
  reg fe_stop_s3;
  reg fe_stop_s4;
  reg fe_stop_s5;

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

  // HANDBACK CANDIDATES
  reg cand_active_q;
  reg [AQ_PTR_W-1:0] cand_ptr_q;
  reg [P*ROW_W-1:0] cand_row_sh_s1;
  reg [P*ROW_W-1:0] cand_row_act_s1;
  reg [P*ROW_W-1:0] cand_row_lk_s1;
  reg [P-1:0] cand_valid_e0_s1;
  reg [P-1:0] cand_valid_lk_s1;
  reg [NUM_DESTS-1:0] cand_rows_q;

  integer u;
  integer v;
  integer k;

  // PENDING COMMITS
  // A commit stays pending in the registers for up to two cycles after its done pulse.
  wire [NUM_COMMITS-1:0] sch_pending = csr_commit_pending & ~sched_commit_done & ~sch_done_d1_q &
      ~sch_done_d2_q & ~sch_locked_q;
  wire sch_idle = !sch_running_q && !sch_wait_q;
  wire sch_active = sch_running_q || sch_wait_q;

  // QUEUE POSITIONS
  wire [AQ_IDX_W-1:0] head_idx = aq_head_q[AQ_IDX_W-1:0];
  wire [AQ_IDX_W-1:0] lk_idx = lk_ptr_q[AQ_IDX_W-1:0];
  wire [AQ_IDX_W-1:0] hb_idx = hb_ptr_q[AQ_IDX_W-1:0];
  wire [AQ_IDX_W-1:0] tail_idx = aq_tail_q[AQ_IDX_W-1:0];
  wire [AQ_PTR_W-1:0] aq_count = aq_tail_q - aq_head_q;
  wire [AQ_PTR_W-1:0] lk_offset = lk_ptr_q - aq_head_q;
  wire [AQ_PTR_W-1:0] hb_offset = hb_ptr_q - aq_head_q;
  wire head_present = (aq_count != {AQ_PTR_W{1'b0}});
  wire head_decided = head_present && (lk_offset != {AQ_PTR_W{1'b0}});
  wire lk_present = (lk_offset < aq_count);
  wire hb_present = (hb_offset < aq_count);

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
  wire [NUM_COMMITS-1:0] pop_bits = aq_commit_q[head_idx];
  wire pop_stop = sch_boundary && aq_stop_q[head_idx];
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
  wire fe_grant;
  wire [SLOT_ENTRY_W-1:0] fe_entry;
  wire [SLOT_ENTRY_W-1:0] shadow_slot0;
  wire fe_copy_wait = sched_csr_busy && (fe_half_q != tbl_active);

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
      .tbl_fetch_rd    (fe_req_q && !fe_copy_wait),
      .tbl_fetch_half  (fe_half_q),
      .tbl_fetch_slot  (fe_slot_q),
      .tbl_fetch_grant (fe_grant),
      .tbl_fetch_entry (fe_entry),
      .tbl_shadow_slot0(shadow_slot0)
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
      .alm_base    (aq_start_q[lk_idx]),
      .alm_lead    (lock_lead_q),
      .alm_base_ok (sch_active && lk_present && !lk_fire_q),
      .alm_base_new(lk_apply || fe_kill || (sch_pop && (lk_offset == {AQ_PTR_W{1'b0}}))),
      .alm_fire    (lk_fire)
  );

  htm_sched_alarm u_hb_alarm (
      .clk         (clk),
      .rst_n       (rst_n),
      .timebase_ns (timebase_ns),
      .alm_base    (aq_start_q[hb_idx]),
      .alm_lead    (hb_lead_q),
      .alm_base_ok (sch_active && hb_present && !hb_fire_q),
      .alm_base_new(hb_fire_q || fe_kill || (sch_pop && (hb_offset == {AQ_PTR_W{1'b0}}))),
      .alm_fire    (hb_fire)
  );

  htm_sched_alarm u_presel_alarm (
      .clk         (clk),
      .rst_n       (rst_n),
      .timebase_ns (timebase_ns),
      .alm_base    (aq_start_q[head_idx]),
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

  // FETCH PIPELINE, STAGE 1: RAM READ
  wire fe_push = fe_v_s5 && !fe_kill;
  wire fe_idle = !fe_req_q && !fe_v_s1 && !fe_v_s2 && !fe_v_s3 && !fe_v_s4 && !fe_v_s5;
  wire fe_start = sch_active && !fe_stopped_q && fe_idle && (aq_count < AQ_FULL) && !fe_kill;

  // Loaded in every cycle rather than on the grant, which follows the late register request.
  // Stage 2 takes stage 1 in every cycle, so only the value after the grant is ever used.
  always @(posedge clk) begin
    fe_base_s1 <= fe_base_q;
    fe_slot_s1 <= fe_slot_q;
    fe_num_s1 <= fe_new_sched_q ? csr_num_slots_shadow : act_num_slots_q;
    fe_guard_s1 <= fe_new_sched_q ? csr_guard_shadow : act_guard_q;
    fe_remap_new_s1 <= fe_remap_new_q;
    fe_commit_s1 <= fe_commit_q;
    fe_stop_s1 <= fe_stop_q;
  end

  // STAGE 2: ENTRY
  always @(posedge clk) begin
    fe_entry_s2 <= fe_entry;
    fe_base_s2 <= fe_base_s1;
    fe_slot_s2 <= fe_slot_s1;
    fe_num_s2 <= (fe_num_s1 > MAX_SLOTS) ? MAX_SLOTS : fe_num_s1;
    fe_guard_s2 <= fe_guard_s1;
    fe_remap_new_s2 <= fe_remap_new_s1;
    fe_commit_s2 <= fe_commit_s1;
    fe_stop_s2 <= fe_stop_s1;
  end

  // STAGE 3: REMAP AND END, LOW QUARTER
  always @(posedge clk) begin : fe_stage3
    reg [NS_W-1:0] duration;
    reg [SCHED_ENTRY_W-1:0] entry;
    reg [DEST_W-1:0] dest;
    reg [NSLOT_W-1:0] slot_inc;
    duration = fe_entry_s2[NS_W-1:0];
    if (duration < MIN_DURATION_NS) begin
      duration = MIN_DURATION_NS;
    end
    fe_end_a_s3 <= {1'b0, fe_base_s2[QUARTER_W-1:0]} + {1'b0, duration[QUARTER_W-1:0]};
    fe_base_s3 <= fe_base_s2[TIME_W-1:QUARTER_W];
    fe_start_s3 <= fe_base_s2;
    fe_duration_hi_s3 <= duration[NS_W-1:QUARTER_W];
    fe_guard_s3 <= fe_guard_s2;
    fe_dest_s3 <= fe_entry_s2[NS_W+:ENTRIES_W];
    fe_slot_s3 <= fe_slot_s2;
    fe_commit_s3 <= fe_commit_s2;
    fe_stop_s3 <= fe_stop_s2;
    slot_inc = {1'b0, fe_slot_s2} + 1'b1;
    fe_next_slot_s3 <= (slot_inc >= fe_num_s2) ? {SLOT_W{1'b0}} : slot_inc[SLOT_W-1:0];
    for (u = 0; u < P; u = u + 1) begin
      entry = fe_entry_s2[NS_W+u*SCHED_ENTRY_W+:SCHED_ENTRY_W];
      dest  = entry[DEST_W-1:0];
      fe_valid_s3[u] <= entry[DEST_W] && !fe_stop_s2 && ({1'b0, dest} < DEST_LIMIT);
      fe_row_s3[u*ROW_W+:ROW_W] <= fe_remap_new_s2 ? csr_remap_shadow[dest[ROW_W-1:0]*ROW_W+:ROW_W] :
          act_remap_q[dest[ROW_W-1:0]*ROW_W+:ROW_W];
    end
  end

  // STAGE 4: DUPLICATE ROWS, END AND DEADLINE, NEXT QUARTER
  // The lowest uplink keeps a row that several valid entries resolve to.
  always @(posedge clk) begin : fe_stage4
    reg dup;
    fe_end_a_s4 <= fe_end_a_s3[QUARTER_W-1:0];
    fe_end_b_s4 <= {1'b0, fe_base_s3[HALF_W-1:QUARTER_W]} + {1'b0, fe_duration_hi_s3} +
        {{QUARTER_W{1'b0}}, fe_end_a_s3[QUARTER_W]};
    fe_base_hi_s4 <= fe_base_s3[TIME_W-1:HALF_W];
    fe_start_s4 <= fe_start_s3;
    fe_dl_a_s4 <= {1'b0, fe_end_a_s3[QUARTER_W-1:0]} - {1'b0, fe_guard_s3[QUARTER_W-1:0]};
    fe_guard_hi_s4 <= fe_guard_s3[NS_W-1:QUARTER_W];
    fe_row_s4 <= fe_row_s3;
    fe_dest_s4 <= fe_dest_s3;
    fe_slot_s4 <= fe_slot_s3;
    fe_next_slot_s4 <= fe_next_slot_s3;
    fe_commit_s4 <= fe_commit_s3;
    fe_stop_s4 <= fe_stop_s3;
    for (u = 0; u < P; u = u + 1) begin
      dup = 1'b0;
      for (v = 0; v < u; v = v + 1) begin
        if (fe_valid_s3[v] && (fe_row_s3[v*ROW_W+:ROW_W] == fe_row_s3[u*ROW_W+:ROW_W])) begin
          dup = 1'b1;
        end
      end
      fe_valid_s4[u] <= fe_valid_s3[u] && !dup;
      fe_dup_s4[u]   <= fe_valid_s3[u] && dup;
    end
  end

  // STAGE 5: HIGH HALVES AND ROW MASK
  always @(posedge clk) begin
    fe_end_s5 <= {fe_base_hi_s4 + fe_end_b_s4[QUARTER_W], fe_end_b_s4[QUARTER_W-1:0], fe_end_a_s4};
    fe_start_s5 <= fe_start_s4;
    fe_dl_a_s5 <= fe_dl_a_s4[QUARTER_W-1:0];
    fe_dl_b_s5 <= {1'b0, fe_end_b_s4[QUARTER_W-1:0]} - {1'b0, fe_guard_hi_s4} -
        {{QUARTER_W{1'b0}}, fe_dl_a_s4[QUARTER_W]};
    fe_valid_s5 <= fe_valid_s4;
    fe_dup_s5 <= fe_dup_s4;
    fe_row_s5 <= fe_row_s4;
    fe_dest_s5 <= fe_dest_s4;
    fe_slot_s5 <= fe_slot_s4;
    fe_next_slot_s5 <= fe_next_slot_s4;
    fe_commit_s5 <= fe_commit_s4;
    fe_stop_s5 <= fe_stop_s4;
    fe_rows_s5 <= {NUM_DESTS{1'b0}};
    for (u = 0; u < P; u = u + 1) begin
      if (fe_valid_s4[u]) begin
        fe_rows_s5[fe_row_s4[u*ROW_W+:ROW_W]] <= 1'b1;
      end
    end
  end

  wire [TIME_W-1:0] fe_deadline_s5 = {
    fe_end_s5[TIME_W-1:HALF_W] - fe_dl_b_s5[QUARTER_W], fe_dl_b_s5[QUARTER_W-1:0], fe_dl_a_s5
  };

  // FETCH CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_req_q <= 1'b0;
      fe_v_s1  <= 1'b0;
      fe_v_s2  <= 1'b0;
      fe_v_s3  <= 1'b0;
      fe_v_s4  <= 1'b0;
      fe_v_s5  <= 1'b0;
    end else if (fe_kill) begin
      fe_req_q <= 1'b0;
      fe_v_s1  <= 1'b0;
      fe_v_s2  <= 1'b0;
      fe_v_s3  <= 1'b0;
      fe_v_s4  <= 1'b0;
      fe_v_s5  <= 1'b0;
    end else begin
      fe_req_q <= fe_start || (fe_req_q && !fe_grant);
      fe_v_s1  <= fe_grant;
      fe_v_s2  <= fe_v_s1;
      fe_v_s3  <= fe_v_s2;
      fe_v_s4  <= fe_v_s3;
      fe_v_s5  <= fe_v_s4;
    end
  end

  // The registers of the next fetch. A flush restarts them at the decided entry.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_stopped_q <= 1'b0;
      fe_base_q <= {TIME_W{1'b0}};
      fe_slot_q <= {SLOT_W{1'b0}};
      fe_half_q <= 1'b0;
      fe_new_sched_q <= 1'b0;
      fe_remap_new_q <= 1'b0;
      fe_commit_q <= {NUM_COMMITS{1'b0}};
      fe_stop_q <= 1'b0;
    end else begin
      if (fe_push) begin
        fe_base_q <= fe_end_s5;
        fe_slot_q <= fe_next_slot_s5;
        fe_commit_q <= {NUM_COMMITS{1'b0}};
        fe_stop_q <= 1'b0;
        fe_stopped_q <= fe_stop_s5;
      end

      // applied commits, the active tables now hold what the shadows held
      if (pop_flip) begin
        fe_new_sched_q <= 1'b0;
      end
      if (sch_pop && pop_bits[COMMIT_REMAP]) begin
        fe_remap_new_q <= 1'b0;
      end

      if (sch_enter_wait) begin
        fe_stopped_q <= 1'b0;
        fe_base_q <= csr_epoch_shadow;
        fe_slot_q <= {SLOT_W{1'b0}};
        fe_half_q <= !tbl_active;
        fe_new_sched_q <= 1'b1;
        fe_commit_q <= 3'b001;
        fe_stop_q <= 1'b0;
      end else if (wait_refill) begin
        fe_base_q   <= sch_restart ? sch_lead_q : sch_start_q;
        fe_slot_q   <= {SLOT_W{1'b0}};
        fe_commit_q <= 3'b001;
      end else if (lk_flush) begin
        fe_stopped_q <= 1'b0;
        fe_base_q <= aq_start_q[lk_idx];
        fe_commit_q <= lk_bits_q;
        if (lk_bits_q[COMMIT_SCHED]) begin
          fe_slot_q <= {SLOT_W{1'b0}};
          fe_half_q <= !tbl_active;
          fe_new_sched_q <= 1'b1;
          fe_stop_q <= (csr_num_slots_shadow == {NSLOT_W{1'b0}});
        end else begin
          fe_slot_q <= aq_slot_q[lk_idx];
        end
        if (lk_bits_q[COMMIT_REMAP]) begin
          fe_remap_new_q <= 1'b1;
        end
      end
      if (sch_now_bits[COMMIT_SCHED]) begin
        fe_half_q <= !tbl_active;
      end
    end
  end

  // QUEUE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < AHEAD; k = k + 1) begin
        aq_start_q[k] <= {TIME_W{1'b0}};
        aq_end_q[k] <= {TIME_W{1'b0}};
        aq_deadline_q[k] <= {TIME_W{1'b0}};
        aq_valid_q[k] <= {P{1'b0}};
        aq_dup_q[k] <= {P{1'b0}};
        aq_row_q[k] <= {P * ROW_W{1'b0}};
        aq_rows_q[k] <= {NUM_DESTS{1'b0}};
        aq_dest_q[k] <= {ENTRIES_W{1'b0}};
        aq_slot_q[k] <= {SLOT_W{1'b0}};
        aq_stop_q[k] <= 1'b0;
        aq_commit_q[k] <= {NUM_COMMITS{1'b0}};
      end
    end else begin
      if (fe_push) begin
        aq_start_q[tail_idx] <= fe_start_s5;
        aq_end_q[tail_idx] <= fe_end_s5;
        aq_deadline_q[tail_idx] <= fe_deadline_s5;
        aq_valid_q[tail_idx] <= fe_valid_s5;
        aq_dup_q[tail_idx] <= fe_dup_s5;
        aq_row_q[tail_idx] <= fe_row_s5;
        aq_rows_q[tail_idx] <= fe_rows_s5;
        aq_dest_q[tail_idx] <= fe_dest_s5;
        aq_slot_q[tail_idx] <= fe_slot_s5;
        aq_stop_q[tail_idx] <= fe_stop_s5;
        aq_commit_q[tail_idx] <= fe_commit_s5;
      end
      if (lk_apply && !lk_flush) begin
        aq_commit_q[lk_idx] <= lk_bits_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aq_head_q <= {AQ_PTR_W{1'b0}};
      aq_tail_q <= {AQ_PTR_W{1'b0}};
      lk_ptr_q <= {AQ_PTR_W{1'b0}};
      hb_ptr_q <= {AQ_PTR_W{1'b0}};
      head_seen_q <= 1'b0;
    end else begin
      head_seen_q <= head_present && !sch_pop && !head_kill;
      if (sch_enter_wait || wait_refill || pop_stop) begin
        aq_head_q <= aq_tail_q;
        lk_ptr_q  <= aq_tail_q;
        hb_ptr_q  <= aq_tail_q;
      end else begin
        if (sch_pop) begin
          aq_head_q <= aq_head_q + 1'b1;
        end
        if (fe_push) begin
          aq_tail_q <= aq_tail_q + 1'b1;
        end
        if (lk_flush) begin
          aq_tail_q <= lk_ptr_q;
        end

        // Slot 0 of a starting schedule is decided when it is queued.
        if (sch_wait_q && (lk_offset == {AQ_PTR_W{1'b0}}) && fe_push) begin
          lk_ptr_q <= lk_ptr_q + 1'b1;
        end else if (lk_apply) begin
          lk_ptr_q <= lk_ptr_q + 1'b1;
        end else if (sch_pop && (lk_offset == {AQ_PTR_W{1'b0}})) begin
          lk_ptr_q <= aq_head_q + 1'b1;
        end

        if (hb_fire_q && !fe_kill) begin
          hb_ptr_q <= hb_ptr_q + 1'b1;
        end else if (lk_flush && (hb_offset > lk_offset)) begin
          hb_ptr_q <= lk_ptr_q;
        end else if (sch_pop && (hb_offset == {AQ_PTR_W{1'b0}})) begin
          hb_ptr_q <= aq_head_q + 1'b1;
        end
      end
    end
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
        sch_slot_q <= aq_slot_q[head_idx];
        sch_end_q <= aq_end_q[head_idx];
        sch_cur_rows_q <= aq_rows_q[head_idx];
        sch_locked_q <= (sch_locked_q | (lk_apply ? lk_bits_q : {NUM_COMMITS{1'b0}})) & ~pop_bits;
        sched_commit_done <= pop_bits | sch_now_bits;
        sched_thr_load <= pop_bits[COMMIT_THR] || sch_now_bits[COMMIT_THR];
        sched_ev_commit <= |(pop_bits | sch_now_bits);
        sched_drn_boundary <= 1'b1;
        sched_drn_cur_valid <= aq_valid_q[head_idx];
        sched_drn_cur_row <= aq_row_q[head_idx];
        sched_drn_cur_end <= aq_end_q[head_idx];
        sched_drn_cur_deadline <= aq_deadline_q[head_idx];
        sched_ev_dup_row <= aq_dup_q[head_idx];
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
        act_epoch_q <= sch_wait_q ? sch_start_q : aq_start_q[head_idx];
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
      sched_drn_next_locked <= head_decided && head_seen_q && !sch_pop && !head_kill &&
          (sch_wait_q || presel_done_q);
    end
  end

  always @(posedge clk) begin
    sched_drn_next_valid <= (head_present && !sch_pop && !head_kill) ? aq_valid_q[head_idx] : {P{1'b0}};
    sched_drn_next_row <= aq_row_q[head_idx];
    sched_drn_next_start <= aq_start_q[head_idx];
    sched_drn_next_deadline <= aq_deadline_q[head_idx];
  end

  // HANDBACK ROWS
  // A commit decided inside the handback lead replaces queued slots. Until the new first slot
  // is inside the lead again, the rows it may serve come from the shadow slot 0 and from the
  // decided entry under the remap shadow, both kept ready in flops.
  always @(posedge clk) begin : cand_stage1
    reg [DEST_W-1:0] dest;
    reg [ENTRIES_W-1:0] lk_entries;
    lk_entries = aq_dest_q[lk_idx];
    for (u = 0; u < P; u = u + 1) begin
      dest = shadow_slot0[NS_W+u*SCHED_ENTRY_W+:DEST_W];
      cand_valid_e0_s1[u] <= shadow_slot0[NS_W+u*SCHED_ENTRY_W+DEST_W] && ({1'b0, dest} < DEST_LIMIT);
      cand_row_sh_s1[u*ROW_W+:ROW_W] <= csr_remap_shadow[dest[ROW_W-1:0]*ROW_W+:ROW_W];
      cand_row_act_s1[u*ROW_W+:ROW_W] <= act_remap_q[dest[ROW_W-1:0]*ROW_W+:ROW_W];
      dest = lk_entries[u*SCHED_ENTRY_W+:DEST_W];
      cand_valid_lk_s1[u] <= lk_present && lk_entries[u*SCHED_ENTRY_W+DEST_W] && ({1'b0, dest} < DEST_LIMIT);
      cand_row_lk_s1[u*ROW_W+:ROW_W] <= csr_remap_shadow[dest[ROW_W-1:0]*ROW_W+:ROW_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_rows_q <= {NUM_DESTS{1'b0}};
      cand_active_q <= 1'b0;
      cand_ptr_q <= {AQ_PTR_W{1'b0}};
    end else begin
      if (!cand_active_q) begin
        cand_rows_q <= {NUM_DESTS{1'b0}};
        for (u = 0; u < P; u = u + 1) begin
          if (cand_valid_e0_s1[u]) begin
            cand_rows_q[cand_row_sh_s1[u*ROW_W+:ROW_W]]  <= 1'b1;
            cand_rows_q[cand_row_act_s1[u*ROW_W+:ROW_W]] <= 1'b1;
          end
          if (cand_valid_lk_s1[u]) begin
            cand_rows_q[cand_row_lk_s1[u*ROW_W+:ROW_W]] <= 1'b1;
          end
        end
      end
      if (lk_flush) begin
        cand_active_q <= 1'b1;
        cand_ptr_q <= lk_ptr_q;
      end else if (!sch_active || (hb_ptr_q - cand_ptr_q) == 3'd1 || (sch_pop && (cand_ptr_q == aq_head_q))) begin
        cand_active_q <= 1'b0;
      end
    end
  end

  // The decision comes a nanosecond after the handback point when the two leads are equal.
  wire cand_early = sch_running_q && (hb_offset > lk_offset) &&
      (sch_pending[COMMIT_SCHED] || sch_pending[COMMIT_REMAP]);

  reg [NUM_DESTS-1:0] hb_queued;

  always @(*) begin
    hb_queued = {NUM_DESTS{1'b0}};
    for (k = 0; k < AHEAD; k = k + 1) begin
      if (k[AQ_PTR_W-1:0] < hb_offset) begin
        hb_queued = hb_queued | aq_rows_q[aq_head_q[AQ_IDX_W-1:0]+k[AQ_IDX_W-1:0]];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_drn_hb_rows <= {NUM_DESTS{1'b0}};
    end else begin
      sched_drn_hb_rows <= (sch_running_q ? sch_cur_rows_q : {NUM_DESTS{1'b0}}) |
          (sch_active ? hb_queued : {NUM_DESTS{1'b0}}) |
          ((cand_active_q || cand_early) ? cand_rows_q : {NUM_DESTS{1'b0}});
    end
  end

  // OUTPUTS
  assign sched_act_num_slots = act_num_slots_q;
  assign sched_act_epoch = act_epoch_q;
  assign sched_act_guard = act_guard_q;
  assign sched_act_remap = act_remap_q;
  assign sched_running = sch_running_q;
  assign sched_slot = sch_slot_q;
  assign sched_drn_running = sch_running_q;

endmodule
