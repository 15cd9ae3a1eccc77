// Active schedule and remap tables, slot timer and commit control.
module htm_sched (
    clk,
    rst_n,
    timebase_ns,
    csr_commit_pending,
    sched_commit_done,
    csr_sched_shadow,
    csr_num_slots_shadow,
    csr_epoch_shadow,
    csr_guard_shadow,
    csr_remap_shadow,
    csr_preselect_ns,
    sched_act_sched,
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

  localparam COMMIT_SCHED = 0;
  localparam COMMIT_REMAP = 1;
  localparam COMMIT_THR = 2;
  localparam NUM_COMMITS = 3;
  localparam HALF_W = 32;
  localparam QUARTER_W = 16;
  localparam NSLOT_W = 7;
  localparam MIN_DURATION_NS = 1024;
  localparam MIN_LEAD_NS = 32;  // smallest commit lead, covers the next-slot pipeline
  localparam START_LEAD_NS = 96;  // slot 0 start when EPOCH has already passed
  localparam NX_SETTLE = 6;
  localparam SETTLE_W = 3;
  localparam LEAD_W = 16;
  localparam TABLE_W = NUM_SLOTS * SLOT_ENTRY_W;
  localparam REMAP_W = NUM_DESTS * ROW_W;
  localparam [NSLOT_W-1:0] MAX_SLOTS = NUM_SLOTS;
  localparam [DEST_W:0] DEST_LIMIT = NUM_DESTS[DEST_W:0];

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] timebase_ns;
  input wire [NUM_COMMITS-1:0] csr_commit_pending;
  output reg [NUM_COMMITS-1:0] sched_commit_done;
  input wire [TABLE_W-1:0] csr_sched_shadow;
  input wire [NSLOT_W-1:0] csr_num_slots_shadow;
  input wire [TIME_W-1:0] csr_epoch_shadow;
  input wire [NS_W-1:0] csr_guard_shadow;
  input wire [REMAP_W-1:0] csr_remap_shadow;
  input wire [LEAD_W-1:0] csr_preselect_ns;
  output wire [TABLE_W-1:0] sched_act_sched;
  output wire [NSLOT_W-1:0] sched_act_num_slots;
  output wire [TIME_W-1:0] sched_act_epoch;
  output wire [NS_W-1:0] sched_act_guard;
  output wire [REMAP_W-1:0] sched_act_remap;
  output wire sched_running;
  output wire [SLOT_W-1:0] sched_slot;
  output reg sched_thr_load;
  output wire sched_drn_running;
  output reg sched_drn_boundary;
  output reg [NUM_PORTS-1:0] sched_drn_cur_valid;
  output reg [NUM_PORTS*ROW_W-1:0] sched_drn_cur_row;
  output reg [TIME_W-1:0] sched_drn_cur_end;
  output reg [TIME_W-1:0] sched_drn_cur_deadline;
  output wire sched_drn_next_locked;
  output wire [NUM_PORTS-1:0] sched_drn_next_valid;
  output wire [NUM_PORTS*ROW_W-1:0] sched_drn_next_row;
  output wire [TIME_W-1:0] sched_drn_next_start;
  output wire [TIME_W-1:0] sched_drn_next_deadline;
  output reg sched_ev_commit;
  output reg [NUM_PORTS-1:0] sched_ev_dup_row;

  // ACTIVE TABLES
  reg [TABLE_W-1:0] act_sched_q;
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
  reg sch_lock_q;
  reg [NUM_COMMITS-1:0] sch_lock_bits_q;
  reg [NUM_COMMITS-1:0] sch_done_d1_q;  // applied bits still visible as pending
  reg [NUM_COMMITS-1:0] sch_done_d2_q;

  // NEXT-SLOT PIPELINE
  reg [SETTLE_W-1:0] nx_settle_q;
  reg [SLOT_ENTRY_W-1:0] nx_entry_s1;
  reg [TIME_W-1:0] nx_base_s1;
  reg [NS_W-1:0] nx_guard_s1;
  reg nx_stop_s1;
  reg nx_remap_new_s1;
  reg [NUM_PORTS-1:0] nx_valid_s2;
  reg [NUM_PORTS*ROW_W-1:0] nx_row_s2;
  reg [QUARTER_W:0] nx_end_a_s2;  // end, bits 15:0 and carry
  reg [TIME_W-1:QUARTER_W] nx_base_s2;
  reg [QUARTER_W-1:0] nx_duration_hi_s2;
  reg [NS_W-1:0] nx_guard_s2;
  reg [NUM_PORTS-1:0] nx_valid_s3;
  reg [NUM_PORTS-1:0] nx_dup_s3;
  reg [NUM_PORTS*ROW_W-1:0] nx_row_s3;
  reg [QUARTER_W-1:0] nx_end_a_s3;
  reg [QUARTER_W:0] nx_end_b_s3;  // end, bits 31:16 and carry
  reg [HALF_W-1:0] nx_base_hi_s3;
  reg [QUARTER_W:0] nx_dl_a_s3;  // deadline, bits 15:0 and borrow
  reg [QUARTER_W-1:0] nx_guard_hi_s3;
  reg [NUM_PORTS-1:0] nx_valid_s4;
  reg [NUM_PORTS-1:0] nx_dup_s4;
  reg [NUM_PORTS*ROW_W-1:0] nx_row_s4;
  reg [TIME_W-1:0] nx_end_s4;
  reg [QUARTER_W-1:0] nx_dl_a_s4;
  reg [QUARTER_W:0] nx_dl_b_s4;  // deadline, bits 31:16 and borrow
  reg [NUM_PORTS-1:0] nx_valid_q;
  reg [NUM_PORTS-1:0] nx_dup_q;
  reg [NUM_PORTS*ROW_W-1:0] nx_row_q;
  reg [TIME_W-1:0] nx_end_q;
  reg [TIME_W-1:0] nx_deadline_q;
  reg [TIME_W-1:0] nx_start_q;

  // LOCK AND START TIMES
  reg [TIME_W-1:0] sch_tb_q;
  reg [HALF_W:0] sch_lead_lo_s1;
  reg [HALF_W-1:0] sch_lead_hi_s1;
  reg [TIME_W-1:0] sch_lead_q;  // timebase plus START_LEAD_NS, a few cycles old
  reg [LEAD_W-1:0] lk_lead_q;
  reg [LEAD_W-1:0] lk_lead_m1_q;  // lead less one, the lock fires one ns after the difference
  reg [QUARTER_W:0] lk_a_s1;  // target, bits 15:0 and borrow
  reg [QUARTER_W:0] lk_b_s2;  // target, bits 31:16 and borrow
  reg [QUARTER_W-1:0] lk_a_s2;
  reg [TIME_W-1:0] lk_target_q;
  reg [1:0] lk_settle_q;

  integer u;
  integer v;

  // PENDING COMMITS
  // A commit stays pending in the registers for up to two cycles after its done pulse.
  wire [NUM_COMMITS-1:0] sch_pending = csr_commit_pending & ~sched_commit_done & ~sch_done_d1_q & ~sch_done_d2_q;
  wire nx_ok = (nx_settle_q == NX_SETTLE[SETTLE_W-1:0]);
  wire sch_idle = !sch_running_q && !sch_wait_q;
  wire [NSLOT_W-1:0] sch_num_act = (act_num_slots_q > MAX_SLOTS) ? MAX_SLOTS : act_num_slots_q;
  wire [NSLOT_W-1:0] sch_slot_inc = {1'b0, sch_slot_q} + 1'b1;
  wire [SLOT_W-1:0] sch_slot_next = (sch_slot_inc >= sch_num_act) ? {SLOT_W{1'b0}} : sch_slot_inc[SLOT_W-1:0];

  // NEXT-SLOT SOURCE
  wire nx_new_sched = sch_wait_q || (sch_lock_q && sch_lock_bits_q[COMMIT_SCHED]);
  wire nx_new_remap = sch_lock_q && sch_lock_bits_q[COMMIT_REMAP];
  wire nx_stop = !sch_wait_q && nx_new_sched && (csr_num_slots_shadow == {NSLOT_W{1'b0}});
  wire [SLOT_W-1:0] nx_index = nx_new_sched ? {SLOT_W{1'b0}} : sch_slot_next;
  wire [TIME_W-1:0] nx_base = sch_wait_q ? sch_start_q : sch_end_q;

  // TIMERS
  wire bnd_fire;
  wire bnd_late;
  wire lk_fire;
  // A late lock is taken like any other.
  /* verilator lint_off UNUSEDSIGNAL */
  wire lk_late;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TIME_W-1:0] bnd_target = sch_wait_q ? sch_start_q : sch_end_q;
  wire bnd_target_ok = (sch_running_q || sch_wait_q) && nx_ok && !sch_reload_q;
  wire lk_target_ok = sch_running_q && !sch_lock_q && !sch_reload_q && (lk_settle_q == 2'd3);

  wire sch_start = sch_wait_q && bnd_fire && !bnd_late;
  wire sch_restart = sch_wait_q && bnd_fire && bnd_late;
  wire sch_boundary = sch_running_q && bnd_fire;
  wire sch_lock = lk_fire;
  wire [NUM_COMMITS-1:0] sch_apply = sch_lock_q ? sch_lock_bits_q : {NUM_COMMITS{1'b0}};
  wire [NUM_COMMITS-1:0] sch_now_bits = sch_running_q ? {NUM_COMMITS{1'b0}} :
      (sch_pending & {1'b1, 1'b1, sch_idle && (csr_num_slots_shadow == {NSLOT_W{1'b0}})});
  wire sch_enter_wait = sch_idle && sch_pending[COMMIT_SCHED] && (csr_num_slots_shadow != {NSLOT_W{1'b0}});
  wire nx_restart = bnd_fire || sch_lock || sch_enter_wait || sch_now_bits[COMMIT_REMAP];

  htm_sched_timer u_bnd_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .timebase_ns  (timebase_ns),
      .tmr_target   (bnd_target),
      .tmr_target_ok(bnd_target_ok),
      .tmr_fire     (bnd_fire),
      .tmr_late     (bnd_late)
  );

  htm_sched_timer u_lock_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .timebase_ns  (timebase_ns),
      .tmr_target   (lk_target_q),
      .tmr_target_ok(lk_target_ok),
      .tmr_fire     (lk_fire),
      .tmr_late     (lk_late)
  );

  // LOCK TARGET
  // The decision is taken in the first cycle later than the boundary minus the lead. The lead
  // register is two cycles behind PRESELECT_NS, which only matters for a write racing a lock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_lead_q <= MIN_LEAD_NS[LEAD_W-1:0];
      lk_lead_m1_q <= MIN_LEAD_NS[LEAD_W-1:0] - 1'b1;
    end else begin
      lk_lead_q <= (csr_preselect_ns < MIN_LEAD_NS) ? MIN_LEAD_NS[LEAD_W-1:0] : csr_preselect_ns;
      lk_lead_m1_q <= lk_lead_q - 1'b1;
    end
  end

  always @(posedge clk) begin
    sch_tb_q <= timebase_ns;
    sch_lead_lo_s1 <= {1'b0, sch_tb_q[HALF_W-1:0]} + START_LEAD_NS;
    sch_lead_hi_s1 <= sch_tb_q[TIME_W-1:HALF_W];
    sch_lead_q <= {sch_lead_hi_s1 + sch_lead_lo_s1[HALF_W], sch_lead_lo_s1[HALF_W-1:0]};
    lk_a_s1 <= {1'b0, sch_end_q[QUARTER_W-1:0]} - {1'b0, lk_lead_m1_q};
    lk_a_s2 <= lk_a_s1[QUARTER_W-1:0];
    lk_b_s2 <= {1'b0, sch_end_q[HALF_W-1:QUARTER_W]} - lk_a_s1[QUARTER_W];
    lk_target_q <= {
      sch_end_q[TIME_W-1:HALF_W] - lk_b_s2[QUARTER_W], lk_b_s2[QUARTER_W-1:0], lk_a_s2
    };
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_settle_q <= 2'd0;
    end else if (bnd_fire || sch_reload_q || !sch_running_q) begin
      lk_settle_q <= 2'd0;
    end else if (lk_settle_q != 2'd3) begin
      lk_settle_q <= lk_settle_q + 1'b1;
    end
  end

  // NEXT SLOT, STAGE 1: TABLE ENTRY
  always @(posedge clk) begin
    nx_entry_s1 <= nx_new_sched ? csr_sched_shadow[nx_index*SLOT_ENTRY_W+:SLOT_ENTRY_W] :
        act_sched_q[nx_index*SLOT_ENTRY_W+:SLOT_ENTRY_W];
    nx_base_s1 <= nx_base;
    nx_guard_s1 <= nx_new_sched ? csr_guard_shadow : act_guard_q;
    nx_stop_s1 <= nx_stop;
    nx_remap_new_s1 <= nx_new_remap;
  end

  // STAGE 2: REMAP AND END, LOW QUARTER
  always @(posedge clk) begin : nx_stage2
    reg [NS_W-1:0] duration;
    reg [SCHED_ENTRY_W-1:0] entry;
    reg [DEST_W-1:0] dest;
    duration = nx_entry_s1[NS_W-1:0];
    if (duration < MIN_DURATION_NS) begin
      duration = MIN_DURATION_NS;
    end
    nx_end_a_s2 <= {1'b0, nx_base_s1[QUARTER_W-1:0]} + {1'b0, duration[QUARTER_W-1:0]};
    nx_base_s2 <= nx_base_s1[TIME_W-1:QUARTER_W];
    nx_duration_hi_s2 <= duration[NS_W-1:QUARTER_W];
    nx_guard_s2 <= nx_guard_s1;
    for (u = 0; u < NUM_PORTS; u = u + 1) begin
      entry = nx_entry_s1[NS_W+u*SCHED_ENTRY_W+:SCHED_ENTRY_W];
      dest  = entry[DEST_W-1:0];
      nx_valid_s2[u] <= entry[DEST_W] && !nx_stop_s1 && ({1'b0, dest} < DEST_LIMIT);
      nx_row_s2[u*ROW_W+:ROW_W] <= nx_remap_new_s1 ? csr_remap_shadow[dest[ROW_W-1:0]*ROW_W+:ROW_W] :
          act_remap_q[dest[ROW_W-1:0]*ROW_W+:ROW_W];
    end
  end

  // STAGE 3: DUPLICATE ROWS, END AND DEADLINE, NEXT QUARTER
  // The lowest uplink keeps a row that several valid entries resolve to.
  always @(posedge clk) begin : nx_stage3
    reg dup;
    nx_end_a_s3 <= nx_end_a_s2[QUARTER_W-1:0];
    nx_end_b_s3 <= {1'b0, nx_base_s2[HALF_W-1:QUARTER_W]} + {1'b0, nx_duration_hi_s2} +
        {{QUARTER_W{1'b0}}, nx_end_a_s2[QUARTER_W]};
    nx_base_hi_s3 <= nx_base_s2[TIME_W-1:HALF_W];
    nx_dl_a_s3 <= {1'b0, nx_end_a_s2[QUARTER_W-1:0]} - {1'b0, nx_guard_s2[QUARTER_W-1:0]};
    nx_guard_hi_s3 <= nx_guard_s2[NS_W-1:QUARTER_W];
    nx_row_s3 <= nx_row_s2;
    for (u = 0; u < NUM_PORTS; u = u + 1) begin
      dup = 1'b0;
      for (v = 0; v < u; v = v + 1) begin
        if (nx_valid_s2[v] && (nx_row_s2[v*ROW_W+:ROW_W] == nx_row_s2[u*ROW_W+:ROW_W])) begin
          dup = 1'b1;
        end
      end
      nx_valid_s3[u] <= nx_valid_s2[u] && !dup;
      nx_dup_s3[u]   <= nx_valid_s2[u] && dup;
    end
  end

  // STAGES 4 AND 5: HIGH HALVES
  always @(posedge clk) begin
    nx_valid_s4 <= nx_valid_s3;
    nx_dup_s4 <= nx_dup_s3;
    nx_row_s4 <= nx_row_s3;
    nx_end_s4 <= {nx_base_hi_s3 + nx_end_b_s3[QUARTER_W], nx_end_b_s3[QUARTER_W-1:0], nx_end_a_s3};
    nx_dl_a_s4 <= nx_dl_a_s3[QUARTER_W-1:0];
    nx_dl_b_s4 <= {1'b0, nx_end_b_s3[QUARTER_W-1:0]} - {1'b0, nx_guard_hi_s3} -
        {{QUARTER_W{1'b0}}, nx_dl_a_s3[QUARTER_W]};
    nx_valid_q <= nx_valid_s4;
    nx_dup_q <= nx_dup_s4;
    nx_row_q <= nx_row_s4;
    nx_end_q <= nx_end_s4;
    nx_deadline_q <= {
      nx_end_s4[TIME_W-1:HALF_W] - nx_dl_b_s4[QUARTER_W], nx_dl_b_s4[QUARTER_W-1:0], nx_dl_a_s4
    };
    nx_start_q <= nx_base;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nx_settle_q <= {SETTLE_W{1'b0}};
    end else if (nx_restart) begin
      nx_settle_q <= {SETTLE_W{1'b0}};
    end else if (!nx_ok) begin
      nx_settle_q <= nx_settle_q + 1'b1;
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
      sch_lock_q <= 1'b0;
      sch_lock_bits_q <= {NUM_COMMITS{1'b0}};
      sch_done_d1_q <= {NUM_COMMITS{1'b0}};
      sch_done_d2_q <= {NUM_COMMITS{1'b0}};
      sched_commit_done <= {NUM_COMMITS{1'b0}};
      sched_thr_load <= 1'b0;
      sched_ev_commit <= 1'b0;
      sched_ev_dup_row <= {NUM_PORTS{1'b0}};
      sched_drn_boundary <= 1'b0;
      sched_drn_cur_valid <= {NUM_PORTS{1'b0}};
      sched_drn_cur_row <= {NUM_PORTS * ROW_W{1'b0}};
      sched_drn_cur_end <= {TIME_W{1'b0}};
      sched_drn_cur_deadline <= {TIME_W{1'b0}};
    end else begin
      sch_reload_q <= bnd_fire;
      sch_done_d1_q <= sched_commit_done;
      sch_done_d2_q <= sch_done_d1_q;
      sched_commit_done <= sch_now_bits;
      sched_thr_load <= sch_now_bits[COMMIT_THR];
      sched_ev_commit <= |sch_now_bits;
      sched_ev_dup_row <= {NUM_PORTS{1'b0}};
      sched_drn_boundary <= 1'b0;

      if (sch_enter_wait) begin
        sch_wait_q  <= 1'b1;
        sch_start_q <= csr_epoch_shadow;
      end

      if (sch_restart) begin
        sch_start_q <= sch_lead_q;
      end

      if (sch_lock) begin
        sch_lock_q <= 1'b1;
        sch_lock_bits_q <= sch_pending;
      end

      // start of slot 0
      if (sch_start) begin
        sch_wait_q <= 1'b0;
        sch_running_q <= 1'b1;
        sch_slot_q <= {SLOT_W{1'b0}};
        sch_end_q <= nx_end_q;
        sched_commit_done[COMMIT_SCHED] <= 1'b1;
        sched_ev_commit <= 1'b1;
      end

      // slot boundary
      if (sch_boundary) begin
        sch_lock_q <= 1'b0;
        sch_end_q <= nx_end_q;
        sch_slot_q <= nx_index;
        sched_commit_done <= sch_apply;
        sched_thr_load <= sch_apply[COMMIT_THR];
        sched_ev_commit <= |sch_apply;
        if (sch_apply[COMMIT_SCHED] && (csr_num_slots_shadow == {NSLOT_W{1'b0}})) begin
          sch_running_q <= 1'b0;
        end
      end

      if (sch_start || sch_boundary) begin
        sched_drn_boundary <= 1'b1;
        sched_drn_cur_valid <= nx_valid_q;
        sched_drn_cur_row <= nx_row_q;
        sched_drn_cur_end <= nx_end_q;
        sched_drn_cur_deadline <= nx_deadline_q;
        sched_ev_dup_row <= nx_dup_q;
      end
    end
  end

  // TABLE LOADS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (v = 0; v < NUM_SLOTS; v = v + 1) begin
        act_sched_q[v*SLOT_ENTRY_W+:SLOT_ENTRY_W] <= {SLOT_ENTRY_W{1'b0}};
      end
      act_num_slots_q <= {NSLOT_W{1'b0}};
      act_epoch_q <= {TIME_W{1'b0}};
      act_guard_q <= 32'd100;
      for (v = 0; v < NUM_DESTS; v = v + 1) begin
        act_remap_q[v*ROW_W+:ROW_W] <= v[ROW_W-1:0];
      end
    end else begin
      if (sch_now_bits[COMMIT_SCHED] || sch_start || (sch_boundary && sch_apply[COMMIT_SCHED])) begin
        act_sched_q <= csr_sched_shadow;
        act_num_slots_q <= csr_num_slots_shadow;
        act_guard_q <= csr_guard_shadow;
      end
      if (sch_now_bits[COMMIT_SCHED]) begin
        act_epoch_q <= csr_epoch_shadow;
      end
      if (sch_start) begin
        act_epoch_q <= sch_start_q;
      end
      if (sch_boundary && sch_apply[COMMIT_SCHED]) begin
        act_epoch_q <= sch_end_q;
      end
      if (sch_now_bits[COMMIT_REMAP] || (sch_boundary && sch_apply[COMMIT_REMAP])) begin
        act_remap_q <= csr_remap_shadow;
      end
    end
  end

  // OUTPUTS
  assign sched_act_sched = act_sched_q;
  assign sched_act_num_slots = act_num_slots_q;
  assign sched_act_epoch = act_epoch_q;
  assign sched_act_guard = act_guard_q;
  assign sched_act_remap = act_remap_q;
  assign sched_running = sch_running_q;
  assign sched_slot = sch_slot_q;
  assign sched_drn_running = sch_running_q;
  assign sched_drn_next_locked = (sch_lock_q || sch_wait_q) && nx_ok;
  assign sched_drn_next_valid = nx_ok ? nx_valid_q : {NUM_PORTS{1'b0}};
  assign sched_drn_next_row = nx_row_q;
  assign sched_drn_next_start = nx_start_q;
  assign sched_drn_next_deadline = nx_deadline_q;

endmodule
