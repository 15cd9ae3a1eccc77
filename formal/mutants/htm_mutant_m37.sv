// Schedule unit against its copy with mutant m37, same inputs, equal outputs in every cycle.
module htm_mutant_m37 (
    clk,
    rst_n,
    timebase_ns,
    csr_commit_pending,
    csr_sched_commit,
    csr_sch_rd,
    csr_sch_addr,
    csr_sch_wr,
    csr_sch_wdata,
    csr_sch_strb,
    csr_num_slots_shadow,
    csr_epoch_shadow,
    csr_guard_shadow,
    csr_remap_shadow,
    csr_preselect_ns,
    csr_handback_ns
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam P = NUM_PORTS;
  localparam NUM_COMMITS = 3;
  localparam NSLOT_W = 7;
  localparam WORD_W = 32;
  localparam SCH_ADDR_W = 1 + SLOT_W + 5;
  localparam LEAD_W = 16;
  localparam REMAP_W = NUM_DESTS * ROW_W;
  localparam STEP_NS = 4;

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] timebase_ns;
  input wire [NUM_COMMITS-1:0] csr_commit_pending;
  input wire csr_sched_commit;
  input wire csr_sch_rd;
  input wire [SCH_ADDR_W-1:0] csr_sch_addr;
  input wire csr_sch_wr;
  input wire [WORD_W-1:0] csr_sch_wdata;
  input wire [3:0] csr_sch_strb;
  input wire [NSLOT_W-1:0] csr_num_slots_shadow;
  input wire [TIME_W-1:0] csr_epoch_shadow;
  input wire [NS_W-1:0] csr_guard_shadow;
  input wire [REMAP_W-1:0] csr_remap_shadow;
  input wire [LEAD_W-1:0] csr_preselect_ns;
  input wire [LEAD_W-1:0] csr_handback_ns;

  // ORIGINAL
  wire [NUM_COMMITS-1:0] gold_sched_commit_done;
  wire [WORD_W-1:0] gold_sched_csr_rdata;
  wire gold_sched_csr_busy;
  wire [NSLOT_W-1:0] gold_sched_act_num_slots;
  wire [TIME_W-1:0] gold_sched_act_epoch;
  wire [NS_W-1:0] gold_sched_act_guard;
  wire [REMAP_W-1:0] gold_sched_act_remap;
  wire gold_sched_running;
  wire [SLOT_W-1:0] gold_sched_slot;
  wire gold_sched_thr_load;
  wire gold_sched_drn_running;
  wire gold_sched_drn_boundary;
  wire [P-1:0] gold_sched_drn_cur_valid;
  wire [P*ROW_W-1:0] gold_sched_drn_cur_row;
  wire [TIME_W-1:0] gold_sched_drn_cur_end;
  wire [TIME_W-1:0] gold_sched_drn_cur_deadline;
  wire gold_sched_drn_next_locked;
  wire [P-1:0] gold_sched_drn_next_valid;
  wire [P*ROW_W-1:0] gold_sched_drn_next_row;
  wire [TIME_W-1:0] gold_sched_drn_next_start;
  wire [TIME_W-1:0] gold_sched_drn_next_deadline;
  wire [NUM_DESTS-1:0] gold_sched_drn_hb_rows;
  wire gold_sched_drn_idle;
  wire gold_sched_drn_start_hold;
  wire gold_sched_ev_commit;
  wire [P-1:0] gold_sched_ev_dup_row;

  htm_sched #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) gold (
      .clk(clk),
      .rst_n(rst_n),
      .timebase_ns(timebase_ns),
      .csr_commit_pending(csr_commit_pending),
      .csr_sched_commit(csr_sched_commit),
      .sched_commit_done(gold_sched_commit_done),
      .csr_sch_rd(csr_sch_rd),
      .csr_sch_addr(csr_sch_addr),
      .csr_sch_wr(csr_sch_wr),
      .csr_sch_wdata(csr_sch_wdata),
      .csr_sch_strb(csr_sch_strb),
      .sched_csr_rdata(gold_sched_csr_rdata),
      .sched_csr_busy(gold_sched_csr_busy),
      .csr_num_slots_shadow(csr_num_slots_shadow),
      .csr_epoch_shadow(csr_epoch_shadow),
      .csr_guard_shadow(csr_guard_shadow),
      .csr_remap_shadow(csr_remap_shadow),
      .csr_preselect_ns(csr_preselect_ns),
      .csr_handback_ns(csr_handback_ns),
      .sched_act_num_slots(gold_sched_act_num_slots),
      .sched_act_epoch(gold_sched_act_epoch),
      .sched_act_guard(gold_sched_act_guard),
      .sched_act_remap(gold_sched_act_remap),
      .sched_running(gold_sched_running),
      .sched_slot(gold_sched_slot),
      .sched_thr_load(gold_sched_thr_load),
      .sched_drn_running(gold_sched_drn_running),
      .sched_drn_boundary(gold_sched_drn_boundary),
      .sched_drn_cur_valid(gold_sched_drn_cur_valid),
      .sched_drn_cur_row(gold_sched_drn_cur_row),
      .sched_drn_cur_end(gold_sched_drn_cur_end),
      .sched_drn_cur_deadline(gold_sched_drn_cur_deadline),
      .sched_drn_next_locked(gold_sched_drn_next_locked),
      .sched_drn_next_valid(gold_sched_drn_next_valid),
      .sched_drn_next_row(gold_sched_drn_next_row),
      .sched_drn_next_start(gold_sched_drn_next_start),
      .sched_drn_next_deadline(gold_sched_drn_next_deadline),
      .sched_drn_hb_rows(gold_sched_drn_hb_rows),
      .sched_drn_idle(gold_sched_drn_idle),
      .sched_drn_start_hold(gold_sched_drn_start_hold),
      .sched_ev_commit(gold_sched_ev_commit),
      .sched_ev_dup_row(gold_sched_ev_dup_row)
  );

  // MUTANT
  wire [NUM_COMMITS-1:0] mut_sched_commit_done;
  wire [WORD_W-1:0] mut_sched_csr_rdata;
  wire mut_sched_csr_busy;
  wire [NSLOT_W-1:0] mut_sched_act_num_slots;
  wire [TIME_W-1:0] mut_sched_act_epoch;
  wire [NS_W-1:0] mut_sched_act_guard;
  wire [REMAP_W-1:0] mut_sched_act_remap;
  wire mut_sched_running;
  wire [SLOT_W-1:0] mut_sched_slot;
  wire mut_sched_thr_load;
  wire mut_sched_drn_running;
  wire mut_sched_drn_boundary;
  wire [P-1:0] mut_sched_drn_cur_valid;
  wire [P*ROW_W-1:0] mut_sched_drn_cur_row;
  wire [TIME_W-1:0] mut_sched_drn_cur_end;
  wire [TIME_W-1:0] mut_sched_drn_cur_deadline;
  wire mut_sched_drn_next_locked;
  wire [P-1:0] mut_sched_drn_next_valid;
  wire [P*ROW_W-1:0] mut_sched_drn_next_row;
  wire [TIME_W-1:0] mut_sched_drn_next_start;
  wire [TIME_W-1:0] mut_sched_drn_next_deadline;
  wire [NUM_DESTS-1:0] mut_sched_drn_hb_rows;
  wire mut_sched_drn_idle;
  wire mut_sched_drn_start_hold;
  wire mut_sched_ev_commit;
  wire [P-1:0] mut_sched_ev_dup_row;

  htm_sched_mutant #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) mut (
      .clk(clk),
      .rst_n(rst_n),
      .timebase_ns(timebase_ns),
      .csr_commit_pending(csr_commit_pending),
      .csr_sched_commit(csr_sched_commit),
      .sched_commit_done(mut_sched_commit_done),
      .csr_sch_rd(csr_sch_rd),
      .csr_sch_addr(csr_sch_addr),
      .csr_sch_wr(csr_sch_wr),
      .csr_sch_wdata(csr_sch_wdata),
      .csr_sch_strb(csr_sch_strb),
      .sched_csr_rdata(mut_sched_csr_rdata),
      .sched_csr_busy(mut_sched_csr_busy),
      .csr_num_slots_shadow(csr_num_slots_shadow),
      .csr_epoch_shadow(csr_epoch_shadow),
      .csr_guard_shadow(csr_guard_shadow),
      .csr_remap_shadow(csr_remap_shadow),
      .csr_preselect_ns(csr_preselect_ns),
      .csr_handback_ns(csr_handback_ns),
      .sched_act_num_slots(mut_sched_act_num_slots),
      .sched_act_epoch(mut_sched_act_epoch),
      .sched_act_guard(mut_sched_act_guard),
      .sched_act_remap(mut_sched_act_remap),
      .sched_running(mut_sched_running),
      .sched_slot(mut_sched_slot),
      .sched_thr_load(mut_sched_thr_load),
      .sched_drn_running(mut_sched_drn_running),
      .sched_drn_boundary(mut_sched_drn_boundary),
      .sched_drn_cur_valid(mut_sched_drn_cur_valid),
      .sched_drn_cur_row(mut_sched_drn_cur_row),
      .sched_drn_cur_end(mut_sched_drn_cur_end),
      .sched_drn_cur_deadline(mut_sched_drn_cur_deadline),
      .sched_drn_next_locked(mut_sched_drn_next_locked),
      .sched_drn_next_valid(mut_sched_drn_next_valid),
      .sched_drn_next_row(mut_sched_drn_next_row),
      .sched_drn_next_start(mut_sched_drn_next_start),
      .sched_drn_next_deadline(mut_sched_drn_next_deadline),
      .sched_drn_hb_rows(mut_sched_drn_hb_rows),
      .sched_drn_idle(mut_sched_drn_idle),
      .sched_drn_start_hold(mut_sched_drn_start_hold),
      .sched_ev_commit(mut_sched_ev_commit),
      .sched_ev_dup_row(mut_sched_ev_dup_row)
  );

  // SHORTHANDS
  wire idle = !gold.sch_running_q && !gold.sch_wait_q;
  wire [2:0] shift = mut.u_ahead.aq_tail_q - gold.u_ahead.aq_tail_q;
  wire [2:0] count = gold.u_ahead.aq_tail_q - gold.u_ahead.aq_head_q;
