// VOQ table: enqueue, dequeue and restore lanes, views and the service-stamp scan.
module htm_qm_table (
    clk,
    rst_n,
    timebase_ns,
    ing_qm_enq_valid,
    ing_qm_enq_voq,
    ing_qm_enq_desc,
    qm_ing_enq_ready,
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
    tbl_walk_valid,
    tbl_walk_desc,
    tbl_walk_voq,
    tbl_walk_seq
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  localparam P = NUM_PORTS;
  localparam O = NUM_OUTPUTS;
  localparam ENQ_LANES = (P + 1) / 2;
  localparam DISP_LANES = O;
  localparam WR_LANES = ENQ_LANES + 1;
  localparam WR_RST = 0;  // write lane of the restore, enqueue lanes follow
  localparam TERM_W = 5 + ENQ_LANES;  // splice terms of an enqueue lane, see htm_qm_flink

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the stamp field of the time is kept
  input wire [TIME_W-1:0] timebase_ns;
  /* verilator lint_on UNUSEDSIGNAL */

  // ENQUEUE
  input wire [P-1:0] ing_qm_enq_valid;
  input wire [P*VOQ_W-1:0] ing_qm_enq_voq;
  input wire [P*DESC_W-1:0] ing_qm_enq_desc;
  output wire [P-1:0] qm_ing_enq_ready;

  // DISPATCH
  input wire [O-1:0] drn_qm_disp_valid;
  input wire [O*VOQ_W-1:0] drn_qm_disp_voq;
  input wire [O*SEQ_W-1:0] drn_qm_disp_seq;
  output wire [O-1:0] qm_drn_disp_ready;
  output wire [O*DESC_W-1:0] qm_drn_disp_desc;

  // VIEWS
  input wire [O*ROW_W-1:0] drn_qm_view_row;
  output wire [O*NUM_CLASSES-1:0] qm_drn_view_head_valid;
  output wire [O*NUM_CLASSES*LEN_W-1:0] qm_drn_view_head_len;
  output wire [O*NUM_CLASSES-1:0] qm_drn_view_head_ready;
  output wire [O*NUM_CLASSES-1:0] qm_drn_view_next_valid;
  output wire [O*NUM_CLASSES*LEN_W-1:0] qm_drn_view_next_len;
  output wire [NUM_VOQS-1:0] qm_nonempty;

  // SCAN
  input wire [VOQ_W-1:0] drn_qm_scan_voq;
  output wire [STAMP_W-1:0] qm_drn_scan_stamp;

  // RESTORE
  input wire drn_qm_rst_valid;
  input wire [VOQ_W-1:0] drn_qm_rst_voq;
  input wire [DESC_W-1:0] drn_qm_rst_desc;
  output wire qm_drn_rst_ready;

  // TO THE WALKERS
  output wire [O-1:0] tbl_walk_valid;
  output wire [O*DESC_W-1:0] tbl_walk_desc;
  output wire [O*VOQ_W-1:0] tbl_walk_voq;
  output wire [O*SEQ_W-1:0] tbl_walk_seq;

  // TABLE STATE
  wire [NUM_VOQS-1:0] ent_hv;
  wire [NUM_VOQS-1:0] ent_nv;
  wire [NUM_VOQS-1:0] ent_nr;
  wire [NUM_VOQS-1:0] ent_more;
  wire [NUM_VOQS*DESC_W-1:0] ent_head;
  wire [NUM_VOQS*DESC_W-1:0] ent_next;
  wire [NUM_VOQS*CELL_W-1:0] ent_tail;
  wire [NUM_VOQS*CELL_W-1:0] ent_pretail;
  wire [NUM_VOQS*STAMP_W-1:0] ent_stamp;

  // FETCH LANES
  wire [O-1:0] fetch_start;
  wire [O*CELL_W-1:0] fetch_cell;
  wire [O-1:0] fetch_busy_next;
  wire [O*NUM_DESTS-1:0] ret_row_hot;
  wire [O*NUM_CLASSES-1:0] ret_class_hot;
  wire [O*DESC_W-1:0] ret_desc;
  wire [O*VOQ_W-1:0] ret_voq;
  wire wq_stall_next;
  wire rst_block;

  // FRAME-LINK WRITES
  wire rst_wr_valid;
  wire [WR_LANES*DESC_W-1:0] wr_desc;
  wire [ENQ_LANES*CELL_W-1:0] enq_pretail;
  wire [ENQ_LANES*CELL_W-1:0] enq_tail;
  wire [ENQ_LANES*TERM_W-1:0] enq_terms;

  wire [STAMP_W-1:0] now_stamp = timebase_ns[STAMP_SHIFT+:STAMP_W];

  // PHASE AND READY
  // Ports of even index enqueue in even cycles and the others in odd cycles.
  reg tbl_phase_q;
  reg [P-1:0] enq_ready_q;
  reg [O-1:0] disp_ready_q;
  reg rst_ready_q;

  // A restore is taken only when no descriptor fetch of its VOQ can return in its cycle, so
  // both slots it shifts hold their descriptors. Ready is judged on the VOQ presented the cycle
  // before, and so falls for one cycle after every restore. Any dispatch of the VOQ counts, not
  // only one that starts a fetch, to keep the table lookup off this path.
  wire rst_fire = drn_qm_rst_valid && rst_ready_q;
  reg rst_disp_hit;
  integer d;

  always @* begin
    rst_disp_hit = 1'b0;
    for (d = 0; d < O; d = d + 1) begin
      if (drn_qm_disp_valid[d] && disp_ready_q[d] &&
          (drn_qm_disp_voq[d*VOQ_W+:VOQ_W] == drn_qm_rst_voq)) begin
        rst_disp_hit = 1'b1;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < P; g = g + 1) begin : g_enq_ready
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          enq_ready_q[g] <= 1'b0;
        end else begin
          enq_ready_q[g] <= (tbl_phase_q != (g % 2 == 1)) && !wq_stall_next;
        end
      end
    end

    for (g = 0; g < O; g = g + 1) begin : g_disp_ready
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          disp_ready_q[g] <= 1'b0;
        end else begin
          disp_ready_q[g] <= !fetch_busy_next[g];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_phase_q <= 1'b0;
      rst_ready_q <= 1'b0;
    end else begin
      tbl_phase_q <= ~tbl_phase_q;
      rst_ready_q <= drn_qm_rst_valid && !rst_fire && !rst_block && !rst_disp_hit && !wq_stall_next;
    end
  end

  assign qm_ing_enq_ready  = enq_ready_q;
  assign qm_drn_disp_ready = disp_ready_q;
  assign qm_drn_rst_ready  = rst_ready_q;

  // DISPATCH LANES
  // Every output has a lane of its own, so a dispatch is taken in any cycle.
  wire [DISP_LANES-1:0] disp_fire;
  wire [DISP_LANES*VOQ_W-1:0] disp_voq;

  generate
    for (g = 0; g < DISP_LANES; g = g + 1) begin : g_disp
      wire [VOQ_W-1:0] lane_voq = drn_qm_disp_voq[g*VOQ_W+:VOQ_W];
      wire lane_fire = drn_qm_disp_valid[g] && disp_ready_q[g];

      // table read
      wire [DESC_W-1:0] lane_head = ent_head[lane_voq*DESC_W+:DESC_W];

      assign disp_fire[g] = lane_fire;
      assign disp_voq[g*VOQ_W+:VOQ_W] = lane_voq;

      assign fetch_start[g] = lane_fire && ent_more[lane_voq];
      assign fetch_cell[g*CELL_W+:CELL_W] = lane_head[DESC_FIRST_LSB+:CELL_W];

      assign qm_drn_disp_desc[g*DESC_W+:DESC_W] = lane_head;
      assign tbl_walk_valid[g] = lane_fire;
      assign tbl_walk_desc[g*DESC_W+:DESC_W] = lane_head;
      assign tbl_walk_voq[g*VOQ_W+:VOQ_W] = lane_voq;
      assign tbl_walk_seq[g*SEQ_W+:SEQ_W] = drn_qm_disp_seq[g*SEQ_W+:SEQ_W];
    end
  endgenerate

  // RESTORE FRAME LINK
  // The restored frame takes the head's place in the interleaving, so its link entry names the
  // frame behind the old head. The drain dispatches nothing from a VOQ with a restore pending.
  wire rst_nv = ent_hv[drn_qm_rst_voq] && ent_nv[drn_qm_rst_voq];

  assign rst_wr_valid = rst_fire && rst_nv;
  assign wr_desc[WR_RST*DESC_W+:DESC_W] = ent_next[drn_qm_rst_voq*DESC_W+:DESC_W];

  // ENQUEUE LANES
  wire [ENQ_LANES-1:0] enq_fire;
  wire [ENQ_LANES*VOQ_W-1:0] enq_voq;
  wire [ENQ_LANES*DESC_W-1:0] enq_desc;

  generate
    for (g = 0; g < ENQ_LANES; g = g + 1) begin : g_enq
      localparam EVEN_PORT = 2 * g;
      localparam ODD_PORT = (2 * g + 1 < P) ? 2 * g + 1 : 2 * g;
      localparam HAS_ODD = (2 * g + 1 < P);

      wire lane_odd = tbl_phase_q && HAS_ODD;
      assign enq_fire[g] = tbl_phase_q ? (HAS_ODD && ing_qm_enq_valid[ODD_PORT] && enq_ready_q[ODD_PORT])
                                       : (ing_qm_enq_valid[EVEN_PORT] && enq_ready_q[EVEN_PORT]);
      assign enq_voq[g*VOQ_W+:VOQ_W] = lane_odd ? ing_qm_enq_voq[ODD_PORT*VOQ_W+:VOQ_W]
                                                : ing_qm_enq_voq[EVEN_PORT*VOQ_W+:VOQ_W];
      assign enq_desc[g*DESC_W+:DESC_W] = lane_odd ? ing_qm_enq_desc[ODD_PORT*DESC_W+:DESC_W]
                                                   : ing_qm_enq_desc[EVEN_PORT*DESC_W+:DESC_W];
    end

    // SPLICE TERMS
    // Lane g splices behind the VOQ as the dequeue, the restore and the lanes before it left it.
    // Only the looked-up flags of its VOQ and the matches with the other operations of the cycle
    // are formed here. The frame links register them and work out the splice chain, the write
    // valid and the pick of the link cell after their input flops, so no path runs from an
    // enqueue VOQ through the table lookup and the chain into a write-queue flop.
    for (g = 0; g < ENQ_LANES; g = g + 1) begin : g_splice
      wire [VOQ_W-1:0] lane_voq = enq_voq[g*VOQ_W+:VOQ_W];
      reg lane_disp_same;
      reg [ENQ_LANES-1:0] lane_earlier_same;
      integer j;

      always @* begin
        lane_disp_same = 1'b0;
        for (j = 0; j < DISP_LANES; j = j + 1) begin
          if (disp_fire[j] && (disp_voq[j*VOQ_W+:VOQ_W] == lane_voq)) begin
            lane_disp_same = 1'b1;
          end
        end
        lane_earlier_same = {ENQ_LANES{1'b0}};
        for (j = 0; j < g; j = j + 1) begin
          lane_earlier_same[j] = enq_fire[j] && (enq_voq[j*VOQ_W+:VOQ_W] == lane_voq);
        end
      end

      assign enq_terms[g*TERM_W+:TERM_W] = {
        lane_earlier_same,
        rst_fire && (drn_qm_rst_voq == lane_voq),
        lane_disp_same,
        ent_more[lane_voq],
        ent_nv[lane_voq],
        ent_hv[lane_voq]
      };
      assign wr_desc[(WR_RST+1+g)*DESC_W+:DESC_W] = enq_desc[g*DESC_W+:DESC_W];
      assign enq_pretail[g*CELL_W+:CELL_W] = ent_pretail[lane_voq*CELL_W+:CELL_W];
      assign enq_tail[g*CELL_W+:CELL_W] = ent_tail[lane_voq*CELL_W+:CELL_W];
    end
  endgenerate

  // HIT DECODE
  // Each operation's VOQ is decoded into a row and a class one-hot, so an entry takes its hit
  // from two narrow nets instead of comparing a broadcast VOQ.
  wire [DISP_LANES*NUM_DESTS-1:0] disp_row_hot;
  wire [DISP_LANES*NUM_CLASSES-1:0] disp_class_hot;
  wire [ENQ_LANES*NUM_DESTS-1:0] enq_row_hot;
  wire [ENQ_LANES*NUM_CLASSES-1:0] enq_class_hot;
  wire [NUM_DESTS-1:0] rst_row_hot;
  wire [NUM_CLASSES-1:0] rst_class_hot;

  generate
    for (g = 0; g < NUM_DESTS; g = g + 1) begin : g_row_hot
      genvar k;
      for (k = 0; k < DISP_LANES; k = k + 1) begin : g_disp
        assign disp_row_hot[k*NUM_DESTS+g] = (disp_voq[k*VOQ_W+CLASS_W+:ROW_W] == g);
      end
      for (k = 0; k < ENQ_LANES; k = k + 1) begin : g_enq
        assign enq_row_hot[k*NUM_DESTS+g] = (enq_voq[k*VOQ_W+CLASS_W+:ROW_W] == g);
      end
      assign rst_row_hot[g] = (drn_qm_rst_voq[CLASS_W+:ROW_W] == g);
    end

    for (g = 0; g < NUM_CLASSES; g = g + 1) begin : g_class_hot
      genvar k;
      for (k = 0; k < DISP_LANES; k = k + 1) begin : g_disp
        assign disp_class_hot[k*NUM_CLASSES+g] = disp_fire[k] && (disp_voq[k*VOQ_W+:CLASS_W] == g);
      end
      for (k = 0; k < ENQ_LANES; k = k + 1) begin : g_enq
        assign enq_class_hot[k*NUM_CLASSES+g] = enq_fire[k] && (enq_voq[k*VOQ_W+:CLASS_W] == g);
      end
      assign rst_class_hot[g] = rst_fire && (drn_qm_rst_voq[0+:CLASS_W] == g);
    end
  endgenerate

  // ENTRIES
  generate
    for (g = 0; g < NUM_VOQS; g = g + 1) begin : g_ent
      localparam ROW = g / NUM_CLASSES;
      localparam CLS = g % NUM_CLASSES;
      wire [O-1:0] ent_ret_hit;
      wire [DISP_LANES-1:0] ent_disp_hit;
      wire [ENQ_LANES-1:0] ent_enq_hit;
      genvar k;

      for (k = 0; k < O; k = k + 1) begin : g_ret
        assign ent_ret_hit[k] = ret_row_hot[k*NUM_DESTS+ROW] && ret_class_hot[k*NUM_CLASSES+CLS];
      end
      for (k = 0; k < DISP_LANES; k = k + 1) begin : g_disp
        assign ent_disp_hit[k] = disp_row_hot[k*NUM_DESTS+ROW] && disp_class_hot[k*NUM_CLASSES+CLS];
      end
      for (k = 0; k < ENQ_LANES; k = k + 1) begin : g_enq
        assign ent_enq_hit[k] = enq_row_hot[k*NUM_DESTS+ROW] && enq_class_hot[k*NUM_CLASSES+CLS];
      end

      htm_qm_entry #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_DESTS(NUM_DESTS),
          .NUM_CELLS(NUM_CELLS),
          .NUM_BANKS(NUM_BANKS)
      ) u_ent (
          .clk           (clk),
          .rst_n         (rst_n),
          .now_stamp     (now_stamp),
          .ret_hit       (ent_ret_hit),
          .ret_desc      (ret_desc),
          .disp_hit      (ent_disp_hit),
          .rst_hit       (rst_row_hot[ROW] && rst_class_hot[CLS]),
          .rst_desc      (drn_qm_rst_desc),
          .enq_hit       (ent_enq_hit),
          .enq_desc      (enq_desc),
          .ent_head_valid(ent_hv[g]),
          .ent_next_valid(ent_nv[g]),
          .ent_next_ready(ent_nr[g]),
          .ent_more      (ent_more[g]),
          .ent_head      (ent_head[g*DESC_W+:DESC_W]),
          .ent_next      (ent_next[g*DESC_W+:DESC_W]),
          .ent_tail      (ent_tail[g*CELL_W+:CELL_W]),
          .ent_pretail   (ent_pretail[g*CELL_W+:CELL_W]),
          .ent_stamp     (ent_stamp[g*STAMP_W+:STAMP_W])
      );
    end
  endgenerate

  // FRAME LINKS
  htm_qm_flink #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_flink (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_wr_valid   (rst_wr_valid),
      .enq_fire       (enq_fire),
      .enq_terms      (enq_terms),
      .wr_desc        (wr_desc),
      .rst_cell       (drn_qm_rst_desc[DESC_FIRST_LSB+:CELL_W]),
      .enq_pretail    (enq_pretail),
      .enq_tail       (enq_tail),
      .fetch_start    (fetch_start),
      .fetch_cell     (fetch_cell),
      .fetch_voq      (drn_qm_disp_voq),
      .rst_voq        (drn_qm_rst_voq),
      .rst_block      (rst_block),
      .fetch_busy_next(fetch_busy_next),
      .ret_row_hot    (ret_row_hot),
      .ret_class_hot  (ret_class_hot),
      .ret_voq        (ret_voq),
      .ret_desc       (ret_desc),
      .wq_stall_next  (wq_stall_next)
  );

  // VIEWS
  // Row registered in t-2, table read in t-1, output from flops in t. A descriptor fetch that
  // returns in t-1 is taken into the view at once instead of from the table a cycle later,
  // because the frame two behind a dispatch is on the round trip of one VOQ at line rate.
  reg [O*ROW_W-1:0] view_row_q;
  reg [O*NUM_CLASSES-1:0] view_hv_q;
  reg [O*NUM_CLASSES*LEN_W-1:0] view_hlen_q;
  reg [O*NUM_CLASSES-1:0] view_nv_q;
  reg [O*NUM_CLASSES*LEN_W-1:0] view_nlen_q;

  always @(posedge clk) begin
    view_row_q <= drn_qm_view_row;
  end

  generate
    for (g = 0; g < O * NUM_CLASSES; g = g + 1) begin : g_view
      localparam OUT = g / NUM_CLASSES;
      localparam CLS = g % NUM_CLASSES;
      /* verilator lint_off WIDTHTRUNC */
      // generate index narrowed to the class field
      localparam [CLASS_W-1:0] CLS_BITS = CLS;
      /* verilator lint_on WIDTHTRUNC */
      wire [VOQ_W-1:0] view_voq = {view_row_q[OUT*ROW_W+:ROW_W], CLS_BITS};
      reg view_ret_hit;
      reg [LEN_W-1:0] view_ret_len;
      integer k;

      // fetch return of this VOQ
      always @* begin
        view_ret_hit = 1'b0;
        view_ret_len = {LEN_W{1'b0}};
        for (k = 0; k < O; k = k + 1) begin
          if (ret_class_hot[k*NUM_CLASSES+CLS] &&
              (ret_voq[k*VOQ_W+CLASS_W+:ROW_W] == view_row_q[OUT*ROW_W+:ROW_W])) begin
            view_ret_hit = 1'b1;
            view_ret_len = view_ret_len | ret_desc[k*DESC_W+DESC_LEN_LSB+:LEN_W];
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          view_hv_q[g] <= 1'b0;
          view_nv_q[g] <= 1'b0;
        end else begin
          view_hv_q[g] <= ent_hv[view_voq];
          // a slot still being fetched has no length yet
          view_nv_q[g] <= ent_hv[view_voq] && ent_nv[view_voq] && (ent_nr[view_voq] || view_ret_hit);
        end
      end

      always @(posedge clk) begin
        view_hlen_q[g*LEN_W+:LEN_W] <= ent_head[view_voq*DESC_W+DESC_LEN_LSB+:LEN_W];
        view_nlen_q[g*LEN_W+:LEN_W] <= ent_nr[view_voq] ? ent_next[view_voq*DESC_W+DESC_LEN_LSB+:LEN_W]
                                                        : view_ret_len;
      end
    end
  endgenerate

  assign qm_drn_view_head_valid = view_hv_q;
  assign qm_drn_view_head_len   = view_hlen_q;
  // The head's descriptor is always in the table, so a head is ready as soon as it exists.
  assign qm_drn_view_head_ready = view_hv_q;
  assign qm_drn_view_next_valid = view_nv_q;
  assign qm_drn_view_next_len   = view_nlen_q;

  // NONEMPTY AND SCAN
  reg [NUM_VOQS-1:0] nonempty_q;
  reg [ STAMP_W-1:0] scan_stamp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= {NUM_VOQS{1'b0}};
    end else begin
      nonempty_q <= ent_hv;
    end
  end

  always @(posedge clk) begin
    scan_stamp_q <= ent_stamp[drn_qm_scan_voq*STAMP_W+:STAMP_W];
  end

  assign qm_nonempty = nonempty_q;
  assign qm_drn_scan_stamp = scan_stamp_q;

endmodule
