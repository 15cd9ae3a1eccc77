// Frame-link RAM banks and the per-output descriptor fetch lanes.
module htm_qm_flink (
    clk,
    rst_n,
    rst_wr_valid,
    enq_fire,
    enq_terms,
    wr_desc,
    rst_cell,
    enq_pretail,
    enq_tail,
    fetch_start,
    fetch_cell,
    fetch_voq,
    rst_voq,
    rst_block,
    fetch_busy_next,
    ret_row_hot,
    ret_class_hot,
    ret_voq,
    ret_desc,
    wq_stall_next
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  localparam ENQ_LANES = (NUM_PORTS + 1) / 2;
  localparam WR_LANES = ENQ_LANES + 1;
  localparam WR_RST = 0;  // write lane of the restore, enqueue lanes follow
  localparam PICK_W = 3 + ENQ_LANES;  // link cell source: pretail, tail, restore, enqueue lanes
  localparam [PICK_W-1:0] PICK_PRETAIL = 1;
  localparam [PICK_W-1:0] PICK_TAIL = 2;
  localparam [PICK_W-1:0] PICK_RST = 4;
  localparam [PICK_W-1:0] PICK_LANE0 = 8;
  localparam TERM_W = 5 + ENQ_LANES;  // head, next, third, dequeue, restore, earlier lanes
  localparam T_HV = 0;
  localparam T_NV = 1;
  localparam T_MORE = 2;
  localparam T_DISP = 3;
  localparam T_RST = 4;
  localparam T_EARLIER = 5;
  localparam O = NUM_OUTPUTS;
  localparam B_N = NUM_BANKS;

  input wire clk;
  input wire rst_n;

  // WRITES FROM THE TABLE, REGISTERED HERE
  input wire rst_wr_valid;
  input wire [ENQ_LANES-1:0] enq_fire;
  input wire [ENQ_LANES*TERM_W-1:0] enq_terms;  // looked-up flags and same-VOQ matches per lane
  input wire [WR_LANES*DESC_W-1:0] wr_desc;
  input wire [CELL_W-1:0] rst_cell;  // link entry of the restore write
  input wire [ENQ_LANES*CELL_W-1:0] enq_pretail;  // the VOQ's pretail and tail in the table
  input wire [ENQ_LANES*CELL_W-1:0] enq_tail;

  // FETCHES, ONE LANE PER OUTPUT
  input wire [O-1:0] fetch_start;
  input wire [O*CELL_W-1:0] fetch_cell;
  input wire [O*VOQ_W-1:0] fetch_voq;
  input wire [VOQ_W-1:0] rst_voq;
  output wire rst_block;  // a fetch of rst_voq waits or is granted
  output wire [O-1:0] fetch_busy_next;
  output wire [O*NUM_DESTS-1:0] ret_row_hot;  // row of ret_voq, one-hot
  output wire [O*NUM_CLASSES-1:0] ret_class_hot;  // its class, one-hot and gated by ret_valid
  output wire [O*VOQ_W-1:0] ret_voq;
  output wire [O*DESC_W-1:0] ret_desc;

  output wire wq_stall_next;

  // WRITE STAGE
  reg st_rst_valid_q;
  reg [ENQ_LANES-1:0] st_fire_q;
  reg [ENQ_LANES*TERM_W-1:0] st_terms_q;
  reg [WR_LANES*DESC_W-1:0] st_desc_q;
  reg [CELL_W-1:0] st_rst_cell_q;
  reg [ENQ_LANES*CELL_W-1:0] st_pretail_q;
  reg [ENQ_LANES*CELL_W-1:0] st_tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_rst_valid_q <= 1'b0;
      st_fire_q <= {ENQ_LANES{1'b0}};
    end else begin
      st_rst_valid_q <= rst_wr_valid;
      st_fire_q <= enq_fire;
    end
  end

  always @(posedge clk) begin
    st_terms_q <= enq_terms;
    st_desc_q <= wr_desc;
    st_rst_cell_q <= rst_cell;
    st_pretail_q <= enq_pretail;
    st_tail_q <= enq_tail;
  end

  // SPLICE CHAIN
  // A frame joining a VOQ of one or no frame goes into the table, and every later one writes the
  // link entry of the frame two ahead of it. The tail and pretail are followed as one-hot picks
  // of their sources: the VOQ's pretail or tail, the restored frame, or an earlier lane's frame.
  reg [WR_LANES-1:0] st_valid;
  reg [ENQ_LANES*PICK_W-1:0] st_pick;
  reg lane_hv_before;
  reg lane_nv_before;
  reg [PICK_W-1:0] lane_tail_before;
  reg [PICK_W-1:0] lane_pretail_before;
  integer l;
  integer j;

  always @* begin
    st_valid[WR_RST] = st_rst_valid_q;
    for (l = 0; l < ENQ_LANES; l = l + 1) begin
      lane_hv_before = st_terms_q[l*TERM_W+T_HV];
      lane_nv_before = st_terms_q[l*TERM_W+T_HV] && st_terms_q[l*TERM_W+T_NV];
      lane_tail_before = PICK_TAIL;
      lane_pretail_before = PICK_PRETAIL;

      // dequeue
      if (st_terms_q[l*TERM_W+T_DISP]) begin
        lane_hv_before = lane_nv_before;
        lane_nv_before = lane_nv_before && st_terms_q[l*TERM_W+T_MORE];
      end

      // restore
      if (st_terms_q[l*TERM_W+T_RST]) begin
        if (!lane_hv_before) begin
          lane_tail_before = PICK_RST;
        end else if (!lane_nv_before) begin
          lane_pretail_before = PICK_RST;
        end
        lane_nv_before = lane_hv_before;
        lane_hv_before = 1'b1;
      end

      // earlier lanes
      for (j = 0; j < l; j = j + 1) begin
        if (st_terms_q[l*TERM_W+T_EARLIER+j]) begin
          if (lane_hv_before) begin
            lane_pretail_before = lane_tail_before;
          end
          lane_nv_before   = lane_hv_before;
          lane_hv_before   = 1'b1;
          lane_tail_before = PICK_LANE0 << j;
        end
      end

      st_valid[WR_RST+1+l] = st_fire_q[l] && lane_nv_before;
      st_pick[l*PICK_W+:PICK_W] = lane_pretail_before;
    end
  end

  // LINK CELLS
  reg [WR_LANES*CELL_W-1:0] st_cell;
  reg [CELL_W-1:0] pick_cell;

  always @* begin
    st_cell[WR_RST*CELL_W+:CELL_W] = st_rst_cell_q;
    for (l = 0; l < ENQ_LANES; l = l + 1) begin
      pick_cell = ({CELL_W{st_pick[l*PICK_W]}} & st_pretail_q[l*CELL_W+:CELL_W]) |
          ({CELL_W{st_pick[l*PICK_W+1]}} & st_tail_q[l*CELL_W+:CELL_W]) |
          ({CELL_W{st_pick[l*PICK_W+2]}} & st_rst_cell_q);
      for (j = 0; j < l; j = j + 1) begin
        pick_cell = pick_cell | ({CELL_W{st_pick[l*PICK_W+3+j]}} &
            st_desc_q[(WR_RST+1+j)*DESC_W+DESC_FIRST_LSB+:CELL_W]);
      end
      st_cell[(WR_RST+1+l)*CELL_W+:CELL_W] = pick_cell;
    end
  end

  // FETCH LANES
  reg  [            O-1:0] fl_req_q;  // waiting for its bank
  reg  [            O-1:0] fl_ret_q;  // data returns this cycle
  reg  [     O*CELL_W-1:0] fl_cell_q;
  reg  [      O*VOQ_W-1:0] fl_voq_q;
  reg  [  O*NUM_DESTS-1:0] fl_row_hot_q;
  reg  [O*NUM_CLASSES-1:0] fl_class_hot_q;
  reg  [        O*B_N-1:0] fl_bank_hot_q;  // bank of the fetch, one-hot
  wire [            O-1:0] fl_grant;
  wire [            O-1:0] fl_rst_hit;
  wire [            O-1:0] ret_valid;

  genvar g;
  generate
    for (g = 0; g < O; g = g + 1) begin : g_lane
      assign fl_rst_hit[g] = fl_req_q[g] && (fl_voq_q[g*VOQ_W+:VOQ_W] == rst_voq);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fl_req_q[g] <= 1'b0;
          fl_ret_q[g] <= 1'b0;
        end else begin
          fl_ret_q[g] <= fl_grant[g];
          if (fetch_start[g]) begin
            fl_req_q[g] <= 1'b1;
          end else if (fl_grant[g]) begin
            fl_req_q[g] <= 1'b0;
          end
        end
      end

      // The fetch registers load in every cycle in which the lane holds no request, so the wide
      // enable of a fetch start stays off the path from the dispatch VOQ. A fetch always starts in
      // such a cycle, and a granted one is used only up to its data cycle.
      always @(posedge clk) begin
        if (!fl_req_q[g]) begin
          fl_cell_q[g*CELL_W+:CELL_W] <= fetch_cell[g*CELL_W+:CELL_W];
          fl_voq_q[g*VOQ_W+:VOQ_W]    <= fetch_voq[g*VOQ_W+:VOQ_W];
        end
      end

      // The VOQ of the return is decoded here, a cycle ahead, because it fans out to every entry.
      wire [  ROW_W-1:0] start_row = fetch_voq[g*VOQ_W+CLASS_W+:ROW_W];
      wire [CLASS_W-1:0] start_class = fetch_voq[g*VOQ_W+:CLASS_W];
      genvar k;
      for (k = 0; k < NUM_DESTS; k = k + 1) begin : g_row
        always @(posedge clk) begin
          if (!fl_req_q[g]) begin
            fl_row_hot_q[g*NUM_DESTS+k] <= (start_row == k);
          end
        end
      end
      // The bank is decoded here too, so that each bank's read requests, and the pop of its write
      // queue that waits for them, start from flops.
      for (k = 0; k < B_N; k = k + 1) begin : g_bank_hot
        always @(posedge clk) begin
          if (!fl_req_q[g]) begin
            fl_bank_hot_q[g*B_N+k] <= (fetch_cell[g*CELL_W+INDEX_W+:BANK_W] == k);
          end
        end
      end
      for (k = 0; k < NUM_CLASSES; k = k + 1) begin : g_class
        always @(posedge clk) begin
          if (!fl_req_q[g]) begin
            fl_class_hot_q[g*NUM_CLASSES+k] <= (start_class == k);
          end
        end
        assign ret_class_hot[g*NUM_CLASSES+k] = ret_valid[g] && fl_class_hot_q[g*NUM_CLASSES+k];
      end

      assign fetch_busy_next[g] = fetch_start[g] || (fl_req_q[g] && !fl_grant[g]);
      assign ret_valid[g] = fl_ret_q[g];
      assign ret_row_hot[g*NUM_DESTS+:NUM_DESTS] = fl_row_hot_q[g*NUM_DESTS+:NUM_DESTS];
    end
  endgenerate

  // BANKS
  wire [B_N-1:0] bank_stall;
  wire [B_N*DESC_W-1:0] bank_rd_desc;
  wire [B_N*O-1:0] bank_grant;
  wire [O*INDEX_W-1:0] fl_index;
  generate
    for (g = 0; g < O; g = g + 1) begin : g_index
      assign fl_index[g*INDEX_W+:INDEX_W] = fl_cell_q[g*CELL_W+:INDEX_W];
    end

    for (g = 0; g < B_N; g = g + 1) begin : g_bank
      wire [WR_LANES-1:0] bank_push;
      wire [WR_LANES*INDEX_W-1:0] bank_push_index;
      wire [O-1:0] bank_req;
      genvar k;

      for (k = 0; k < WR_LANES; k = k + 1) begin : g_push
        assign bank_push[k] = st_valid[k] && (st_cell[k*CELL_W+INDEX_W+:BANK_W] == g);
        assign bank_push_index[k*INDEX_W+:INDEX_W] = st_cell[k*CELL_W+:INDEX_W];
      end

      for (k = 0; k < O; k = k + 1) begin : g_req
        assign bank_req[k] = fl_req_q[k] && fl_bank_hot_q[k*B_N+g];
      end

      htm_qm_flink_bank #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_DESTS(NUM_DESTS),
          .NUM_CELLS(NUM_CELLS),
          .NUM_BANKS(NUM_BANKS)
      ) u_bank (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(bank_push),
          .push_index(bank_push_index),
          .push_desc (st_desc_q),
          .rd_req    (bank_req),
          .rd_index  (fl_index),
          .rd_grant  (bank_grant[g*O+:O]),
          .rd_desc   (bank_rd_desc[g*DESC_W+:DESC_W]),
          .bank_stall(bank_stall[g])
      );
    end
  endgenerate

  // GRANTS AND RETURN DATA
  reg [O-1:0] fl_grant_any;
  integer b;

  always @* begin
    fl_grant_any = {O{1'b0}};
    for (b = 0; b < B_N; b = b + 1) begin
      fl_grant_any = fl_grant_any | bank_grant[b*O+:O];
    end
  end

  assign fl_grant = fl_grant_any;

  generate
    for (g = 0; g < O; g = g + 1) begin : g_ret
      wire [BANK_W-1:0] ret_bank = fl_cell_q[g*CELL_W+INDEX_W+:BANK_W];
      assign ret_desc[g*DESC_W+:DESC_W] = bank_rd_desc[ret_bank*DESC_W+:DESC_W];
    end
  endgenerate

  assign ret_voq = fl_voq_q;
  assign wq_stall_next = |bank_stall;
  assign rst_block = |fl_rst_hit;

endmodule