`ifdef WEAK
  wire [2:0] turn = 3'd0;
`else
  wire [2:0] turn = shift;
`endif
  wire [5:0] gold_tokens = {gold.u_ahead.fe_req_q, gold.u_ahead.fe_v_s1, gold.u_ahead.fe_v_s2, gold.u_ahead.fe_v_s3, gold.u_ahead.fe_v_s4, gold.u_ahead.fe_v_s5};
  wire [4:0] mut_tokens = {mut.u_ahead.fe_v_s2, mut.u_ahead.fe_v_s3, mut.u_ahead.fe_v_s4, mut.u_ahead.fe_v_s5, shift[0]};
  wire gold_fetching = gold.u_ahead.fe_req_q || gold.u_ahead.fe_v_s1 || gold.u_ahead.fe_v_s2 || gold.u_ahead.fe_v_s3 || gold.u_ahead.fe_v_s4 ||
      gold.u_ahead.fe_v_s5;

  // PRISTINE
  // Set from reset until the first schedule starts to wait. Only then may the mutant hold its
  // extra fetch or the entry it pushed, and neither copy has queued a slot.
  reg pristine;

  always @(posedge clk) begin
    if (!rst_n) begin
      pristine <= 1'b1;
    end else if (gold.sch_enter_wait) begin
      pristine <= 1'b0;
    end
  end

  // STATE OF THE TWO COPIES
  // Outside the pristine phase the queue of the mutant is the queue of the original turned by
  // shift entries. The valid, duplicate, row mask and destination fields agree in every entry,
  // the times, slot, row and commit fields only in the entries from head to tail. The stages of
  // the alarms agree once they have settled for as many cycles as they are deep. WEAK drops the
  // turn of the queue to show that induction needs it.
  reg same_always;
  reg same_tables;
  reg same_alarms;
  reg same_queue;
  reg same_pristine;
  integer i;
  integer k;

  always @(*) begin
    same_always = (gold.act_num_slots_q == mut.act_num_slots_q) && (gold.act_epoch_q == mut.act_epoch_q) &&
        (gold.act_guard_q == mut.act_guard_q) && (gold.act_remap_q == mut.act_remap_q) &&
        (gold.sch_running_q == mut.sch_running_q) && (gold.sch_wait_q == mut.sch_wait_q) &&
        (gold.sch_slot_q == mut.sch_slot_q) && (gold.sch_end_q == mut.sch_end_q) &&
        (gold.sch_start_q == mut.sch_start_q) && (gold.sch_reload_q == mut.sch_reload_q) &&
        (gold.sch_cur_rows_q == mut.sch_cur_rows_q) && (gold.sch_locked_q == mut.sch_locked_q) &&
        (gold.sch_done_d1_q == mut.sch_done_d1_q) && (gold.sch_done_d2_q == mut.sch_done_d2_q) &&
        (gold.sch_hold_cnt_q == mut.sch_hold_cnt_q) &&
        (gold.u_ahead.fe_half_q == mut.u_ahead.fe_half_q) && (gold.u_ahead.fe_new_sched_q == mut.u_ahead.fe_new_sched_q) &&
        (gold.u_ahead.fe_remap_new_q == mut.u_ahead.fe_remap_new_q) && (gold.u_ahead.fe_req_q == mut.u_ahead.fe_req_q) &&
        (gold.u_ahead.fe_v_s1 == mut.u_ahead.fe_v_s1) && (gold.u_ahead.fe_num_s1 == mut.u_ahead.fe_num_s1) &&
        (gold.u_ahead.fe_guard_s1 == mut.u_ahead.fe_guard_s1) && (gold.u_ahead.fe_remap_new_s1 == mut.u_ahead.fe_remap_new_s1) &&
        (gold.u_ahead.fe_commit_s1 == mut.u_ahead.fe_commit_s1) && (gold.u_ahead.fe_stop_s1 == mut.u_ahead.fe_stop_s1) &&
        (gold.u_ahead.fe_entry_s2 == mut.u_ahead.fe_entry_s2) && (gold.u_ahead.fe_num_s2 == mut.u_ahead.fe_num_s2) &&
        (gold.u_ahead.fe_guard_s2 == mut.u_ahead.fe_guard_s2) && (gold.u_ahead.fe_remap_new_s2 == mut.u_ahead.fe_remap_new_s2) &&
        (gold.u_ahead.fe_commit_s2 == mut.u_ahead.fe_commit_s2) && (gold.u_ahead.fe_stop_s2 == mut.u_ahead.fe_stop_s2) &&
        (gold.u_ahead.fe_valid_s3 == mut.u_ahead.fe_valid_s3) && (gold.u_ahead.fe_row_s3 == mut.u_ahead.fe_row_s3) &&
        (gold.u_ahead.fe_duration_hi_s3 == mut.u_ahead.fe_duration_hi_s3) && (gold.u_ahead.fe_guard_s3 == mut.u_ahead.fe_guard_s3) &&
        (gold.u_ahead.fe_valid_s4 == mut.u_ahead.fe_valid_s4) && (gold.u_ahead.fe_dup_s4 == mut.u_ahead.fe_dup_s4) &&
        (gold.u_ahead.fe_row_s4 == mut.u_ahead.fe_row_s4) && (gold.u_ahead.fe_guard_hi_s4 == mut.u_ahead.fe_guard_hi_s4) &&
        (gold.u_ahead.fe_rows_s5 == mut.u_ahead.fe_rows_s5) && (gold.u_ahead.fe_valid_s5 == mut.u_ahead.fe_valid_s5) &&
        (gold.u_ahead.fe_dup_s5 == mut.u_ahead.fe_dup_s5) && (gold.u_ahead.fe_row_s5 == mut.u_ahead.fe_row_s5) &&
        (gold.u_ahead.fe_dest_s3 == mut.u_ahead.fe_dest_s3) && (gold.u_ahead.fe_dest_s4 == mut.u_ahead.fe_dest_s4) &&
        (gold.u_ahead.fe_dest_s5 == mut.u_ahead.fe_dest_s5) && (gold.u_ahead.fe_commit_s3 == mut.u_ahead.fe_commit_s3) &&
        (gold.u_ahead.fe_commit_s4 == mut.u_ahead.fe_commit_s4) && (gold.u_ahead.fe_commit_s5 == mut.u_ahead.fe_commit_s5) &&
        (gold.u_ahead.fe_stop_s3 == mut.u_ahead.fe_stop_s3) && (gold.u_ahead.fe_stop_s4 == mut.u_ahead.fe_stop_s4) &&
        (gold.u_ahead.fe_stop_s5 == mut.u_ahead.fe_stop_s5) && (gold.sch_tb_q == mut.sch_tb_q) &&
        (gold.sch_lead_lo_s1 == mut.sch_lead_lo_s1) && (gold.sch_lead_hi_s1 == mut.sch_lead_hi_s1) &&
        (gold.sch_lead_q == mut.sch_lead_q) && (gold.presel_lead_q == mut.presel_lead_q) &&
        (gold.hb_lead_q == mut.hb_lead_q) && (gold.lock_lead_q == mut.lock_lead_q) &&
        (gold.lk_fire_q == mut.lk_fire_q) && (gold.lk_bits_q == mut.lk_bits_q) &&
        (gold.hb_fire_q == mut.hb_fire_q) && (gold.presel_done_q == mut.presel_done_q) &&
        (gold.u_hb.cand_active_q == mut.u_hb.cand_active_q) && (gold.u_hb.cand_row_sh_s1 == mut.u_hb.cand_row_sh_s1) &&
        (gold.u_hb.cand_row_act_s1 == mut.u_hb.cand_row_act_s1) && (gold.u_hb.cand_valid_e0_s1 == mut.u_hb.cand_valid_e0_s1) &&
        (gold.u_hb.cand_valid_lk_s1 == mut.u_hb.cand_valid_lk_s1) && (gold.u_hb.cand_rows_q == mut.u_hb.cand_rows_q) &&
        (gold.u_hb.start_lo_s1 == mut.u_hb.start_lo_s1) && (gold.u_hb.start_hi_s1 == mut.u_hb.start_hi_s1) &&
        (gold.u_hb.start_tb_hi_s1 == mut.u_hb.start_tb_hi_s1) && (gold.u_hb.start_lead_s1 == mut.u_hb.start_lead_s1) &&
        (gold.u_hb.start_past_s2 == mut.u_hb.start_past_s2) && (gold.u_hb.start_close_s2 == mut.u_hb.start_close_s2) &&
        (gold.u_hb.start_lo_in_s2 == mut.u_hb.start_lo_in_s2) &&
        (gold.sched_commit_done == mut.sched_commit_done) && (gold.sched_thr_load == mut.sched_thr_load) &&
        (gold.sched_ev_commit == mut.sched_ev_commit) && (gold.sched_ev_dup_row == mut.sched_ev_dup_row) &&
        (gold.sched_drn_boundary == mut.sched_drn_boundary) &&
        (gold.sched_drn_cur_valid == mut.sched_drn_cur_valid) &&
        (gold.sched_drn_cur_row == mut.sched_drn_cur_row) &&
        (gold.sched_drn_cur_end == mut.sched_drn_cur_end) &&
        (gold.sched_drn_cur_deadline == mut.sched_drn_cur_deadline) &&
        (gold.sched_drn_next_locked == mut.sched_drn_next_locked) &&
        (gold.sched_drn_hb_rows == mut.sched_drn_hb_rows);
    for (k = 0; k < P; k = k + 1) begin
      same_always = same_always && (!gold.u_hb.cand_valid_lk_s1[k] ||
          (gold.u_hb.cand_row_lk_s1[k*ROW_W+:ROW_W] == mut.u_hb.cand_row_lk_s1[k*ROW_W+:ROW_W]));
    end
    if (gold.sched_drn_next_locked) begin
      same_always = same_always && (gold.sched_drn_next_valid == mut.sched_drn_next_valid) &&
          (gold.sched_drn_next_row == mut.sched_drn_next_row) &&
          (gold.sched_drn_next_start == mut.sched_drn_next_start) &&
          (gold.sched_drn_next_deadline == mut.sched_drn_next_deadline);
    end

    // fetch times and slots
    // Stage 1 loads from the fetch registers in every cycle, and these differ after the extra push
    // of the mutant, so the times and slots of a stage are compared only while it holds a fetch.
    if (gold.u_ahead.fe_v_s1) begin
      same_always = same_always && (gold.u_ahead.fe_base_s1 == mut.u_ahead.fe_base_s1) && (gold.u_ahead.fe_slot_s1 == mut.u_ahead.fe_slot_s1);
    end
    if (gold.u_ahead.fe_v_s2) begin
      same_always = same_always && (gold.u_ahead.fe_base_s2 == mut.u_ahead.fe_base_s2) && (gold.u_ahead.fe_slot_s2 == mut.u_ahead.fe_slot_s2);
    end
    if (gold.u_ahead.fe_v_s3) begin
      same_always = same_always && (gold.u_ahead.fe_end_a_s3 == mut.u_ahead.fe_end_a_s3) && (gold.u_ahead.fe_base_s3 == mut.u_ahead.fe_base_s3) &&
          (gold.u_ahead.fe_start_s3 == mut.u_ahead.fe_start_s3) && (gold.u_ahead.fe_slot_s3 == mut.u_ahead.fe_slot_s3) &&
          (gold.u_ahead.fe_next_slot_s3 == mut.u_ahead.fe_next_slot_s3);
    end
    if (gold.u_ahead.fe_v_s4) begin
      same_always = same_always && (gold.u_ahead.fe_end_a_s4 == mut.u_ahead.fe_end_a_s4) && (gold.u_ahead.fe_end_b_s4 == mut.u_ahead.fe_end_b_s4) &&
          (gold.u_ahead.fe_base_hi_s4 == mut.u_ahead.fe_base_hi_s4) && (gold.u_ahead.fe_dl_a_s4 == mut.u_ahead.fe_dl_a_s4) &&
          (gold.u_ahead.fe_start_s4 == mut.u_ahead.fe_start_s4) && (gold.u_ahead.fe_slot_s4 == mut.u_ahead.fe_slot_s4) &&
          (gold.u_ahead.fe_next_slot_s4 == mut.u_ahead.fe_next_slot_s4);
    end
    if (gold.u_ahead.fe_v_s5) begin
      same_always = same_always && (gold.u_ahead.fe_end_s5 == mut.u_ahead.fe_end_s5) && (gold.u_ahead.fe_dl_a_s5 == mut.u_ahead.fe_dl_a_s5) &&
          (gold.u_ahead.fe_dl_b_s5 == mut.u_ahead.fe_dl_b_s5) && (gold.u_ahead.fe_start_s5 == mut.u_ahead.fe_start_s5) &&
          (gold.u_ahead.fe_slot_s5 == mut.u_ahead.fe_slot_s5) && (gold.u_ahead.fe_next_slot_s5 == mut.u_ahead.fe_next_slot_s5);
    end

    same_tables = (gold.u_tbl.active_q == mut.u_tbl.active_q) &&
        (gold.u_tbl.copy_busy_q == mut.u_tbl.copy_busy_q) && (gold.u_tbl.copy_ptr_q == mut.u_tbl.copy_ptr_q) &&
        (gold.u_tbl.slot_written_q == mut.u_tbl.slot_written_q) && (gold.u_tbl.rd_apb_q == mut.u_tbl.rd_apb_q) &&
        (gold.u_tbl.rd_copy_q == mut.u_tbl.rd_copy_q) &&
        (gold.u_tbl.rd_apb_half_q == mut.u_tbl.rd_apb_half_q) &&
        (gold.u_tbl.rd_apb_slot_q == mut.u_tbl.rd_apb_slot_q) &&
        (gold.u_tbl.rd_own_half_q == mut.u_tbl.rd_own_half_q) &&
        (gold.u_tbl.rd_own_slot_q == mut.u_tbl.rd_own_slot_q) &&
        (gold.u_tbl.rd_word_q == mut.u_tbl.rd_word_q) &&
        (gold.u_tbl.tbl_shadow_slot0 == mut.u_tbl.tbl_shadow_slot0) &&
        (gold.u_tbl.u_ram.rd_data_q == mut.u_tbl.u_ram.rd_data_q);
    for (i = 0; i < NUM_SLOTS; i = i + 1) begin
      same_tables = same_tables && (gold.u_tbl.u_ram.mem[i] == mut.u_tbl.u_ram.mem[i]);
    end

    same_alarms = (gold.u_bnd_timer.tmr_tb_s1 == mut.u_bnd_timer.tmr_tb_s1) &&
        (gold.u_bnd_timer.tmr_target_s1 == mut.u_bnd_timer.tmr_target_s1) &&
        (gold.u_bnd_timer.tmr_arm_lo_s1 == mut.u_bnd_timer.tmr_arm_lo_s1) &&
        (gold.u_bnd_timer.tmr_arm_borrow_s1 == mut.u_bnd_timer.tmr_arm_borrow_s1) &&
        (gold.u_bnd_timer.tmr_arm_hi_s2 == mut.u_bnd_timer.tmr_arm_hi_s2) &&
        (gold.u_bnd_timer.tmr_arm_under_s2 == mut.u_bnd_timer.tmr_arm_under_s2) &&
        (gold.u_bnd_timer.tmr_arm_lo_s2 == mut.u_bnd_timer.tmr_arm_lo_s2) &&
        (gold.u_bnd_timer.tmr_arm_hi_gt_s2 == mut.u_bnd_timer.tmr_arm_hi_gt_s2) &&
        (gold.u_bnd_timer.tmr_arm_hi_eq_s2 == mut.u_bnd_timer.tmr_arm_hi_eq_s2) &&
        (gold.u_bnd_timer.tmr_arm_lo_ge_s2 == mut.u_bnd_timer.tmr_arm_lo_ge_s2) &&
        (gold.u_bnd_timer.tmr_past_hi_gt_s2 == mut.u_bnd_timer.tmr_past_hi_gt_s2) &&
        (gold.u_bnd_timer.tmr_past_hi_eq_s2 == mut.u_bnd_timer.tmr_past_hi_eq_s2) &&
        (gold.u_bnd_timer.tmr_past_lo_ge_s2 == mut.u_bnd_timer.tmr_past_lo_ge_s2) &&
        (gold.u_bnd_timer.tmr_armed_q == mut.u_bnd_timer.tmr_armed_q) &&
        (gold.u_bnd_timer.tmr_past_q == mut.u_bnd_timer.tmr_past_q) &&
        (gold.u_bnd_timer.tmr_settle_q == mut.u_bnd_timer.tmr_settle_q) &&
        (gold.u_bnd_timer.tmr_done_q == mut.u_bnd_timer.tmr_done_q);
    same_alarms = same_alarms && (gold.u_lock_alarm.alm_lead_q == mut.u_lock_alarm.alm_lead_q) && (gold.u_lock_alarm.sub_lead_hi_s1 == mut.u_lock_alarm.sub_lead_hi_s1) &&
        (gold.u_lock_alarm.alm_settle_q == mut.u_lock_alarm.alm_settle_q) && (gold.u_lock_alarm.u_timer.tmr_tb_s1 == mut.u_lock_alarm.u_timer.tmr_tb_s1) &&
        (gold.u_lock_alarm.u_timer.tmr_settle_q == mut.u_lock_alarm.u_timer.tmr_settle_q) && (gold.u_lock_alarm.u_timer.tmr_done_q == mut.u_lock_alarm.u_timer.tmr_done_q) &&
        ((gold.u_lock_alarm.alm_settle_q < 3'd1) || (gold.u_lock_alarm.alm_base_q == mut.u_lock_alarm.alm_base_q)) &&
        ((gold.u_lock_alarm.alm_settle_q < 3'd2) || (gold.u_lock_alarm.sub_a_s1 == mut.u_lock_alarm.sub_a_s1)) &&
        ((gold.u_lock_alarm.alm_settle_q < 3'd3) || ((gold.u_lock_alarm.sub_a_s2 == mut.u_lock_alarm.sub_a_s2) && (gold.u_lock_alarm.sub_b_s2 == mut.u_lock_alarm.sub_b_s2))) &&
        ((gold.u_lock_alarm.alm_settle_q < 3'd4) || (gold.u_lock_alarm.alm_target_q == mut.u_lock_alarm.alm_target_q)) &&
        ((gold.u_lock_alarm.u_timer.tmr_settle_q < 3'd1) || ((gold.u_lock_alarm.u_timer.tmr_target_s1 == mut.u_lock_alarm.u_timer.tmr_target_s1) &&
         (gold.u_lock_alarm.u_timer.tmr_arm_lo_s1 == mut.u_lock_alarm.u_timer.tmr_arm_lo_s1) && (gold.u_lock_alarm.u_timer.tmr_arm_borrow_s1 == mut.u_lock_alarm.u_timer.tmr_arm_borrow_s1))) &&
        ((gold.u_lock_alarm.u_timer.tmr_settle_q < 3'd2) || ((gold.u_lock_alarm.u_timer.tmr_arm_hi_s2 == mut.u_lock_alarm.u_timer.tmr_arm_hi_s2) &&
         (gold.u_lock_alarm.u_timer.tmr_arm_under_s2 == mut.u_lock_alarm.u_timer.tmr_arm_under_s2) && (gold.u_lock_alarm.u_timer.tmr_arm_lo_s2 == mut.u_lock_alarm.u_timer.tmr_arm_lo_s2) &&
         (gold.u_lock_alarm.u_timer.tmr_past_hi_gt_s2 == mut.u_lock_alarm.u_timer.tmr_past_hi_gt_s2) && (gold.u_lock_alarm.u_timer.tmr_past_hi_eq_s2 == mut.u_lock_alarm.u_timer.tmr_past_hi_eq_s2) &&
         (gold.u_lock_alarm.u_timer.tmr_past_lo_ge_s2 == mut.u_lock_alarm.u_timer.tmr_past_lo_ge_s2))) &&
        ((gold.u_lock_alarm.u_timer.tmr_settle_q < 3'd3) || ((gold.u_lock_alarm.u_timer.tmr_arm_hi_gt_s2 == mut.u_lock_alarm.u_timer.tmr_arm_hi_gt_s2) && (gold.u_lock_alarm.u_timer.tmr_arm_hi_eq_s2 == mut.u_lock_alarm.u_timer.tmr_arm_hi_eq_s2) &&
         (gold.u_lock_alarm.u_timer.tmr_arm_lo_ge_s2 == mut.u_lock_alarm.u_timer.tmr_arm_lo_ge_s2) && (gold.u_lock_alarm.u_timer.tmr_past_q == mut.u_lock_alarm.u_timer.tmr_past_q))) &&
        ((gold.u_lock_alarm.u_timer.tmr_settle_q < 3'd4) || (gold.u_lock_alarm.u_timer.tmr_armed_q == mut.u_lock_alarm.u_timer.tmr_armed_q));

    same_alarms = same_alarms && (gold.u_hb_alarm.alm_lead_q == mut.u_hb_alarm.alm_lead_q) && (gold.u_hb_alarm.sub_lead_hi_s1 == mut.u_hb_alarm.sub_lead_hi_s1) &&
        (gold.u_hb_alarm.alm_settle_q == mut.u_hb_alarm.alm_settle_q) && (gold.u_hb_alarm.u_timer.tmr_tb_s1 == mut.u_hb_alarm.u_timer.tmr_tb_s1) &&
        (gold.u_hb_alarm.u_timer.tmr_settle_q == mut.u_hb_alarm.u_timer.tmr_settle_q) && (gold.u_hb_alarm.u_timer.tmr_done_q == mut.u_hb_alarm.u_timer.tmr_done_q) &&
        ((gold.u_hb_alarm.alm_settle_q < 3'd1) || (gold.u_hb_alarm.alm_base_q == mut.u_hb_alarm.alm_base_q)) &&
        ((gold.u_hb_alarm.alm_settle_q < 3'd2) || (gold.u_hb_alarm.sub_a_s1 == mut.u_hb_alarm.sub_a_s1)) &&
        ((gold.u_hb_alarm.alm_settle_q < 3'd3) || ((gold.u_hb_alarm.sub_a_s2 == mut.u_hb_alarm.sub_a_s2) && (gold.u_hb_alarm.sub_b_s2 == mut.u_hb_alarm.sub_b_s2))) &&
        ((gold.u_hb_alarm.alm_settle_q < 3'd4) || (gold.u_hb_alarm.alm_target_q == mut.u_hb_alarm.alm_target_q)) &&
        ((gold.u_hb_alarm.u_timer.tmr_settle_q < 3'd1) || ((gold.u_hb_alarm.u_timer.tmr_target_s1 == mut.u_hb_alarm.u_timer.tmr_target_s1) &&
         (gold.u_hb_alarm.u_timer.tmr_arm_lo_s1 == mut.u_hb_alarm.u_timer.tmr_arm_lo_s1) && (gold.u_hb_alarm.u_timer.tmr_arm_borrow_s1 == mut.u_hb_alarm.u_timer.tmr_arm_borrow_s1))) &&
        ((gold.u_hb_alarm.u_timer.tmr_settle_q < 3'd2) || ((gold.u_hb_alarm.u_timer.tmr_arm_hi_s2 == mut.u_hb_alarm.u_timer.tmr_arm_hi_s2) &&
         (gold.u_hb_alarm.u_timer.tmr_arm_under_s2 == mut.u_hb_alarm.u_timer.tmr_arm_under_s2) && (gold.u_hb_alarm.u_timer.tmr_arm_lo_s2 == mut.u_hb_alarm.u_timer.tmr_arm_lo_s2) &&
         (gold.u_hb_alarm.u_timer.tmr_past_hi_gt_s2 == mut.u_hb_alarm.u_timer.tmr_past_hi_gt_s2) && (gold.u_hb_alarm.u_timer.tmr_past_hi_eq_s2 == mut.u_hb_alarm.u_timer.tmr_past_hi_eq_s2) &&
         (gold.u_hb_alarm.u_timer.tmr_past_lo_ge_s2 == mut.u_hb_alarm.u_timer.tmr_past_lo_ge_s2))) &&
        ((gold.u_hb_alarm.u_timer.tmr_settle_q < 3'd3) || ((gold.u_hb_alarm.u_timer.tmr_arm_hi_gt_s2 == mut.u_hb_alarm.u_timer.tmr_arm_hi_gt_s2) && (gold.u_hb_alarm.u_timer.tmr_arm_hi_eq_s2 == mut.u_hb_alarm.u_timer.tmr_arm_hi_eq_s2) &&
         (gold.u_hb_alarm.u_timer.tmr_arm_lo_ge_s2 == mut.u_hb_alarm.u_timer.tmr_arm_lo_ge_s2) && (gold.u_hb_alarm.u_timer.tmr_past_q == mut.u_hb_alarm.u_timer.tmr_past_q))) &&
        ((gold.u_hb_alarm.u_timer.tmr_settle_q < 3'd4) || (gold.u_hb_alarm.u_timer.tmr_armed_q == mut.u_hb_alarm.u_timer.tmr_armed_q));

    same_alarms = same_alarms && (gold.u_presel_alarm.alm_lead_q == mut.u_presel_alarm.alm_lead_q) && (gold.u_presel_alarm.sub_lead_hi_s1 == mut.u_presel_alarm.sub_lead_hi_s1) &&
        (gold.u_presel_alarm.alm_settle_q == mut.u_presel_alarm.alm_settle_q) && (gold.u_presel_alarm.u_timer.tmr_tb_s1 == mut.u_presel_alarm.u_timer.tmr_tb_s1) &&
        (gold.u_presel_alarm.u_timer.tmr_settle_q == mut.u_presel_alarm.u_timer.tmr_settle_q) && (gold.u_presel_alarm.u_timer.tmr_done_q == mut.u_presel_alarm.u_timer.tmr_done_q) &&
        ((gold.u_presel_alarm.alm_settle_q < 3'd1) || (gold.u_presel_alarm.alm_base_q == mut.u_presel_alarm.alm_base_q)) &&
        ((gold.u_presel_alarm.alm_settle_q < 3'd2) || (gold.u_presel_alarm.sub_a_s1 == mut.u_presel_alarm.sub_a_s1)) &&
        ((gold.u_presel_alarm.alm_settle_q < 3'd3) || ((gold.u_presel_alarm.sub_a_s2 == mut.u_presel_alarm.sub_a_s2) && (gold.u_presel_alarm.sub_b_s2 == mut.u_presel_alarm.sub_b_s2))) &&
        ((gold.u_presel_alarm.alm_settle_q < 3'd4) || (gold.u_presel_alarm.alm_target_q == mut.u_presel_alarm.alm_target_q)) &&
        ((gold.u_presel_alarm.u_timer.tmr_settle_q < 3'd1) || ((gold.u_presel_alarm.u_timer.tmr_target_s1 == mut.u_presel_alarm.u_timer.tmr_target_s1) &&
         (gold.u_presel_alarm.u_timer.tmr_arm_lo_s1 == mut.u_presel_alarm.u_timer.tmr_arm_lo_s1) && (gold.u_presel_alarm.u_timer.tmr_arm_borrow_s1 == mut.u_presel_alarm.u_timer.tmr_arm_borrow_s1))) &&
        ((gold.u_presel_alarm.u_timer.tmr_settle_q < 3'd2) || ((gold.u_presel_alarm.u_timer.tmr_arm_hi_s2 == mut.u_presel_alarm.u_timer.tmr_arm_hi_s2) &&
         (gold.u_presel_alarm.u_timer.tmr_arm_under_s2 == mut.u_presel_alarm.u_timer.tmr_arm_under_s2) && (gold.u_presel_alarm.u_timer.tmr_arm_lo_s2 == mut.u_presel_alarm.u_timer.tmr_arm_lo_s2) &&
         (gold.u_presel_alarm.u_timer.tmr_past_hi_gt_s2 == mut.u_presel_alarm.u_timer.tmr_past_hi_gt_s2) && (gold.u_presel_alarm.u_timer.tmr_past_hi_eq_s2 == mut.u_presel_alarm.u_timer.tmr_past_hi_eq_s2) &&
         (gold.u_presel_alarm.u_timer.tmr_past_lo_ge_s2 == mut.u_presel_alarm.u_timer.tmr_past_lo_ge_s2))) &&
        ((gold.u_presel_alarm.u_timer.tmr_settle_q < 3'd3) || ((gold.u_presel_alarm.u_timer.tmr_arm_hi_gt_s2 == mut.u_presel_alarm.u_timer.tmr_arm_hi_gt_s2) && (gold.u_presel_alarm.u_timer.tmr_arm_hi_eq_s2 == mut.u_presel_alarm.u_timer.tmr_arm_hi_eq_s2) &&
         (gold.u_presel_alarm.u_timer.tmr_arm_lo_ge_s2 == mut.u_presel_alarm.u_timer.tmr_arm_lo_ge_s2) && (gold.u_presel_alarm.u_timer.tmr_past_q == mut.u_presel_alarm.u_timer.tmr_past_q))) &&
        ((gold.u_presel_alarm.u_timer.tmr_settle_q < 3'd4) || (gold.u_presel_alarm.u_timer.tmr_armed_q == mut.u_presel_alarm.u_timer.tmr_armed_q));

    // the queue turned by shift entries
    same_queue = (mut.u_ahead.aq_head_q == gold.u_ahead.aq_head_q + turn) && (mut.u_ahead.lk_ptr_q == gold.u_ahead.lk_ptr_q + turn) &&
        (mut.u_ahead.hb_ptr_q == gold.u_ahead.hb_ptr_q + turn) && (mut.u_ahead.aq_tail_q == gold.u_ahead.aq_tail_q + turn) &&
        (!gold.u_hb.cand_active_q || (mut.u_hb.cand_ptr_q == gold.u_hb.cand_ptr_q + turn)) &&
        (count <= 3'd4) && (!gold_fetching || (count <= 3'd3)) &&
        ((gold_tokens & (gold_tokens - 6'd1)) == 6'd0) &&
        (!(gold.lk_fire_q && !idle && (gold.lk_bits_q[0] || gold.lk_bits_q[1])) ||
         ((gold.u_ahead.lk_ptr_q - gold.u_ahead.aq_head_q) < count)) &&
        (gold.u_ahead.fe_v_s2 == mut.u_ahead.fe_v_s2) && (gold.u_ahead.fe_v_s3 == mut.u_ahead.fe_v_s3) && (gold.u_ahead.fe_v_s4 == mut.u_ahead.fe_v_s4) &&
        (gold.u_ahead.fe_v_s5 == mut.u_ahead.fe_v_s5) && (gold.u_ahead.fe_stopped_q == mut.u_ahead.fe_stopped_q) &&
        (gold.u_ahead.fe_base_q == mut.u_ahead.fe_base_q) && (gold.u_ahead.fe_slot_q == mut.u_ahead.fe_slot_q) &&
        (gold.u_ahead.fe_commit_q == mut.u_ahead.fe_commit_q) && (gold.u_ahead.fe_stop_q == mut.u_ahead.fe_stop_q) &&
        (gold.u_ahead.head_seen_q == mut.u_ahead.head_seen_q);
    if (turn[1:0] == 2'd0) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[0] == mut.u_ahead.aq_valid_q[0]) && (gold.u_ahead.aq_dup_q[0] == mut.u_ahead.aq_dup_q[0]) &&
          (gold.u_ahead.aq_rows_q[0] == mut.u_ahead.aq_rows_q[0]) && (gold.u_ahead.aq_dest_q[0] == mut.u_ahead.aq_dest_q[0]);
      if ({1'b0, 2'd0 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[0] == mut.u_ahead.aq_start_q[0]) &&
            (gold.u_ahead.aq_end_q[0] == mut.u_ahead.aq_end_q[0]) &&
            (gold.u_ahead.aq_deadline_q[0] == mut.u_ahead.aq_deadline_q[0]) &&
            (gold.u_ahead.aq_row_q[0] == mut.u_ahead.aq_row_q[0]) &&
            (gold.u_ahead.aq_slot_q[0] == mut.u_ahead.aq_slot_q[0]) &&
            (gold.u_ahead.aq_stop_q[0] == mut.u_ahead.aq_stop_q[0]) &&
            (gold.u_ahead.aq_commit_q[0] == mut.u_ahead.aq_commit_q[0]);
      end
    end
    if (turn[1:0] == 2'd1) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[0] == mut.u_ahead.aq_valid_q[1]) && (gold.u_ahead.aq_dup_q[0] == mut.u_ahead.aq_dup_q[1]) &&
          (gold.u_ahead.aq_rows_q[0] == mut.u_ahead.aq_rows_q[1]) && (gold.u_ahead.aq_dest_q[0] == mut.u_ahead.aq_dest_q[1]);
      if ({1'b0, 2'd0 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[0] == mut.u_ahead.aq_start_q[1]) &&
            (gold.u_ahead.aq_end_q[0] == mut.u_ahead.aq_end_q[1]) &&
            (gold.u_ahead.aq_deadline_q[0] == mut.u_ahead.aq_deadline_q[1]) &&
            (gold.u_ahead.aq_row_q[0] == mut.u_ahead.aq_row_q[1]) &&
            (gold.u_ahead.aq_slot_q[0] == mut.u_ahead.aq_slot_q[1]) &&
            (gold.u_ahead.aq_stop_q[0] == mut.u_ahead.aq_stop_q[1]) &&
            (gold.u_ahead.aq_commit_q[0] == mut.u_ahead.aq_commit_q[1]);
      end
    end
    if (turn[1:0] == 2'd2) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[0] == mut.u_ahead.aq_valid_q[2]) && (gold.u_ahead.aq_dup_q[0] == mut.u_ahead.aq_dup_q[2]) &&
          (gold.u_ahead.aq_rows_q[0] == mut.u_ahead.aq_rows_q[2]) && (gold.u_ahead.aq_dest_q[0] == mut.u_ahead.aq_dest_q[2]);
      if ({1'b0, 2'd0 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[0] == mut.u_ahead.aq_start_q[2]) &&
            (gold.u_ahead.aq_end_q[0] == mut.u_ahead.aq_end_q[2]) &&
            (gold.u_ahead.aq_deadline_q[0] == mut.u_ahead.aq_deadline_q[2]) &&
            (gold.u_ahead.aq_row_q[0] == mut.u_ahead.aq_row_q[2]) &&
            (gold.u_ahead.aq_slot_q[0] == mut.u_ahead.aq_slot_q[2]) &&
            (gold.u_ahead.aq_stop_q[0] == mut.u_ahead.aq_stop_q[2]) &&
            (gold.u_ahead.aq_commit_q[0] == mut.u_ahead.aq_commit_q[2]);
      end
    end
    if (turn[1:0] == 2'd3) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[0] == mut.u_ahead.aq_valid_q[3]) && (gold.u_ahead.aq_dup_q[0] == mut.u_ahead.aq_dup_q[3]) &&
          (gold.u_ahead.aq_rows_q[0] == mut.u_ahead.aq_rows_q[3]) && (gold.u_ahead.aq_dest_q[0] == mut.u_ahead.aq_dest_q[3]);
      if ({1'b0, 2'd0 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[0] == mut.u_ahead.aq_start_q[3]) &&
            (gold.u_ahead.aq_end_q[0] == mut.u_ahead.aq_end_q[3]) &&
            (gold.u_ahead.aq_deadline_q[0] == mut.u_ahead.aq_deadline_q[3]) &&
            (gold.u_ahead.aq_row_q[0] == mut.u_ahead.aq_row_q[3]) &&
            (gold.u_ahead.aq_slot_q[0] == mut.u_ahead.aq_slot_q[3]) &&
            (gold.u_ahead.aq_stop_q[0] == mut.u_ahead.aq_stop_q[3]) &&
            (gold.u_ahead.aq_commit_q[0] == mut.u_ahead.aq_commit_q[3]);
      end
    end
    if (turn[1:0] == 2'd3) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[1] == mut.u_ahead.aq_valid_q[0]) && (gold.u_ahead.aq_dup_q[1] == mut.u_ahead.aq_dup_q[0]) &&
          (gold.u_ahead.aq_rows_q[1] == mut.u_ahead.aq_rows_q[0]) && (gold.u_ahead.aq_dest_q[1] == mut.u_ahead.aq_dest_q[0]);
      if ({1'b0, 2'd1 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[1] == mut.u_ahead.aq_start_q[0]) &&
            (gold.u_ahead.aq_end_q[1] == mut.u_ahead.aq_end_q[0]) &&
            (gold.u_ahead.aq_deadline_q[1] == mut.u_ahead.aq_deadline_q[0]) &&
            (gold.u_ahead.aq_row_q[1] == mut.u_ahead.aq_row_q[0]) &&
            (gold.u_ahead.aq_slot_q[1] == mut.u_ahead.aq_slot_q[0]) &&
            (gold.u_ahead.aq_stop_q[1] == mut.u_ahead.aq_stop_q[0]) &&
            (gold.u_ahead.aq_commit_q[1] == mut.u_ahead.aq_commit_q[0]);
      end
    end
    if (turn[1:0] == 2'd0) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[1] == mut.u_ahead.aq_valid_q[1]) && (gold.u_ahead.aq_dup_q[1] == mut.u_ahead.aq_dup_q[1]) &&
          (gold.u_ahead.aq_rows_q[1] == mut.u_ahead.aq_rows_q[1]) && (gold.u_ahead.aq_dest_q[1] == mut.u_ahead.aq_dest_q[1]);
      if ({1'b0, 2'd1 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[1] == mut.u_ahead.aq_start_q[1]) &&
            (gold.u_ahead.aq_end_q[1] == mut.u_ahead.aq_end_q[1]) &&
            (gold.u_ahead.aq_deadline_q[1] == mut.u_ahead.aq_deadline_q[1]) &&
            (gold.u_ahead.aq_row_q[1] == mut.u_ahead.aq_row_q[1]) &&
            (gold.u_ahead.aq_slot_q[1] == mut.u_ahead.aq_slot_q[1]) &&
            (gold.u_ahead.aq_stop_q[1] == mut.u_ahead.aq_stop_q[1]) &&
            (gold.u_ahead.aq_commit_q[1] == mut.u_ahead.aq_commit_q[1]);
      end
    end
    if (turn[1:0] == 2'd1) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[1] == mut.u_ahead.aq_valid_q[2]) && (gold.u_ahead.aq_dup_q[1] == mut.u_ahead.aq_dup_q[2]) &&
          (gold.u_ahead.aq_rows_q[1] == mut.u_ahead.aq_rows_q[2]) && (gold.u_ahead.aq_dest_q[1] == mut.u_ahead.aq_dest_q[2]);
      if ({1'b0, 2'd1 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[1] == mut.u_ahead.aq_start_q[2]) &&
            (gold.u_ahead.aq_end_q[1] == mut.u_ahead.aq_end_q[2]) &&
            (gold.u_ahead.aq_deadline_q[1] == mut.u_ahead.aq_deadline_q[2]) &&
            (gold.u_ahead.aq_row_q[1] == mut.u_ahead.aq_row_q[2]) &&
            (gold.u_ahead.aq_slot_q[1] == mut.u_ahead.aq_slot_q[2]) &&
            (gold.u_ahead.aq_stop_q[1] == mut.u_ahead.aq_stop_q[2]) &&
            (gold.u_ahead.aq_commit_q[1] == mut.u_ahead.aq_commit_q[2]);
      end
    end
    if (turn[1:0] == 2'd2) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[1] == mut.u_ahead.aq_valid_q[3]) && (gold.u_ahead.aq_dup_q[1] == mut.u_ahead.aq_dup_q[3]) &&
          (gold.u_ahead.aq_rows_q[1] == mut.u_ahead.aq_rows_q[3]) && (gold.u_ahead.aq_dest_q[1] == mut.u_ahead.aq_dest_q[3]);
      if ({1'b0, 2'd1 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[1] == mut.u_ahead.aq_start_q[3]) &&
            (gold.u_ahead.aq_end_q[1] == mut.u_ahead.aq_end_q[3]) &&
            (gold.u_ahead.aq_deadline_q[1] == mut.u_ahead.aq_deadline_q[3]) &&
            (gold.u_ahead.aq_row_q[1] == mut.u_ahead.aq_row_q[3]) &&
            (gold.u_ahead.aq_slot_q[1] == mut.u_ahead.aq_slot_q[3]) &&
            (gold.u_ahead.aq_stop_q[1] == mut.u_ahead.aq_stop_q[3]) &&
            (gold.u_ahead.aq_commit_q[1] == mut.u_ahead.aq_commit_q[3]);
      end
    end
    if (turn[1:0] == 2'd2) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[2] == mut.u_ahead.aq_valid_q[0]) && (gold.u_ahead.aq_dup_q[2] == mut.u_ahead.aq_dup_q[0]) &&
          (gold.u_ahead.aq_rows_q[2] == mut.u_ahead.aq_rows_q[0]) && (gold.u_ahead.aq_dest_q[2] == mut.u_ahead.aq_dest_q[0]);
      if ({1'b0, 2'd2 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[2] == mut.u_ahead.aq_start_q[0]) &&
            (gold.u_ahead.aq_end_q[2] == mut.u_ahead.aq_end_q[0]) &&
            (gold.u_ahead.aq_deadline_q[2] == mut.u_ahead.aq_deadline_q[0]) &&
            (gold.u_ahead.aq_row_q[2] == mut.u_ahead.aq_row_q[0]) &&
            (gold.u_ahead.aq_slot_q[2] == mut.u_ahead.aq_slot_q[0]) &&
            (gold.u_ahead.aq_stop_q[2] == mut.u_ahead.aq_stop_q[0]) &&
            (gold.u_ahead.aq_commit_q[2] == mut.u_ahead.aq_commit_q[0]);
      end
    end
    if (turn[1:0] == 2'd3) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[2] == mut.u_ahead.aq_valid_q[1]) && (gold.u_ahead.aq_dup_q[2] == mut.u_ahead.aq_dup_q[1]) &&
          (gold.u_ahead.aq_rows_q[2] == mut.u_ahead.aq_rows_q[1]) && (gold.u_ahead.aq_dest_q[2] == mut.u_ahead.aq_dest_q[1]);
      if ({1'b0, 2'd2 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[2] == mut.u_ahead.aq_start_q[1]) &&
            (gold.u_ahead.aq_end_q[2] == mut.u_ahead.aq_end_q[1]) &&
            (gold.u_ahead.aq_deadline_q[2] == mut.u_ahead.aq_deadline_q[1]) &&
            (gold.u_ahead.aq_row_q[2] == mut.u_ahead.aq_row_q[1]) &&
            (gold.u_ahead.aq_slot_q[2] == mut.u_ahead.aq_slot_q[1]) &&
            (gold.u_ahead.aq_stop_q[2] == mut.u_ahead.aq_stop_q[1]) &&
            (gold.u_ahead.aq_commit_q[2] == mut.u_ahead.aq_commit_q[1]);
      end
    end
    if (turn[1:0] == 2'd0) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[2] == mut.u_ahead.aq_valid_q[2]) && (gold.u_ahead.aq_dup_q[2] == mut.u_ahead.aq_dup_q[2]) &&
          (gold.u_ahead.aq_rows_q[2] == mut.u_ahead.aq_rows_q[2]) && (gold.u_ahead.aq_dest_q[2] == mut.u_ahead.aq_dest_q[2]);
      if ({1'b0, 2'd2 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[2] == mut.u_ahead.aq_start_q[2]) &&
            (gold.u_ahead.aq_end_q[2] == mut.u_ahead.aq_end_q[2]) &&
            (gold.u_ahead.aq_deadline_q[2] == mut.u_ahead.aq_deadline_q[2]) &&
            (gold.u_ahead.aq_row_q[2] == mut.u_ahead.aq_row_q[2]) &&
            (gold.u_ahead.aq_slot_q[2] == mut.u_ahead.aq_slot_q[2]) &&
            (gold.u_ahead.aq_stop_q[2] == mut.u_ahead.aq_stop_q[2]) &&
            (gold.u_ahead.aq_commit_q[2] == mut.u_ahead.aq_commit_q[2]);
      end
    end
    if (turn[1:0] == 2'd1) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[2] == mut.u_ahead.aq_valid_q[3]) && (gold.u_ahead.aq_dup_q[2] == mut.u_ahead.aq_dup_q[3]) &&
          (gold.u_ahead.aq_rows_q[2] == mut.u_ahead.aq_rows_q[3]) && (gold.u_ahead.aq_dest_q[2] == mut.u_ahead.aq_dest_q[3]);
      if ({1'b0, 2'd2 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[2] == mut.u_ahead.aq_start_q[3]) &&
            (gold.u_ahead.aq_end_q[2] == mut.u_ahead.aq_end_q[3]) &&
            (gold.u_ahead.aq_deadline_q[2] == mut.u_ahead.aq_deadline_q[3]) &&
            (gold.u_ahead.aq_row_q[2] == mut.u_ahead.aq_row_q[3]) &&
            (gold.u_ahead.aq_slot_q[2] == mut.u_ahead.aq_slot_q[3]) &&
            (gold.u_ahead.aq_stop_q[2] == mut.u_ahead.aq_stop_q[3]) &&
            (gold.u_ahead.aq_commit_q[2] == mut.u_ahead.aq_commit_q[3]);
      end
    end
    if (turn[1:0] == 2'd1) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[3] == mut.u_ahead.aq_valid_q[0]) && (gold.u_ahead.aq_dup_q[3] == mut.u_ahead.aq_dup_q[0]) &&
          (gold.u_ahead.aq_rows_q[3] == mut.u_ahead.aq_rows_q[0]) && (gold.u_ahead.aq_dest_q[3] == mut.u_ahead.aq_dest_q[0]);
      if ({1'b0, 2'd3 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[3] == mut.u_ahead.aq_start_q[0]) &&
            (gold.u_ahead.aq_end_q[3] == mut.u_ahead.aq_end_q[0]) &&
            (gold.u_ahead.aq_deadline_q[3] == mut.u_ahead.aq_deadline_q[0]) &&
            (gold.u_ahead.aq_row_q[3] == mut.u_ahead.aq_row_q[0]) &&
            (gold.u_ahead.aq_slot_q[3] == mut.u_ahead.aq_slot_q[0]) &&
            (gold.u_ahead.aq_stop_q[3] == mut.u_ahead.aq_stop_q[0]) &&
            (gold.u_ahead.aq_commit_q[3] == mut.u_ahead.aq_commit_q[0]);
      end
    end
    if (turn[1:0] == 2'd2) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[3] == mut.u_ahead.aq_valid_q[1]) && (gold.u_ahead.aq_dup_q[3] == mut.u_ahead.aq_dup_q[1]) &&
          (gold.u_ahead.aq_rows_q[3] == mut.u_ahead.aq_rows_q[1]) && (gold.u_ahead.aq_dest_q[3] == mut.u_ahead.aq_dest_q[1]);
      if ({1'b0, 2'd3 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[3] == mut.u_ahead.aq_start_q[1]) &&
            (gold.u_ahead.aq_end_q[3] == mut.u_ahead.aq_end_q[1]) &&
            (gold.u_ahead.aq_deadline_q[3] == mut.u_ahead.aq_deadline_q[1]) &&
            (gold.u_ahead.aq_row_q[3] == mut.u_ahead.aq_row_q[1]) &&
            (gold.u_ahead.aq_slot_q[3] == mut.u_ahead.aq_slot_q[1]) &&
            (gold.u_ahead.aq_stop_q[3] == mut.u_ahead.aq_stop_q[1]) &&
            (gold.u_ahead.aq_commit_q[3] == mut.u_ahead.aq_commit_q[1]);
      end
    end
    if (turn[1:0] == 2'd3) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[3] == mut.u_ahead.aq_valid_q[2]) && (gold.u_ahead.aq_dup_q[3] == mut.u_ahead.aq_dup_q[2]) &&
          (gold.u_ahead.aq_rows_q[3] == mut.u_ahead.aq_rows_q[2]) && (gold.u_ahead.aq_dest_q[3] == mut.u_ahead.aq_dest_q[2]);
      if ({1'b0, 2'd3 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[3] == mut.u_ahead.aq_start_q[2]) &&
            (gold.u_ahead.aq_end_q[3] == mut.u_ahead.aq_end_q[2]) &&
            (gold.u_ahead.aq_deadline_q[3] == mut.u_ahead.aq_deadline_q[2]) &&
            (gold.u_ahead.aq_row_q[3] == mut.u_ahead.aq_row_q[2]) &&
            (gold.u_ahead.aq_slot_q[3] == mut.u_ahead.aq_slot_q[2]) &&
            (gold.u_ahead.aq_stop_q[3] == mut.u_ahead.aq_stop_q[2]) &&
            (gold.u_ahead.aq_commit_q[3] == mut.u_ahead.aq_commit_q[2]);
      end
    end
    if (turn[1:0] == 2'd0) begin
      same_queue = same_queue && (gold.u_ahead.aq_valid_q[3] == mut.u_ahead.aq_valid_q[3]) && (gold.u_ahead.aq_dup_q[3] == mut.u_ahead.aq_dup_q[3]) &&
          (gold.u_ahead.aq_rows_q[3] == mut.u_ahead.aq_rows_q[3]) && (gold.u_ahead.aq_dest_q[3] == mut.u_ahead.aq_dest_q[3]);
      if ({1'b0, 2'd3 - gold.u_ahead.aq_head_q[1:0]} < count) begin
        same_queue = same_queue && (gold.u_ahead.aq_start_q[3] == mut.u_ahead.aq_start_q[3]) &&
            (gold.u_ahead.aq_end_q[3] == mut.u_ahead.aq_end_q[3]) &&
            (gold.u_ahead.aq_deadline_q[3] == mut.u_ahead.aq_deadline_q[3]) &&
            (gold.u_ahead.aq_row_q[3] == mut.u_ahead.aq_row_q[3]) &&
            (gold.u_ahead.aq_slot_q[3] == mut.u_ahead.aq_slot_q[3]) &&
            (gold.u_ahead.aq_stop_q[3] == mut.u_ahead.aq_stop_q[3]) &&
            (gold.u_ahead.aq_commit_q[3] == mut.u_ahead.aq_commit_q[3]);
      end
    end

    // the pristine phase, in which only the mutant may fetch and push, and only empty entries
    same_pristine = idle && !gold_fetching && (gold.u_ahead.aq_tail_q == gold.u_ahead.aq_head_q) &&
        !gold.lk_fire_q && !gold.hb_fire_q &&
        (gold.u_ahead.fe_commit_q == {NUM_COMMITS{1'b0}}) && (mut.u_ahead.fe_commit_q == {NUM_COMMITS{1'b0}}) &&
        !gold.u_ahead.fe_stop_q && !mut.u_ahead.fe_stop_q &&
        (gold.u_ahead.lk_ptr_q == gold.u_ahead.aq_head_q) && (gold.u_ahead.hb_ptr_q == gold.u_ahead.aq_head_q) &&
        (mut.u_ahead.aq_head_q == gold.u_ahead.aq_head_q) && (mut.u_ahead.lk_ptr_q == gold.u_ahead.aq_head_q) &&
        (mut.u_ahead.hb_ptr_q == gold.u_ahead.aq_head_q) && ((shift == 3'd0) || (shift == 3'd1)) &&
        ((mut_tokens & (mut_tokens - 5'd1)) == 5'd0) &&
        (!mut.u_ahead.fe_v_s2 || (gold.u_ahead.fe_entry_s2[NS_W+:P*SCHED_ENTRY_W] == {(P * SCHED_ENTRY_W) {1'b0}})) &&
        (!mut.u_ahead.fe_v_s3 || ((gold.u_ahead.fe_valid_s3 == {P{1'b0}}) && (gold.u_ahead.fe_dest_s3 == {(P * SCHED_ENTRY_W) {1'b0}}))) &&
        (!mut.u_ahead.fe_v_s4 || ((gold.u_ahead.fe_valid_s4 == {P{1'b0}}) && (gold.u_ahead.fe_dup_s4 == {P{1'b0}}) &&
                          (gold.u_ahead.fe_dest_s4 == {(P * SCHED_ENTRY_W) {1'b0}}))) &&
        (!mut.u_ahead.fe_v_s5 || ((gold.u_ahead.fe_rows_s5 == {NUM_DESTS{1'b0}}) && (gold.u_ahead.fe_valid_s5 == {P{1'b0}}) &&
                          (gold.u_ahead.fe_dup_s5 == {P{1'b0}}) && (gold.u_ahead.fe_dest_s5 == {(P * SCHED_ENTRY_W) {1'b0}})));
    same_pristine = same_pristine && (gold.u_ahead.aq_valid_q[0] == {P{1'b0}}) && (gold.u_ahead.aq_dup_q[0] == {P{1'b0}}) &&
        (gold.u_ahead.aq_rows_q[0] == {NUM_DESTS{1'b0}}) && (gold.u_ahead.aq_dest_q[0] == {(P * SCHED_ENTRY_W) {1'b0}});
    same_pristine = same_pristine && (mut.u_ahead.aq_valid_q[0] == {P{1'b0}}) && (mut.u_ahead.aq_dup_q[0] == {P{1'b0}}) &&
        (mut.u_ahead.aq_rows_q[0] == {NUM_DESTS{1'b0}}) && (mut.u_ahead.aq_dest_q[0] == {(P * SCHED_ENTRY_W) {1'b0}});
    same_pristine = same_pristine && (gold.u_ahead.aq_valid_q[1] == {P{1'b0}}) && (gold.u_ahead.aq_dup_q[1] == {P{1'b0}}) &&
        (gold.u_ahead.aq_rows_q[1] == {NUM_DESTS{1'b0}}) && (gold.u_ahead.aq_dest_q[1] == {(P * SCHED_ENTRY_W) {1'b0}});
    same_pristine = same_pristine && (mut.u_ahead.aq_valid_q[1] == {P{1'b0}}) && (mut.u_ahead.aq_dup_q[1] == {P{1'b0}}) &&
        (mut.u_ahead.aq_rows_q[1] == {NUM_DESTS{1'b0}}) && (mut.u_ahead.aq_dest_q[1] == {(P * SCHED_ENTRY_W) {1'b0}});
    same_pristine = same_pristine && (gold.u_ahead.aq_valid_q[2] == {P{1'b0}}) && (gold.u_ahead.aq_dup_q[2] == {P{1'b0}}) &&
        (gold.u_ahead.aq_rows_q[2] == {NUM_DESTS{1'b0}}) && (gold.u_ahead.aq_dest_q[2] == {(P * SCHED_ENTRY_W) {1'b0}});
    same_pristine = same_pristine && (mut.u_ahead.aq_valid_q[2] == {P{1'b0}}) && (mut.u_ahead.aq_dup_q[2] == {P{1'b0}}) &&
        (mut.u_ahead.aq_rows_q[2] == {NUM_DESTS{1'b0}}) && (mut.u_ahead.aq_dest_q[2] == {(P * SCHED_ENTRY_W) {1'b0}});
    same_pristine = same_pristine && (gold.u_ahead.aq_valid_q[3] == {P{1'b0}}) && (gold.u_ahead.aq_dup_q[3] == {P{1'b0}}) &&
        (gold.u_ahead.aq_rows_q[3] == {NUM_DESTS{1'b0}}) && (gold.u_ahead.aq_dest_q[3] == {(P * SCHED_ENTRY_W) {1'b0}});
    same_pristine = same_pristine && (mut.u_ahead.aq_valid_q[3] == {P{1'b0}}) && (mut.u_ahead.aq_dup_q[3] == {P{1'b0}}) &&
        (mut.u_ahead.aq_rows_q[3] == {NUM_DESTS{1'b0}}) && (mut.u_ahead.aq_dest_q[3] == {(P * SCHED_ENTRY_W) {1'b0}});
  end

  // RESET IN CYCLE 0
  // Both copies start from one arbitrary state, as two identical chips would.
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  always @(*) begin
    if (first) begin
      assume (!rst_n);
      assume (same_always && same_tables && same_alarms);
    end else begin
      assume (rst_n);
    end
  end

  // EQUAL OUTPUTS
  // The next slot is compared while it is locked, because the drain reads it only then.
  always @(*) begin
    if (!first) begin
      assert (gold_sched_commit_done == mut_sched_commit_done);
      assert (gold_sched_csr_rdata == mut_sched_csr_rdata);
      assert (gold_sched_csr_busy == mut_sched_csr_busy);
      assert (gold_sched_act_num_slots == mut_sched_act_num_slots);
      assert (gold_sched_act_epoch == mut_sched_act_epoch);
      assert (gold_sched_act_guard == mut_sched_act_guard);
      assert (gold_sched_act_remap == mut_sched_act_remap);
      assert (gold_sched_running == mut_sched_running);
      assert (gold_sched_slot == mut_sched_slot);
      assert (gold_sched_thr_load == mut_sched_thr_load);
      assert (gold_sched_drn_running == mut_sched_drn_running);
      assert (gold_sched_drn_boundary == mut_sched_drn_boundary);
      assert (gold_sched_drn_cur_valid == mut_sched_drn_cur_valid);
      assert (gold_sched_drn_cur_row == mut_sched_drn_cur_row);
      assert (gold_sched_drn_cur_end == mut_sched_drn_cur_end);
      assert (gold_sched_drn_cur_deadline == mut_sched_drn_cur_deadline);
      assert (gold_sched_drn_next_locked == mut_sched_drn_next_locked);
      assert (!gold_sched_drn_next_locked || (gold_sched_drn_next_valid == mut_sched_drn_next_valid));
      assert (!gold_sched_drn_next_locked || (gold_sched_drn_next_row == mut_sched_drn_next_row));
      assert (!gold_sched_drn_next_locked || (gold_sched_drn_next_start == mut_sched_drn_next_start));
      assert (!gold_sched_drn_next_locked || (gold_sched_drn_next_deadline == mut_sched_drn_next_deadline));
      assert (gold_sched_drn_hb_rows == mut_sched_drn_hb_rows);
      assert (gold_sched_drn_idle == mut_sched_drn_idle);
      assert (gold_sched_drn_start_hold == mut_sched_drn_start_hold);
      assert (gold_sched_ev_commit == mut_sched_ev_commit);
      assert (gold_sched_ev_dup_row == mut_sched_ev_dup_row);
`ifndef OUTPUTS_ONLY
      assert (same_always);
      assert (same_tables);
      assert (same_alarms);
      assert (pristine ? same_pristine : same_queue);
`endif
    end
  end

endmodule
