// Read path: bank read scheduling, reorder buffers, egress framing and frees.
module htm_rd (
    clk,
    rst_n,
    qm_rd_req_valid,
    qm_rd_req_cell,
    qm_rd_req_meta,
    rd_qm_req_ready,
    qm_rd_first_valid,
    qm_rd_first_bank,
    rd_qm_busy_valid,
    rd_qm_busy_seq,
    rd_qm_cut_valid,
    rd_qm_cut_seq,
    qm_rd_cut_ready,
    qm_rd_tail_valid,
    qm_rd_tail_cell,
    qm_rd_tail_port,
    qm_rd_tail_class,
    rd_qm_tail_ready,
    ing_bank_wr_mask,
    rd_ing_bank_hold,
    rd_buf_rd_valid,
    rd_buf_rd_index,
    rd_buf_rd_out,
    rd_buf_rd_tag,
    buf_rd_ret_valid,
    buf_rd_ret_tag,
    buf_rd_ret_data,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tuser,
    m_axis_tvalid,
    m_axis_tready,
    pkt_axis_tdata,
    pkt_axis_tkeep,
    pkt_axis_tlast,
    pkt_axis_tuser,
    pkt_axis_tvalid,
    pkt_axis_tready,
    rd_free_valid,
    rd_free_cell,
    rd_free_port,
    rd_free_class,
    ing_rd_free_ready,
    drn_rd_start_ok,
    drn_rd_start_ok_seq,
    rd_drn_start,
    rd_drn_start_seq,
    rd_drn_retire,
    rd_drn_retire_seq,
    rd_drn_stall,
    drn_close_req,
    drn_close_trunc,
    drn_rd_down,
    qm_close_ack,
    rd_close_ack,
    rd_ev_tx_frame,
    rd_ev_tx_bytes,
    rd_ev_trunc
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  localparam P = NUM_PORTS;
  localparam O = NUM_OUTPUTS;
  localparam B = NUM_BANKS;
  localparam BYTES_W = 6;

  input wire clk;
  input wire rst_n;

  // QUEUE MANAGER
  input wire [O-1:0] qm_rd_req_valid;
  input wire [O*CELL_W-1:0] qm_rd_req_cell;
  input wire [O*META_W-1:0] qm_rd_req_meta;
  output wire [O-1:0] rd_qm_req_ready;
  input wire [O-1:0] qm_rd_first_valid;
  input wire [O*BANK_W-1:0] qm_rd_first_bank;
  output wire [O-1:0] rd_qm_busy_valid;
  output wire [O*SEQ_W-1:0] rd_qm_busy_seq;
  output wire [O-1:0] rd_qm_cut_valid;
  output wire [O*SEQ_W-1:0] rd_qm_cut_seq;
  input wire [O-1:0] qm_rd_cut_ready;
  input wire [O-1:0] qm_rd_tail_valid;
  input wire [O*CELL_W-1:0] qm_rd_tail_cell;
  input wire [O*PORT_W-1:0] qm_rd_tail_port;
  input wire [O*CLASS_W-1:0] qm_rd_tail_class;
  output wire [O-1:0] rd_qm_tail_ready;

  // INGRESS BANK STATUS
  input wire [B-1:0] ing_bank_wr_mask;
  output wire [B-1:0] rd_ing_bank_hold;

  // BUFFER
  output wire [B-1:0] rd_buf_rd_valid;
  output wire [B*INDEX_W-1:0] rd_buf_rd_index;
  output wire [B*OUT_W-1:0] rd_buf_rd_out;
  output wire [B*ROB_W-1:0] rd_buf_rd_tag;
  input wire [O-1:0] buf_rd_ret_valid;
  input wire [O*ROB_W-1:0] buf_rd_ret_tag;
  input wire [O*CELL_DATA_W-1:0] buf_rd_ret_data;

  // UPLINKS
  output wire [P*BEAT_W-1:0] m_axis_tdata;
  output wire [P*KEEP_W-1:0] m_axis_tkeep;
  output wire [P-1:0] m_axis_tlast;
  output wire [P*TUSER_OUT_W-1:0] m_axis_tuser;
  output wire [P-1:0] m_axis_tvalid;
  input wire [P-1:0] m_axis_tready;

  // PACKET PATH
  output wire [BEAT_W-1:0] pkt_axis_tdata;
  output wire [KEEP_W-1:0] pkt_axis_tkeep;
  output wire pkt_axis_tlast;
  output wire [TUSER_OUT_W-1:0] pkt_axis_tuser;
  output wire pkt_axis_tvalid;
  input wire pkt_axis_tready;

  // FREES
  output wire [O-1:0] rd_free_valid;
  output wire [O*CELL_W-1:0] rd_free_cell;
  output wire [O*PORT_W-1:0] rd_free_port;
  output wire [O*CLASS_W-1:0] rd_free_class;
  input wire [O-1:0] ing_rd_free_ready;

  // DRAIN
  input wire [O-1:0] drn_rd_start_ok;
  input wire [O*SEQ_W-1:0] drn_rd_start_ok_seq;
  output wire [O-1:0] rd_drn_start;
  output wire [O*SEQ_W-1:0] rd_drn_start_seq;
  output wire [O-1:0] rd_drn_retire;
  output wire [O*SEQ_W-1:0] rd_drn_retire_seq;
  output wire [O-1:0] rd_drn_stall;
  input wire [O-1:0] drn_close_req;
  input wire [O-1:0] drn_close_trunc;
  input wire [P-1:0] drn_rd_down;
  input wire [O-1:0] qm_close_ack;
  output wire [O-1:0] rd_close_ack;

  // EVENTS
  output wire [O-1:0] rd_ev_tx_frame;
  output wire [O*BYTES_W-1:0] rd_ev_tx_bytes;
  output wire [O-1:0] rd_ev_trunc;

  genvar go;
  genvar gb;
  integer b;
  integer o;

  // EGRESS STREAMS OF ALL OUTPUTS
  wire [O*BEAT_W-1:0] rd_out_tdata;
  wire [O*KEEP_W-1:0] rd_out_tkeep;
  wire [O-1:0] rd_out_tlast;
  wire [O*TUSER_OUT_W-1:0] rd_out_tuser;
  wire [O-1:0] rd_out_tvalid;
  wire [O-1:0] rd_out_tready = {pkt_axis_tready, m_axis_tready};

  assign m_axis_tdata    = rd_out_tdata[P*BEAT_W-1:0];
  assign m_axis_tkeep    = rd_out_tkeep[P*KEEP_W-1:0];
  assign m_axis_tlast    = rd_out_tlast[P-1:0];
  assign m_axis_tuser    = rd_out_tuser[P*TUSER_OUT_W-1:0];
  assign m_axis_tvalid   = rd_out_tvalid[P-1:0];
  assign pkt_axis_tdata  = rd_out_tdata[PKT_OUTPUT*BEAT_W+:BEAT_W];
  assign pkt_axis_tkeep  = rd_out_tkeep[PKT_OUTPUT*KEEP_W+:KEEP_W];
  assign pkt_axis_tlast  = rd_out_tlast[PKT_OUTPUT];
  assign pkt_axis_tuser  = rd_out_tuser[PKT_OUTPUT*TUSER_OUT_W+:TUSER_OUT_W];
  assign pkt_axis_tvalid = rd_out_tvalid[PKT_OUTPUT];

  // The packet path has no circuit.
  wire [O-1:0] rd_out_down = {1'b0, drn_rd_down};

  // WRITES AT THE BANKS
  // A write on the buffer port reaches its bank BUF_WR_LAT cycles later and a read issued now reaches
  // it in the next cycle, so the write mask is delayed to the issue cycle that meets it.
  reg  [B-1:0] rd_wr_mask_d1;
  reg  [B-1:0] rd_wr_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wr_mask_d1 <= {B{1'b0}};
      rd_wr_busy    <= {B{1'b0}};
    end else begin
      rd_wr_mask_d1 <= ing_bank_wr_mask;
      rd_wr_busy    <= rd_wr_mask_d1;
    end
  end

  // CANDIDATES AND OFFERS
  wire [O-1:0] rd_cand_queue;
  wire [O-1:0] rd_cand_direct;
  wire [O*BANK_W-1:0] rd_cand_bank;
  wire [O*INDEX_W-1:0] rd_cand_index;
  wire [O*ROB_W-1:0] rd_cand_tag;
  wire [O-1:0] rd_req_hold;
  wire [O-1:0] rd_first_hold;
  reg [O*BANK_W-1:0] rd_req_bank;
  wire [B*O-1:0] rd_bank_cand_grant;
  wire [B*O-1:0] rd_bank_direct_grant;
  reg [O-1:0] rd_cand_accept;
  reg [O-1:0] rd_queued_issue;
  reg [O*ROB_W-1:0] rd_queued_tag;

  wire [B-1:0] rd_offer_valid;
  wire [B*OUT_W-1:0] rd_offer_out;
  reg [B-1:0] rd_issue;

  always @(*) begin
    rd_cand_accept = {O{1'b0}};
    for (b = 0; b < B; b = b + 1) begin
      rd_cand_accept = rd_cand_accept | rd_bank_cand_grant[b*O+:O] | rd_bank_direct_grant[b*O+:O];
    end
    for (o = 0; o < O; o = o + 1) begin
      rd_req_bank[o*BANK_W+:BANK_W] = qm_rd_req_cell[o*CELL_W+INDEX_W+:BANK_W];
    end
  end

  // OUTPUTS
  generate
    for (go = 0; go < O; go = go + 1) begin : g_out
      htm_rd_out #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_DESTS(NUM_DESTS),
          .NUM_CELLS(NUM_CELLS),
          .NUM_BANKS(NUM_BANKS)
      ) u_out (
          .clk                (clk),
          .rst_n              (rst_n),
          .qm_rd_req_valid    (qm_rd_req_valid[go]),
          .qm_rd_req_cell     (qm_rd_req_cell[go*CELL_W+:CELL_W]),
          .qm_rd_req_meta     (qm_rd_req_meta[go*META_W+:META_W]),
          .rd_qm_req_ready    (rd_qm_req_ready[go]),
          .rd_qm_busy_valid   (rd_qm_busy_valid[go]),
          .rd_qm_busy_seq     (rd_qm_busy_seq[go*SEQ_W+:SEQ_W]),
          .rd_qm_cut_valid    (rd_qm_cut_valid[go]),
          .rd_qm_cut_seq      (rd_qm_cut_seq[go*SEQ_W+:SEQ_W]),
          .qm_rd_cut_ready    (qm_rd_cut_ready[go]),
          .qm_rd_tail_valid   (qm_rd_tail_valid[go]),
          .qm_rd_tail_cell    (qm_rd_tail_cell[go*CELL_W+:CELL_W]),
          .qm_rd_tail_port    (qm_rd_tail_port[go*PORT_W+:PORT_W]),
          .qm_rd_tail_class   (qm_rd_tail_class[go*CLASS_W+:CLASS_W]),
          .rd_qm_tail_ready   (rd_qm_tail_ready[go]),
          .out_cand_queue     (rd_cand_queue[go]),
          .out_cand_direct    (rd_cand_direct[go]),
          .out_cand_bank      (rd_cand_bank[go*BANK_W+:BANK_W]),
          .out_cand_index     (rd_cand_index[go*INDEX_W+:INDEX_W]),
          .out_cand_tag       (rd_cand_tag[go*ROB_W+:ROB_W]),
          .out_req_hold       (rd_req_hold[go]),
          .qm_rd_first_valid  (qm_rd_first_valid[go]),
          .out_first_hold     (rd_first_hold[go]),
          .out_cand_accept    (rd_cand_accept[go]),
          .out_queued_issue   (rd_queued_issue[go]),
          .out_queued_tag     (rd_queued_tag[go*ROB_W+:ROB_W]),
          .buf_rd_ret_valid   (buf_rd_ret_valid[go]),
          .buf_rd_ret_tag     (buf_rd_ret_tag[go*ROB_W+:ROB_W]),
          .buf_rd_ret_data    (buf_rd_ret_data[go*CELL_DATA_W+:CELL_DATA_W]),
          .out_tdata          (rd_out_tdata[go*BEAT_W+:BEAT_W]),
          .out_tkeep          (rd_out_tkeep[go*KEEP_W+:KEEP_W]),
          .out_tlast          (rd_out_tlast[go]),
          .out_tuser          (rd_out_tuser[go*TUSER_OUT_W+:TUSER_OUT_W]),
          .out_tvalid         (rd_out_tvalid[go]),
          .out_tready         (rd_out_tready[go]),
          .rd_free_valid      (rd_free_valid[go]),
          .rd_free_cell       (rd_free_cell[go*CELL_W+:CELL_W]),
          .rd_free_port       (rd_free_port[go*PORT_W+:PORT_W]),
          .rd_free_class      (rd_free_class[go*CLASS_W+:CLASS_W]),
          .ing_rd_free_ready  (ing_rd_free_ready[go]),
          .drn_rd_start_ok    (drn_rd_start_ok[go]),
          .drn_rd_start_ok_seq(drn_rd_start_ok_seq[go*SEQ_W+:SEQ_W]),
          .rd_drn_start       (rd_drn_start[go]),
          .rd_drn_start_seq   (rd_drn_start_seq[go*SEQ_W+:SEQ_W]),
          .rd_drn_retire      (rd_drn_retire[go]),
          .rd_drn_retire_seq  (rd_drn_retire_seq[go*SEQ_W+:SEQ_W]),
          .rd_drn_stall       (rd_drn_stall[go]),
          .drn_close_req      (drn_close_req[go]),
          .drn_close_trunc    (drn_close_trunc[go]),
          .drn_rd_down        (rd_out_down[go]),
          .qm_close_ack       (qm_close_ack[go]),
          .rd_close_ack       (rd_close_ack[go]),
          .rd_ev_tx_frame     (rd_ev_tx_frame[go]),
          .rd_ev_tx_bytes     (rd_ev_tx_bytes[go*BYTES_W+:BYTES_W]),
          .rd_ev_trunc        (rd_ev_trunc[go])
      );
    end
  endgenerate

  // BANKS
  generate
    for (gb = 0; gb < B; gb = gb + 1) begin : g_bank
      htm_rd_bank #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_DESTS(NUM_DESTS),
          .NUM_CELLS(NUM_CELLS),
          .NUM_BANKS(NUM_BANKS),
          .BANK_ID  (gb)
      ) u_bank (
          .clk              (clk),
          .rst_n            (rst_n),
          .out_cand_queue   (rd_cand_queue),
          .out_cand_direct  (rd_cand_direct),
          .out_cand_bank    (rd_cand_bank),
          .out_cand_index   (rd_cand_index),
          .out_cand_tag     (rd_cand_tag),
          .out_req_hold     (rd_req_hold),
          .out_req_bank     (rd_req_bank),
          .out_first_hold   (rd_first_hold),
          .out_first_bank   (qm_rd_first_bank),
          .bank_cand_grant  (rd_bank_cand_grant[gb*O+:O]),
          .bank_direct_grant(rd_bank_direct_grant[gb*O+:O]),
          .bank_wr_busy     (rd_wr_busy[gb]),
          .bank_issue       (rd_issue[gb]),
          .bank_offer_valid (rd_offer_valid[gb]),
          .bank_offer_out   (rd_offer_out[gb*OUT_W+:OUT_W]),
          .bank_read_valid  (rd_buf_rd_valid[gb]),
          .bank_read_out    (rd_buf_rd_out[gb*OUT_W+:OUT_W]),
          .bank_read_index  (rd_buf_rd_index[gb*INDEX_W+:INDEX_W]),
          .bank_read_tag    (rd_buf_rd_tag[gb*ROB_W+:ROB_W]),
          .bank_hold        (rd_ing_bank_hold[gb])
      );
    end
  endgenerate

  // LANE ARBITRATION
  // Each output lane takes one queued read a cycle by round robin over the banks, and a refused bank
  // offers again. A lane takes no queued read while its output has a direct read, which owns the lane.
  wire [O*B-1:0] rd_lane_grant;

  generate
    for (go = 0; go < O; go = go + 1) begin : g_lane
      reg  [B-1:0] lane_req;
      wire [B-1:0] lane_rr_grant;

      always @(*) begin
        for (b = 0; b < B; b = b + 1) begin
          lane_req[b] = rd_offer_valid[b] && (rd_offer_out[b*OUT_W+:OUT_W] == go[OUT_W-1:0]);
        end
      end

      htm_rr_arb #(
          .N(B)
      ) u_lane_arb (
          .clk   (clk),
          .rst_n (rst_n),
          .req   (lane_req),
          .accept(!rd_cand_direct[go]),
          .grant (lane_rr_grant)
      );

      assign rd_lane_grant[go*B+:B] = rd_cand_direct[go] ? {B{1'b0}} : lane_rr_grant;
    end
  endgenerate

  always @(*) begin
    rd_issue = {B{1'b0}};
    for (o = 0; o < O; o = o + 1) begin
      rd_issue = rd_issue | rd_lane_grant[o*B+:B];
      rd_queued_issue[o] = |rd_lane_grant[o*B+:B];
      rd_queued_tag[o*ROB_W+:ROB_W] = {ROB_W{1'b0}};
      for (b = 0; b < B; b = b + 1) begin
        rd_queued_tag[o*ROB_W+:ROB_W] = rd_queued_tag[o*ROB_W+:ROB_W] |
            ({ROB_W{rd_lane_grant[o*B+b]}} & rd_buf_rd_tag[b*ROB_W+:ROB_W]);
      end
    end
  end

endmodule
