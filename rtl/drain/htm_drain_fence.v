// Per-VOQ path state, fences between outputs, starvation scan and handback.
module htm_drain_fence (
    clk,
    rst_n,
    drn_tb_q,
    sched_drn_cur_valid,
    sched_drn_cur_row,
    sched_drn_hb_rows,
    csr_starve_ns,
    qm_nonempty,
    drn_qm_scan_voq,
    qm_drn_scan_stamp,
    upl_ctx_active,
    upl_ctx_row,
    upl_held,
    pkt_probe_active,
    pkt_probe_row,
    pkt_disp_pending,
    pkt_disp_row,
    pkt_entry_valid,
    pkt_entry_voq,
    pkt_entry_unstarted,
    fen_pkt_elig,
    fen_upl_blocked,
    fen_pkt_hb_close,
    fen_ev_starved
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
  localparam NUM_ENTRIES = 1 << SEQ_W;
  localparam STARVE_W = NS_W - STAMP_SHIFT;

  input wire clk;
  input wire rst_n;
  input wire [STAMP_W-1:0] drn_tb_q;  // timebase in stamp units
  input wire [P-1:0] sched_drn_cur_valid;
  input wire [P*ROW_W-1:0] sched_drn_cur_row;
  input wire [NUM_DESTS-1:0] sched_drn_hb_rows;  // rows of slots inside the handback lead
  input wire [NUM_CLASSES*NS_W-1:0] csr_starve_ns;
  input wire [NUM_VOQS-1:0] qm_nonempty;
  output reg [VOQ_W-1:0] drn_qm_scan_voq;
  input wire [STAMP_W-1:0] qm_drn_scan_stamp;
  input wire [P-1:0] upl_ctx_active;
  input wire [P*ROW_W-1:0] upl_ctx_row;
  input wire [P*NUM_CLASSES-1:0] upl_held;
  input wire pkt_probe_active;
  input wire [ROW_W-1:0] pkt_probe_row;
  input wire pkt_disp_pending;  // a packet-path dispatch waits for its transfer
  input wire [ROW_W-1:0] pkt_disp_row;
  input wire [NUM_ENTRIES-1:0] pkt_entry_valid;
  input wire [NUM_ENTRIES*VOQ_W-1:0] pkt_entry_voq;
  input wire [NUM_ENTRIES-1:0] pkt_entry_unstarted;
  output reg [NUM_VOQS-1:0] fen_pkt_elig;
  output reg [P*NUM_CLASSES-1:0] fen_upl_blocked;
  output reg fen_pkt_hb_close;
  output reg fen_ev_starved;

  // PATH STATE
  reg [NUM_VOQS-1:0] fen_path_pkt;  // VOQ is served by the packet path
  reg [NUM_DESTS-1:0] fen_row_blocked;  // rows the packet path must not start

  // SCAN PIPELINE
  reg [VOQ_W-1:0] scan_voq_s1;
  reg [VOQ_W-1:0] scan_voq_s2;
  reg [STAMP_W-1:0] scan_stamp_s2;
  reg [STARVE_W-1:0] scan_bound_s2;
  reg scan_cand_s2;
  reg [VOQ_W-1:0] scan_voq_s3;
  reg [STAMP_W-1:0] scan_age_s3;
  reg [STARVE_W-1:0] scan_bound_s3;
  reg scan_cand_s3;

  // PACKET PATH HOLDS
  reg [P-1:0] pkt_holds;  // a probe or a dispatch of the row is in flight
  reg [P*NUM_CLASSES-1:0] pkt_holds_voq;  // the list holds a frame of the VOQ
  reg [P*NUM_CLASSES-1:0] path_clear;
  reg [NUM_DESTS-1:0] row_blocked_next;
  reg [P*NUM_CLASSES-1:0] upl_blocked_next;
  reg pkt_hb_close_next;
  reg scan_held_s1;
  reg [NUM_CLASSES-1:0] held_classes;

  integer u;
  integer o;
  integer e;
  integer v;

  wire [STAMP_W-1:0] scan_age_s2;
  wire [ROW_W-1:0] scan_row_s1 = scan_voq_s1[VOQ_W-1:CLASS_W];
  wire [CLASS_W-1:0] scan_class_s1 = scan_voq_s1[CLASS_W-1:0];
  wire [ROW_W-1:0] scan_row_s3 = scan_voq_s3[VOQ_W-1:CLASS_W];
  wire [NS_W-1:0] scan_starve_s1 = csr_starve_ns[scan_class_s1*NS_W+:NS_W];

  // ROWS AND FENCES
  always @(*) begin
    row_blocked_next = sched_drn_hb_rows;
    for (u = 0; u < P; u = u + 1) begin
      if (upl_ctx_active[u]) begin
        row_blocked_next[upl_ctx_row[u*ROW_W+:ROW_W]] = 1'b1;
      end
      if (sched_drn_cur_valid[u]) begin
        row_blocked_next[sched_drn_cur_row[u*ROW_W+:ROW_W]] = 1'b1;
      end
    end

    // another uplink still holds frames of the row
    upl_blocked_next = {P * NUM_CLASSES{1'b0}};
    for (u = 0; u < P; u = u + 1) begin
      upl_blocked_next[u*NUM_CLASSES+:NUM_CLASSES] =
          fen_path_pkt[upl_ctx_row[u*ROW_W+:ROW_W]*NUM_CLASSES+:NUM_CLASSES];
      for (o = 0; o < P; o = o + 1) begin
        if ((o != u) && (upl_ctx_row[o*ROW_W+:ROW_W] == upl_ctx_row[u*ROW_W+:ROW_W])) begin
          upl_blocked_next[u*NUM_CLASSES+:NUM_CLASSES] = upl_blocked_next[u*NUM_CLASSES+:NUM_CLASSES] |
              upl_held[o*NUM_CLASSES+:NUM_CLASSES];
        end
      end
    end

    // The packet path gives a VOQ back once its list holds none of the VOQ's frames. A frame of another
    // class of the row can wait for its return until long after the window, so the list is checked per VOQ.
    for (u = 0; u < P; u = u + 1) begin
      pkt_holds[u] = (pkt_probe_active && (pkt_probe_row == upl_ctx_row[u*ROW_W+:ROW_W])) ||
          (pkt_disp_pending && (pkt_disp_row == upl_ctx_row[u*ROW_W+:ROW_W]));
      pkt_holds_voq[u*NUM_CLASSES+:NUM_CLASSES] = {NUM_CLASSES{1'b0}};
      for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
        if (pkt_entry_valid[e] && (pkt_entry_voq[e*VOQ_W+CLASS_W+:ROW_W] == upl_ctx_row[u*ROW_W+:ROW_W])) begin
          pkt_holds_voq[u*NUM_CLASSES+{{(32 - CLASS_W) {1'b0}}, pkt_entry_voq[e*VOQ_W+:CLASS_W]}] = 1'b1;
        end
      end
      path_clear[u*NUM_CLASSES+:NUM_CLASSES] = {NUM_CLASSES{upl_ctx_active[u] && !pkt_holds[u]}} &
          ~pkt_holds_voq[u*NUM_CLASSES+:NUM_CLASSES];
    end

    pkt_hb_close_next = 1'b0;
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
      if (pkt_entry_unstarted[e] && fen_row_blocked[pkt_entry_voq[e*VOQ_W+CLASS_W+:ROW_W]]) begin
        pkt_hb_close_next = 1'b1;
      end
    end

    scan_held_s1 = 1'b0;
    for (u = 0; u < P; u = u + 1) begin
      held_classes = upl_held[u*NUM_CLASSES+:NUM_CLASSES];
      if ((upl_ctx_row[u*ROW_W+:ROW_W] == scan_row_s1) && held_classes[scan_class_s1]) begin
        scan_held_s1 = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fen_row_blocked <= {NUM_DESTS{1'b0}};
      fen_pkt_elig <= {NUM_VOQS{1'b0}};
      fen_upl_blocked <= {P * NUM_CLASSES{1'b0}};
      fen_pkt_hb_close <= 1'b0;
    end else begin
      fen_row_blocked  <= row_blocked_next;
      fen_upl_blocked  <= upl_blocked_next;
      fen_pkt_hb_close <= pkt_hb_close_next;
      for (v = 0; v < NUM_VOQS; v = v + 1) begin
        fen_pkt_elig[v] <= qm_nonempty[v] && fen_path_pkt[v] && !fen_row_blocked[v/NUM_CLASSES];
      end
    end
  end

  // STARVATION SCAN
  // One VOQ a cycle, the stamp returns one cycle after the address and is registered before its age is taken.
  htm_drain_add #(
      .WIDTH(STAMP_W)
  ) u_scan_age (
      .add_a(drn_tb_q),
      .add_b(~scan_stamp_s2),
      .add_cin(1'b1),
      .add_sum(scan_age_s2),
      /* verilator lint_off PINCONNECTEMPTY */
      .add_cout()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drn_qm_scan_voq <= {VOQ_W{1'b0}};
      scan_voq_s1 <= {VOQ_W{1'b0}};
      scan_voq_s2 <= {VOQ_W{1'b0}};
      scan_stamp_s2 <= {STAMP_W{1'b0}};
      scan_bound_s2 <= {STARVE_W{1'b0}};
      scan_cand_s2 <= 1'b0;
      scan_voq_s3 <= {VOQ_W{1'b0}};
      scan_age_s3 <= {STAMP_W{1'b0}};
      scan_bound_s3 <= {STARVE_W{1'b0}};
      scan_cand_s3 <= 1'b0;
    end else begin
      drn_qm_scan_voq <= drn_qm_scan_voq + 1'b1;
      scan_voq_s1 <= drn_qm_scan_voq;
      scan_voq_s2 <= scan_voq_s1;
      scan_stamp_s2 <= qm_drn_scan_stamp;
      scan_bound_s2 <= scan_starve_s1[NS_W-1:STAMP_SHIFT];
      scan_cand_s2 <= qm_nonempty[scan_voq_s1] && !fen_path_pkt[scan_voq_s1] && !scan_held_s1 &&
          (scan_starve_s1 != {NS_W{1'b0}});
      scan_voq_s3 <= scan_voq_s2;
      scan_age_s3 <= scan_age_s2;
      scan_bound_s3 <= scan_bound_s2;
      scan_cand_s3 <= scan_cand_s2;
    end
  end

  wire scan_starved = scan_cand_s3 && !fen_row_blocked[scan_row_s3] &&
      ({{(STARVE_W - STAMP_W) {1'b0}}, scan_age_s3} > scan_bound_s3);

  // PATH STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fen_path_pkt   <= {NUM_VOQS{1'b0}};
      fen_ev_starved <= 1'b0;
    end else begin
      fen_ev_starved <= scan_starved && !fen_path_pkt[scan_voq_s3];
      if (scan_starved) begin
        fen_path_pkt[scan_voq_s3] <= 1'b1;
      end
      for (u = 0; u < P; u = u + 1) begin
        for (v = 0; v < NUM_CLASSES; v = v + 1) begin
          if (path_clear[u*NUM_CLASSES+v]) begin
            fen_path_pkt[upl_ctx_row[u*ROW_W+:ROW_W]*NUM_CLASSES+v] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
