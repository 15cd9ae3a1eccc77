// Rows of the slots inside the handback lead, which the packet path must hand back.
module htm_sched_hb (
    clk,
    rst_n,
    csr_remap_shadow,
    csr_epoch_shadow,
    act_remap,
    shadow_slot0,
    sch_tb,
    sch_hb_lead,
    sch_running,
    sch_active,
    sch_wait,
    sch_enter_wait,
    sch_start_time,
    sch_pop,
    sch_cur_rows,
    table_pending,
    lk_flush,
    aq_head,
    lk_ptr,
    hb_ptr,
    lk_present,
    lk_offset,
    hb_offset,
    lk_dest,
    queued_rows,
    sched_drn_hb_rows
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
  localparam REMAP_W = NUM_DESTS * ROW_W;
  localparam ENTRIES_W = P * SCHED_ENTRY_W;
  localparam AHEAD = 4;
  localparam AQ_IDX_W = 2;
  localparam AQ_PTR_W = AQ_IDX_W + 1;
  localparam [DEST_W:0] DEST_LIMIT = NUM_DESTS[DEST_W:0];
  localparam HALF_W = 32;
  localparam ALARM_W = 17;

  input wire clk;
  input wire rst_n;
  input wire [REMAP_W-1:0] csr_remap_shadow;
  input wire [TIME_W-1:0] csr_epoch_shadow;
  input wire [REMAP_W-1:0] act_remap;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLOT_ENTRY_W-1:0] shadow_slot0;  // the duration field is not used
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TIME_W-1:0] sch_tb;  // timebase, one cycle old
  input wire [ALARM_W-1:0] sch_hb_lead;  // HANDBACK_NS plus the margin
  input wire sch_running;
  input wire sch_active;
  input wire sch_wait;  // schedule committed, waiting for slot 0
  input wire sch_enter_wait;
  input wire [TIME_W-1:0] sch_start_time;  // start of slot 0 while waiting
  input wire sch_pop;
  input wire [NUM_DESTS-1:0] sch_cur_rows;
  input wire table_pending;  // schedule or remap commit pending and not yet decided
  input wire lk_flush;
  input wire [AQ_PTR_W-1:0] aq_head;
  input wire [AQ_PTR_W-1:0] lk_ptr;
  input wire [AQ_PTR_W-1:0] hb_ptr;
  input wire lk_present;
  input wire [AQ_PTR_W-1:0] lk_offset;
  input wire [AQ_PTR_W-1:0] hb_offset;
  input wire [ENTRIES_W-1:0] lk_dest;
  input wire [AHEAD*NUM_DESTS-1:0] queued_rows;
  output reg [NUM_DESTS-1:0] sched_drn_hb_rows;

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
  integer k;

  // HANDBACK ROWS
  // A commit decided inside the handback lead replaces queued slots. Until the new first slot
  // is inside the lead again, the rows it may serve come from the shadow slot 0 and from the
  // decided entry under the remap shadow, both kept ready in flops.
  always @(posedge clk) begin : cand_stage1
    reg [DEST_W-1:0] dest;
    reg [ENTRIES_W-1:0] lk_entries;
    lk_entries = lk_dest;
    for (u = 0; u < P; u = u + 1) begin
      dest = shadow_slot0[NS_W+u*SCHED_ENTRY_W+:DEST_W];
      cand_valid_e0_s1[u] <= shadow_slot0[NS_W+u*SCHED_ENTRY_W+DEST_W] && ({1'b0, dest} < DEST_LIMIT);
      cand_row_sh_s1[u*ROW_W+:ROW_W] <= csr_remap_shadow[dest[ROW_W-1:0]*ROW_W+:ROW_W];
      cand_row_act_s1[u*ROW_W+:ROW_W] <= act_remap[dest[ROW_W-1:0]*ROW_W+:ROW_W];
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
        cand_ptr_q <= lk_ptr;
      end else if (!sch_active || (hb_ptr - cand_ptr_q) == 3'd1 || (sch_pop && (cand_ptr_q == aq_head))) begin
        cand_active_q <= 1'b0;
      end
    end
  end

  // The decision comes a nanosecond after the handback point when the two leads are equal.
  wire cand_early = sch_running && (hb_offset > lk_offset) && table_pending;

  // START OF A SCHEDULE
  // Slot 0 of a schedule started from idle is queued some ten cycles after the commit and is
  // fetched again when a remap commit or a passed EPOCH moves it. Its candidate rows are handed
  // back from the commit on instead, while its start is inside the lead. The shadow EPOCH is
  // written two cycles or more before the COMMIT write, so the compare is current in time.
  reg [HALF_W:0] start_lo_s1;  // start less timebase, bits 31:0 and borrow
  reg [HALF_W-1:0] start_hi_s1;
  reg [HALF_W-1:0] start_tb_hi_s1;
  reg [ALARM_W-1:0] start_lead_s1;
  reg start_past_s2;  // the start is behind the timebase
  reg start_close_s2;  // the start is ahead by less than 2^32 ns
  reg start_lo_in_s2;  // bits 31:0 of the difference within the lead

  wire [TIME_W-1:0] start_time = sch_wait ? sch_start_time : csr_epoch_shadow;
  wire [HALF_W-1:0] start_hi_diff = start_hi_s1 - start_tb_hi_s1 - {{(HALF_W - 1) {1'b0}}, start_lo_s1[HALF_W]};

  always @(posedge clk) begin
    start_lo_s1 <= {1'b0, start_time[HALF_W-1:0]} - {1'b0, sch_tb[HALF_W-1:0]};
    start_hi_s1 <= start_time[TIME_W-1:HALF_W];
    start_tb_hi_s1 <= sch_tb[TIME_W-1:HALF_W];
    start_lead_s1 <= sch_hb_lead;
    start_past_s2 <= start_hi_diff[HALF_W-1];
    start_close_s2 <= (start_hi_diff == {HALF_W{1'b0}});
    start_lo_in_s2 <= (start_lo_s1[HALF_W-1:0] <= {{(HALF_W - ALARM_W) {1'b0}}, start_lead_s1});
  end

  wire start_near = start_past_s2 || (start_close_s2 && start_lo_in_s2);
  wire start_hold = (sch_wait || sch_enter_wait) && start_near;

  reg [NUM_DESTS-1:0] hb_queued;

  always @(*) begin
    hb_queued = {NUM_DESTS{1'b0}};
    for (k = 0; k < AHEAD; k = k + 1) begin
      if (k[AQ_PTR_W-1:0] < hb_offset) begin
        hb_queued = hb_queued | queued_rows[k*NUM_DESTS+:NUM_DESTS];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_drn_hb_rows <= {NUM_DESTS{1'b0}};
    end else begin
      sched_drn_hb_rows <= (sch_running ? sch_cur_rows : {NUM_DESTS{1'b0}}) |
          (sch_active ? hb_queued : {NUM_DESTS{1'b0}}) |
          ((cand_active_q || cand_early || start_hold) ? cand_rows_q : {NUM_DESTS{1'b0}});
    end
  end

endmodule
