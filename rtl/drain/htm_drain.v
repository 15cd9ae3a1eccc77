// Drain of the VOQs onto the uplinks and the packet path, with fences, starvation and rewind.
module htm_drain (
    clk,
    rst_n,
    timebase_ns,
    circuit_ready,
    circuit_down,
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
    csr_sched_commit,
    csr_tpb,
    csr_overhead,
    csr_preselect_ns,
    csr_prio,
    csr_quantum,
    csr_starve_ns,
    drn_qm_disp_valid,
    drn_qm_disp_voq,
    drn_qm_disp_seq,
    qm_drn_disp_ready,
    qm_drn_disp_desc,
    drn_qm_view_row,
    qm_drn_view_head_valid,
    qm_drn_view_head_len,
    qm_drn_view_head_ready,
    qm_drn_view_next_valid,
    qm_drn_view_next_len,
    qm_nonempty,
    drn_qm_scan_voq,
    qm_drn_scan_stamp,
    drn_qm_rst_valid,
    drn_qm_rst_voq,
    drn_qm_rst_desc,
    qm_drn_rst_ready,
    drn_close_req,
    drn_close_trunc,
    drn_rd_down,
    drn_rd_start_ok,
    drn_rd_start_ok_seq,
    rd_drn_start,
    rd_drn_start_seq,
    rd_drn_retire,
    rd_drn_retire_seq,
    rd_drn_stall,
    rd_close_ack,
    drn_ev_rewind,
    drn_ev_starved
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
  localparam O = NUM_OUTPUTS;
  localparam REL_W = 34;
  // The handback starts this much earlier to cover the path from the timebase to the start permission.
  localparam NUM_ENTRIES = 1 << SEQ_W;
  localparam TPB_W = 24;
  localparam OVH_W = 8;
  localparam NUM_MULTIPLES = 16;
  localparam MULT_W = 28;  // a 4-bit digit times the time per byte
  localparam STEP_W = 4;

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] timebase_ns;
  input wire [P-1:0] circuit_ready;
  input wire [P-1:0] circuit_down;
  input wire sched_drn_running;
  input wire sched_drn_boundary;
  input wire [P-1:0] sched_drn_cur_valid;
  input wire [P*ROW_W-1:0] sched_drn_cur_row;
  input wire [TIME_W-1:0] sched_drn_cur_end;
  input wire [TIME_W-1:0] sched_drn_cur_deadline;
  input wire sched_drn_next_locked;
  input wire [P-1:0] sched_drn_next_valid;
  input wire [P*ROW_W-1:0] sched_drn_next_row;
  input wire [TIME_W-1:0] sched_drn_next_start;
  input wire [TIME_W-1:0] sched_drn_next_deadline;
  input wire [NUM_DESTS-1:0] sched_drn_hb_rows;
  input wire sched_drn_idle;
  input wire sched_drn_start_hold;
  input wire csr_sched_commit;
  input wire [23:0] csr_tpb;
  input wire [7:0] csr_overhead;
  input wire [15:0] csr_preselect_ns;
  input wire [NUM_CLASSES*PRIO_W-1:0] csr_prio;
  input wire [NUM_CLASSES*QUANTUM_W-1:0] csr_quantum;
  input wire [NUM_CLASSES*NS_W-1:0] csr_starve_ns;
  output wire [O-1:0] drn_qm_disp_valid;
  output wire [O*VOQ_W-1:0] drn_qm_disp_voq;
  output wire [O*SEQ_W-1:0] drn_qm_disp_seq;
  input wire [O-1:0] qm_drn_disp_ready;
  input wire [O*DESC_W-1:0] qm_drn_disp_desc;
  output wire [O*ROW_W-1:0] drn_qm_view_row;
  input wire [O*NUM_CLASSES-1:0] qm_drn_view_head_valid;
  input wire [O*NUM_CLASSES*LEN_W-1:0] qm_drn_view_head_len;
  input wire [O*NUM_CLASSES-1:0] qm_drn_view_head_ready;
  input wire [O*NUM_CLASSES-1:0] qm_drn_view_next_valid;
  input wire [O*NUM_CLASSES*LEN_W-1:0] qm_drn_view_next_len;
  input wire [NUM_VOQS-1:0] qm_nonempty;
  output reg [VOQ_W-1:0] drn_qm_scan_voq;
  input wire [STAMP_W-1:0] qm_drn_scan_stamp;
  output reg drn_qm_rst_valid;
  output reg [VOQ_W-1:0] drn_qm_rst_voq;
  output reg [DESC_W-1:0] drn_qm_rst_desc;
  input wire qm_drn_rst_ready;
  output wire [O-1:0] drn_close_req;
  output wire [O-1:0] drn_close_trunc;
  output wire [P-1:0] drn_rd_down;
  output wire [O-1:0] drn_rd_start_ok;
  output wire [O*SEQ_W-1:0] drn_rd_start_ok_seq;
  input wire [O-1:0] rd_drn_start;
  input wire [O*SEQ_W-1:0] rd_drn_start_seq;
  input wire [O-1:0] rd_drn_retire;
  input wire [O*SEQ_W-1:0] rd_drn_retire_seq;
  input wire [O-1:0] rd_drn_stall;
  input wire [O-1:0] rd_close_ack;
  output reg [O-1:0] drn_ev_rewind;
  output reg drn_ev_starved;

  // TIME
  reg [TIME_W-1:0] drn_tb_q;
  reg [P-1:0] drn_ready_q;
  reg [P-1:0] drn_down_q;

  // QUANTA
  reg [NUM_CLASSES*QUANTUM_W-1:0] drn_quantum_q;
  reg drn_quantum_moved_q;  // drn_quantum_q took a new value at the last edge

  // PATH AND FENCES
  reg [NUM_VOQS-1:0] pkt_elig_q;
  reg [P*NUM_CLASSES-1:0] upl_blocked_q;
  reg pkt_hb_close_q;

  // UPLINK STATUS
  wire [P-1:0] upl_ctx_active;
  wire [P*ROW_W-1:0] upl_ctx_row;
  wire [P*NUM_CLASSES-1:0] upl_held;
  wire [O-1:0] rew_valid;
  wire [O*VOQ_W-1:0] rew_voq;
  wire [O*DESC_W-1:0] rew_desc;
  wire [O-1:0] rew_pop;

  // PACKET PATH STATUS
  wire pkt_probe_active;
  wire [ROW_W-1:0] pkt_probe_row;
  wire [NUM_ENTRIES-1:0] pkt_entry_valid;
  wire [NUM_ENTRIES*VOQ_W-1:0] pkt_entry_voq;
  wire [NUM_ENTRIES-1:0] pkt_entry_unstarted;

  // WIRE TIME TABLE
  reg [TPB_W+OVH_W-1:0] wt_cfg_q;
  reg [STEP_W-1:0] wt_step_q;  // multiple being built, zero once the table is complete
  reg [MULT_W-1:0] wt_acc_q;
  reg wt_flush_q;
  reg [MULT_W-1:0] wt_multiple_q[1:NUM_MULTIPLES-1];
  wire [NUM_MULTIPLES*MULT_W-1:0] wt_table;

  integer w;

  // Sequence numbers are tracked by order and reported for the checker. Times are used modulo 2^34 ns.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [O*SEQ_W-1:0] drn_start_seq_unused = rd_drn_start_seq;
  wire [O*SEQ_W-1:0] drn_retire_seq_unused = rd_drn_retire_seq;
  wire [TIME_W-1:0] drn_cur_end_unused = sched_drn_cur_end;
  wire [TIME_W-1:0] drn_cur_deadline_unused = sched_drn_cur_deadline;
  wire [TIME_W-1:0] drn_next_start_unused = sched_drn_next_start;
  wire [TIME_W-1:0] drn_next_deadline_unused = sched_drn_next_deadline;
  wire [15:0] drn_preselect_unused = csr_preselect_ns;
  wire [TIME_W-1:0] drn_tb_high_unused = drn_tb_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // TIME AND CIRCUIT EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drn_tb_q <= {TIME_W{1'b0}};
      drn_ready_q <= {P{1'b0}};
      drn_down_q <= {P{1'b0}};
    end else begin
      drn_tb_q <= timebase_ns;
      drn_ready_q <= circuit_ready;
      drn_down_q <= circuit_down;
    end
  end


  // QUANTA
  // The quanta are registered once for every output. The moved flag is high in the first cycle that shows new
  // quanta and drops the packet path's search of empty rounds. It also rises once after reset, before anything
  // is eligible.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drn_quantum_q <= {(NUM_CLASSES * QUANTUM_W) {1'b0}};
      drn_quantum_moved_q <= 1'b0;
    end else begin
      drn_quantum_q <= csr_quantum;
      drn_quantum_moved_q <= (csr_quantum != drn_quantum_q);
    end
  end

  // WIRE TIME TABLE
  // The wire time multiplies look up the multiples of TIME_PER_BYTE, which are rebuilt one per cycle after a
  // change. Every wire time cache is flushed until the table is complete.
  wire wt_change = (wt_cfg_q != {csr_tpb, csr_overhead});
  wire [MULT_W-1:0] wt_acc_next = wt_acc_q + {{(MULT_W - TPB_W) {1'b0}}, wt_cfg_q[OVH_W+:TPB_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_cfg_q   <= {(TPB_W + OVH_W) {1'b0}};
      wt_step_q  <= {{(STEP_W - 1) {1'b0}}, 1'b1};
      wt_acc_q   <= {MULT_W{1'b0}};
      wt_flush_q <= 1'b1;
    end else begin
      wt_cfg_q   <= {csr_tpb, csr_overhead};
      wt_flush_q <= wt_change || (wt_step_q != {STEP_W{1'b0}});
      if (wt_change) begin
        wt_step_q <= {{(STEP_W - 1) {1'b0}}, 1'b1};
        wt_acc_q  <= {MULT_W{1'b0}};
      end else if (wt_step_q != {STEP_W{1'b0}}) begin
        wt_step_q <= wt_step_q + 1'b1;
        wt_acc_q  <= wt_acc_next;
      end
    end
  end

  always @(posedge clk) begin
    if (!wt_change && (wt_step_q != {STEP_W{1'b0}})) begin
      wt_multiple_q[wt_step_q] <= wt_acc_next;
    end
  end

  genvar g;
  assign wt_table[MULT_W-1:0] = {MULT_W{1'b0}};
  generate
    for (g = 1; g < NUM_MULTIPLES; g = g + 1) begin : g_multiple
      assign wt_table[g*MULT_W+:MULT_W] = wt_multiple_q[g];
    end
  endgenerate

  // UPLINKS
  generate
    for (g = 0; g < P; g = g + 1) begin : g_uplink
      htm_drain_uplink #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_DESTS(NUM_DESTS),
          .NUM_CELLS(NUM_CELLS),
          .NUM_BANKS(NUM_BANKS)
      ) u_uplink (
          .clk                  (clk),
          .rst_n                (rst_n),
          .upl_tb               (timebase_ns[REL_W-1:0]),
          .upl_tb_q             (drn_tb_q[REL_W-1:0]),
          .sched_drn_running    (sched_drn_running),
          .sched_drn_boundary   (sched_drn_boundary),
          .upl_cur_valid        (sched_drn_cur_valid[g]),
          .upl_cur_row          (sched_drn_cur_row[g*ROW_W+:ROW_W]),
          .upl_cur_deadline     (sched_drn_cur_deadline[REL_W-1:0]),
          .sched_drn_next_locked(sched_drn_next_locked),
          .upl_next_valid       (sched_drn_next_valid[g]),
          .upl_next_row         (sched_drn_next_row[g*ROW_W+:ROW_W]),
          .upl_next_start       (sched_drn_next_start[REL_W-1:0]),
          .upl_next_deadline    (sched_drn_next_deadline[REL_W-1:0]),
          .upl_ready            (drn_ready_q[g]),
          .upl_down             (drn_down_q[g]),
          .upl_down_now         (circuit_down[g]),
          .upl_wire_table       (wt_table),
          .upl_wire_overhead    (wt_cfg_q[OVH_W-1:0]),
          .upl_wire_flush       (wt_flush_q),
          .csr_prio             (csr_prio),
          .csr_quantum          (drn_quantum_q),
          .upl_blocked          (upl_blocked_q[g*NUM_CLASSES+:NUM_CLASSES]),
          .upl_view_row         (drn_qm_view_row[g*ROW_W+:ROW_W]),
          .upl_view_head_valid  (qm_drn_view_head_valid[g*NUM_CLASSES+:NUM_CLASSES]),
          .upl_view_head_len    (qm_drn_view_head_len[g*NUM_CLASSES*LEN_W+:NUM_CLASSES*LEN_W]),
          .upl_view_head_ready  (qm_drn_view_head_ready[g*NUM_CLASSES+:NUM_CLASSES]),
          .upl_view_next_valid  (qm_drn_view_next_valid[g*NUM_CLASSES+:NUM_CLASSES]),
          .upl_view_next_len    (qm_drn_view_next_len[g*NUM_CLASSES*LEN_W+:NUM_CLASSES*LEN_W]),
          .upl_disp_valid       (drn_qm_disp_valid[g]),
          .upl_disp_voq         (drn_qm_disp_voq[g*VOQ_W+:VOQ_W]),
          .upl_disp_seq         (drn_qm_disp_seq[g*SEQ_W+:SEQ_W]),
          .upl_disp_ready       (qm_drn_disp_ready[g]),
          .upl_disp_desc        (qm_drn_disp_desc[g*DESC_W+:DESC_W]),
          .upl_start            (rd_drn_start[g]),
          .upl_retire           (rd_drn_retire[g]),
          .upl_stall            (rd_drn_stall[g]),
          .upl_close_ack        (rd_close_ack[g]),
          .upl_close_req        (drn_close_req[g]),
          .upl_close_trunc      (drn_close_trunc[g]),
          .upl_rd_down          (drn_rd_down[g]),
          .upl_start_ok         (drn_rd_start_ok[g]),
          .upl_start_ok_seq     (drn_rd_start_ok_seq[g*SEQ_W+:SEQ_W]),
          .upl_rew_valid        (rew_valid[g]),
          .upl_rew_voq          (rew_voq[g*VOQ_W+:VOQ_W]),
          .upl_rew_desc         (rew_desc[g*DESC_W+:DESC_W]),
          .upl_rew_pop          (rew_pop[g]),
          .upl_ctx_active       (upl_ctx_active[g]),
          .upl_ctx_row          (upl_ctx_row[g*ROW_W+:ROW_W]),
          .upl_held             (upl_held[g*NUM_CLASSES+:NUM_CLASSES])
      );
    end
  endgenerate

  // PACKET PATH
  // The packet path has no deadline and is stopped only by a handback, so it never truncates.
  /* verilator lint_off UNUSEDSIGNAL */
  wire pkt_stall_unused = rd_drn_stall[PKT_OUTPUT];
  /* verilator lint_on UNUSEDSIGNAL */

  // A COMMIT write that starts a schedule from idle stops packet-path starts from its access phase
  // on, ahead of its handback rows. The stop is formed from flops of htm_csr and htm_sched in a few
  // gates, because htm_rd uses the permission late in the cycle.
  wire pkt_start_ok;
  wire pkt_commit_stop = (csr_sched_commit && sched_drn_idle) || sched_drn_start_hold;

  assign drn_rd_start_ok[PKT_OUTPUT] = pkt_start_ok && !pkt_commit_stop;

  htm_drain_pkt #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_pkt (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_quantum        (drn_quantum_q),
      .csr_quantum_moved  (drn_quantum_moved_q),
      .pkt_elig           (pkt_elig_q),
      .pkt_hb_close       (pkt_hb_close_q),
      .pkt_view_row       (drn_qm_view_row[PKT_OUTPUT*ROW_W+:ROW_W]),
      .pkt_view_head_valid(qm_drn_view_head_valid[PKT_OUTPUT*NUM_CLASSES+:NUM_CLASSES]),
      .pkt_view_head_len  (qm_drn_view_head_len[PKT_OUTPUT*NUM_CLASSES*LEN_W+:NUM_CLASSES*LEN_W]),
      .pkt_view_head_ready(qm_drn_view_head_ready[PKT_OUTPUT*NUM_CLASSES+:NUM_CLASSES]),
      .pkt_view_next_valid(qm_drn_view_next_valid[PKT_OUTPUT*NUM_CLASSES+:NUM_CLASSES]),
      .pkt_view_next_len  (qm_drn_view_next_len[PKT_OUTPUT*NUM_CLASSES*LEN_W+:NUM_CLASSES*LEN_W]),
      .pkt_disp_valid     (drn_qm_disp_valid[PKT_OUTPUT]),
      .pkt_disp_voq       (drn_qm_disp_voq[PKT_OUTPUT*VOQ_W+:VOQ_W]),
      .pkt_disp_seq       (drn_qm_disp_seq[PKT_OUTPUT*SEQ_W+:SEQ_W]),
      .pkt_disp_ready     (qm_drn_disp_ready[PKT_OUTPUT]),
      .pkt_disp_desc      (qm_drn_disp_desc[PKT_OUTPUT*DESC_W+:DESC_W]),
      .pkt_start          (rd_drn_start[PKT_OUTPUT]),
      .pkt_retire         (rd_drn_retire[PKT_OUTPUT]),
      .pkt_close_ack      (rd_close_ack[PKT_OUTPUT]),
      .pkt_close_req      (drn_close_req[PKT_OUTPUT]),
      .pkt_start_ok       (pkt_start_ok),
      .pkt_start_ok_seq   (drn_rd_start_ok_seq[PKT_OUTPUT*SEQ_W+:SEQ_W]),
      .pkt_rew_valid      (rew_valid[PKT_OUTPUT]),
      .pkt_rew_voq        (rew_voq[PKT_OUTPUT*VOQ_W+:VOQ_W]),
      .pkt_rew_desc       (rew_desc[PKT_OUTPUT*DESC_W+:DESC_W]),
      .pkt_rew_pop        (rew_pop[PKT_OUTPUT]),
      .pkt_probe_active   (pkt_probe_active),
      .pkt_probe_row      (pkt_probe_row),
      .pkt_entry_valid    (pkt_entry_valid),
      .pkt_entry_voq      (pkt_entry_voq),
      .pkt_entry_unstarted(pkt_entry_unstarted)
  );

  assign drn_close_trunc[PKT_OUTPUT] = 1'b0;

  // FENCES
  htm_drain_fence #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_fence (
      .clk                 (clk),
      .rst_n               (rst_n),
      .drn_tb_q            (drn_tb_q[STAMP_SHIFT+:STAMP_W]),
      .sched_drn_cur_valid (sched_drn_cur_valid),
      .sched_drn_cur_row   (sched_drn_cur_row),
      .sched_drn_hb_rows   (sched_drn_hb_rows),
      .csr_starve_ns       (csr_starve_ns),
      .qm_nonempty         (qm_nonempty),
      .drn_qm_scan_voq     (drn_qm_scan_voq),
      .qm_drn_scan_stamp   (qm_drn_scan_stamp),
      .upl_ctx_active      (upl_ctx_active),
      .upl_ctx_row         (upl_ctx_row),
      .upl_held            (upl_held),
      .pkt_probe_active    (pkt_probe_active),
      .pkt_probe_row       (pkt_probe_row),
      .pkt_disp_pending    (drn_qm_disp_valid[PKT_OUTPUT]),
      .pkt_disp_row        (drn_qm_disp_voq[PKT_OUTPUT*VOQ_W+CLASS_W+:ROW_W]),
      .pkt_entry_valid     (pkt_entry_valid),
      .pkt_entry_voq       (pkt_entry_voq),
      .pkt_entry_unstarted (pkt_entry_unstarted),
      .fen_pkt_elig        (pkt_elig_q),
      .fen_upl_blocked     (upl_blocked_q),
      .fen_pkt_hb_close    (pkt_hb_close_q),
      .fen_ev_starved      (drn_ev_starved)
  );

  // RESTORES
  // One restore at a time, round robin over the outputs with rewinds pending.
  reg [OUT_W-1:0] rst_owner_q;
  wire [O-1:0] rst_grant;
  wire rst_xfer = drn_qm_rst_valid && qm_drn_rst_ready;
  wire rst_pick = !drn_qm_rst_valid && (|rew_valid);
  reg [OUT_W-1:0] rst_grant_index;

  htm_rr_arb #(
      .N(O)
  ) u_rst_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (rew_valid),
      .accept(rst_pick),
      .grant (rst_grant)
  );

  always @(*) begin
    rst_grant_index = {OUT_W{1'b0}};
    for (w = 0; w < O; w = w + 1) begin
      if (rst_grant[w]) begin
        rst_grant_index = w[OUT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drn_qm_rst_valid <= 1'b0;
      drn_qm_rst_voq <= {VOQ_W{1'b0}};
      drn_qm_rst_desc <= {DESC_W{1'b0}};
      rst_owner_q <= {OUT_W{1'b0}};
      drn_ev_rewind <= {O{1'b0}};
    end else begin
      drn_ev_rewind <= rew_pop;
      if (rst_xfer) begin
        drn_qm_rst_valid <= 1'b0;
      end
      if (rst_pick) begin
        drn_qm_rst_valid <= 1'b1;
        drn_qm_rst_voq <= rew_voq[rst_grant_index*VOQ_W+:VOQ_W];
        drn_qm_rst_desc <= rew_desc[rst_grant_index*DESC_W+:DESC_W];
        rst_owner_q <= rst_grant_index;
      end
    end
  end

  generate
    for (g = 0; g < O; g = g + 1) begin : g_pop
      assign rew_pop[g] = rst_xfer && (rst_owner_q == g[OUT_W-1:0]);
    end
  endgenerate

endmodule
