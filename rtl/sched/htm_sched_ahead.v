// Read-ahead of slot entries: the fetch of the next slots from the table RAM and their queue.
module htm_sched_ahead (
    clk,
    rst_n,
    csr_num_slots_shadow,
    csr_epoch_shadow,
    csr_guard_shadow,
    csr_remap_shadow,
    act_num_slots,
    act_guard,
    act_remap,
    sch_active,
    sch_wait,
    sch_start_time,
    sch_lead_time,
    sch_pop,
    sch_restart,
    sch_enter_wait,
    sch_flip_now,
    pop_flip,
    pop_remap,
    pop_stop,
    lk_apply,
    lk_flush,
    lk_bits,
    hb_advance,
    wait_refill,
    fe_kill,
    head_kill,
    sched_csr_busy,
    tbl_active,
    tbl_fetch_rd,
    tbl_fetch_half,
    tbl_fetch_slot,
    tbl_fetch_grant,
    tbl_fetch_entry,
    aq_head,
    lk_ptr,
    hb_ptr,
    head_present,
    head_decided,
    head_seen,
    lk_present,
    hb_present,
    lk_offset,
    hb_offset,
    head_start,
    head_end,
    head_deadline,
    head_valid,
    head_dup,
    head_row,
    head_rows,
    head_slot,
    head_stop,
    head_commit,
    lk_start,
    lk_dest,
    hb_start,
    queued_rows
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
  localparam NUM_COMMITS = 3;
  localparam HALF_W = 32;
  localparam QUARTER_W = 16;
  localparam NSLOT_W = 7;
  localparam MIN_DURATION_NS = 1024;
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

  // SHADOW AND ACTIVE TABLES
  input wire [NSLOT_W-1:0] csr_num_slots_shadow;
  input wire [TIME_W-1:0] csr_epoch_shadow;
  input wire [NS_W-1:0] csr_guard_shadow;
  input wire [REMAP_W-1:0] csr_remap_shadow;
  input wire [NSLOT_W-1:0] act_num_slots;
  input wire [NS_W-1:0] act_guard;
  input wire [REMAP_W-1:0] act_remap;

  // SLOT AND COMMIT CONTROL
  input wire sch_active;
  input wire sch_wait;
  input wire [TIME_W-1:0] sch_start_time;  // start of slot 0 while waiting
  input wire [TIME_W-1:0] sch_lead_time;  // timebase plus the start lead
  input wire sch_pop;
  input wire sch_restart;
  input wire sch_enter_wait;
  input wire sch_flip_now;  // schedule commit applied with no schedule running
  input wire pop_flip;
  input wire pop_remap;
  input wire pop_stop;
  input wire lk_apply;
  input wire lk_flush;
  input wire [NUM_COMMITS-1:0] lk_bits;
  input wire hb_advance;
  input wire wait_refill;
  input wire fe_kill;
  input wire head_kill;

  // TABLE RAM
  input wire sched_csr_busy;
  input wire tbl_active;
  output wire tbl_fetch_rd;
  output wire tbl_fetch_half;
  output wire [SLOT_W-1:0] tbl_fetch_slot;
  input wire tbl_fetch_grant;
  input wire [SLOT_ENTRY_W-1:0] tbl_fetch_entry;

  // QUEUE POSITIONS
  output wire [AQ_PTR_W-1:0] aq_head;
  output wire [AQ_PTR_W-1:0] lk_ptr;
  output wire [AQ_PTR_W-1:0] hb_ptr;
  output wire head_present;
  output wire head_decided;
  output wire head_seen;
  output wire lk_present;
  output wire hb_present;
  output wire [AQ_PTR_W-1:0] lk_offset;
  output wire [AQ_PTR_W-1:0] hb_offset;

  // QUEUED ENTRIES
  output wire [TIME_W-1:0] head_start;
  output wire [TIME_W-1:0] head_end;
  output wire [TIME_W-1:0] head_deadline;
  output wire [P-1:0] head_valid;
  output wire [P-1:0] head_dup;
  output wire [P*ROW_W-1:0] head_row;
  output wire [NUM_DESTS-1:0] head_rows;
  output wire [SLOT_W-1:0] head_slot;
  output wire head_stop;
  output wire [NUM_COMMITS-1:0] head_commit;
  output wire [TIME_W-1:0] lk_start;
  output wire [ENTRIES_W-1:0] lk_dest;
  output wire [TIME_W-1:0] hb_start;
  output wire [AHEAD*NUM_DESTS-1:0] queued_rows;  // row masks of the entries from head on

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

  integer u;
  integer v;
  integer k;

  // QUEUE POSITIONS
  wire [AQ_IDX_W-1:0] head_idx = aq_head_q[AQ_IDX_W-1:0];
  wire [AQ_IDX_W-1:0] lk_idx = lk_ptr_q[AQ_IDX_W-1:0];
  wire [AQ_IDX_W-1:0] hb_idx = hb_ptr_q[AQ_IDX_W-1:0];
  wire [AQ_IDX_W-1:0] tail_idx = aq_tail_q[AQ_IDX_W-1:0];
  wire [AQ_PTR_W-1:0] aq_count = aq_tail_q - aq_head_q;

  assign lk_offset = lk_ptr_q - aq_head_q;
  assign hb_offset = hb_ptr_q - aq_head_q;
  assign head_present = (aq_count != {AQ_PTR_W{1'b0}});
  assign head_decided = head_present && (lk_offset != {AQ_PTR_W{1'b0}});
  assign lk_present = (lk_offset < aq_count);
  assign hb_present = (hb_offset < aq_count);

  // TABLE RAM
  wire fe_copy_wait = sched_csr_busy && (fe_half_q != tbl_active);

  assign tbl_fetch_rd   = fe_req_q && !fe_copy_wait;
  assign tbl_fetch_half = fe_half_q;
  assign tbl_fetch_slot = fe_slot_q;

  // FETCH PIPELINE, STAGE 1: RAM READ
  wire fe_push = fe_v_s5 && !fe_kill;
  wire fe_idle = !fe_req_q && !fe_v_s1 && !fe_v_s2 && !fe_v_s3 && !fe_v_s4 && !fe_v_s5;
  wire fe_start = sch_active && !fe_stopped_q && fe_idle && (aq_count < AQ_FULL) && !fe_kill;

  // Loaded in every cycle rather than on the grant, which follows the late register request.
  // Stage 2 takes stage 1 in every cycle, so only the value after the grant is ever used.
  always @(posedge clk) begin
    fe_base_s1 <= fe_base_q;
    fe_slot_s1 <= fe_slot_q;
    fe_num_s1 <= fe_new_sched_q ? csr_num_slots_shadow : act_num_slots;
    fe_guard_s1 <= fe_new_sched_q ? csr_guard_shadow : act_guard;
    fe_remap_new_s1 <= fe_remap_new_q;
    fe_commit_s1 <= fe_commit_q;
    fe_stop_s1 <= fe_stop_q;
  end

  // STAGE 2: ENTRY
  always @(posedge clk) begin
    fe_entry_s2 <= tbl_fetch_entry;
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
          act_remap[dest[ROW_W-1:0]*ROW_W+:ROW_W];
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
      fe_req_q <= fe_start || (fe_req_q && !tbl_fetch_grant);
      fe_v_s1  <= tbl_fetch_grant;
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
      if (pop_remap) begin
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
        fe_base_q   <= sch_restart ? sch_lead_time : sch_start_time;
        fe_slot_q   <= {SLOT_W{1'b0}};
        fe_commit_q <= 3'b001;
      end else if (lk_flush) begin
        fe_stopped_q <= 1'b0;
        fe_base_q <= aq_start_q[lk_idx];
        fe_commit_q <= lk_bits;
        if (lk_bits[COMMIT_SCHED]) begin
          fe_slot_q <= {SLOT_W{1'b0}};
          fe_half_q <= !tbl_active;
          fe_new_sched_q <= 1'b1;
          fe_stop_q <= (csr_num_slots_shadow == {NSLOT_W{1'b0}});
        end else begin
          fe_slot_q <= aq_slot_q[lk_idx];
        end
        if (lk_bits[COMMIT_REMAP]) begin
          fe_remap_new_q <= 1'b1;
        end
      end
      if (sch_flip_now) begin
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
        aq_commit_q[lk_idx] <= lk_bits;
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
        if (sch_wait && (lk_offset == {AQ_PTR_W{1'b0}}) && fe_push) begin
          lk_ptr_q <= lk_ptr_q + 1'b1;
        end else if (lk_apply) begin
          lk_ptr_q <= lk_ptr_q + 1'b1;
        end else if (sch_pop && (lk_offset == {AQ_PTR_W{1'b0}})) begin
          lk_ptr_q <= aq_head_q + 1'b1;
        end

        if (hb_advance && !fe_kill) begin
          hb_ptr_q <= hb_ptr_q + 1'b1;
        end else if (lk_flush && (hb_offset > lk_offset)) begin
          hb_ptr_q <= lk_ptr_q;
        end else if (sch_pop && (hb_offset == {AQ_PTR_W{1'b0}})) begin
          hb_ptr_q <= aq_head_q + 1'b1;
        end
      end
    end
  end

  // OUTPUTS
  assign aq_head = aq_head_q;
  assign lk_ptr = lk_ptr_q;
  assign hb_ptr = hb_ptr_q;
  assign head_seen = head_seen_q;
  assign head_start = aq_start_q[head_idx];
  assign head_end = aq_end_q[head_idx];
  assign head_deadline = aq_deadline_q[head_idx];
  assign head_valid = aq_valid_q[head_idx];
  assign head_dup = aq_dup_q[head_idx];
  assign head_row = aq_row_q[head_idx];
  assign head_rows = aq_rows_q[head_idx];
  assign head_slot = aq_slot_q[head_idx];
  assign head_stop = aq_stop_q[head_idx];
  assign head_commit = aq_commit_q[head_idx];
  assign lk_start = aq_start_q[lk_idx];
  assign lk_dest = aq_dest_q[lk_idx];
  assign hb_start = aq_start_q[hb_idx];

  genvar g;
  generate
    for (g = 0; g < AHEAD; g = g + 1) begin : g_rows
      localparam [AQ_IDX_W-1:0] OFFSET = g;
      assign queued_rows[g*NUM_DESTS+:NUM_DESTS] = aq_rows_q[head_idx+OFFSET];
    end
  endgenerate

endmodule
