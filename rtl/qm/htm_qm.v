// Queue manager: the VOQ table and the cell walkers under one wrapper.
module htm_qm (
    clk,
    rst_n,
    timebase_ns,
    ing_qm_link_valid,
    ing_qm_link_cell,
    ing_qm_link_next,
    qm_ing_link_ready,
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
    drn_close_req,
    qm_close_ack,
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
    rd_qm_tail_ready
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  localparam P = NUM_PORTS;
  localparam O = NUM_OUTPUTS;

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] timebase_ns;

  // CELL LINKS
  input wire [P-1:0] ing_qm_link_valid;
  input wire [P*CELL_W-1:0] ing_qm_link_cell;
  input wire [P*CELL_W-1:0] ing_qm_link_next;
  output wire [P-1:0] qm_ing_link_ready;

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

  // CLOSE
  input wire [O-1:0] drn_close_req;
  output wire [O-1:0] qm_close_ack;

  // CELL READ REQUESTS
  output wire [O-1:0] qm_rd_req_valid;
  output wire [O*CELL_W-1:0] qm_rd_req_cell;
  output wire [O*META_W-1:0] qm_rd_req_meta;
  input wire [O-1:0] rd_qm_req_ready;
  output wire [O-1:0] qm_rd_first_valid;
  output wire [O*BANK_W-1:0] qm_rd_first_bank;
  input wire [O-1:0] rd_qm_busy_valid;
  input wire [O*SEQ_W-1:0] rd_qm_busy_seq;

  // CUT FRAMES AND THEIR TAILS
  input wire [O-1:0] rd_qm_cut_valid;
  input wire [O*SEQ_W-1:0] rd_qm_cut_seq;
  output wire [O-1:0] qm_rd_cut_ready;
  output wire [O-1:0] qm_rd_tail_valid;
  output wire [O*CELL_W-1:0] qm_rd_tail_cell;
  output wire [O*PORT_W-1:0] qm_rd_tail_port;
  output wire [O*CLASS_W-1:0] qm_rd_tail_class;
  input wire [O-1:0] rd_qm_tail_ready;

  // TABLE TO WALKERS
  wire [O-1:0] tbl_walk_valid;
  wire [O*DESC_W-1:0] tbl_walk_desc;
  wire [O*VOQ_W-1:0] tbl_walk_voq;
  wire [O*SEQ_W-1:0] tbl_walk_seq;

  // VOQ TABLE AND FRAME LINKS
  htm_qm_table #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .timebase_ns(timebase_ns),
      .ing_qm_enq_valid(ing_qm_enq_valid),
      .ing_qm_enq_voq(ing_qm_enq_voq),
      .ing_qm_enq_desc(ing_qm_enq_desc),
      .qm_ing_enq_ready(qm_ing_enq_ready),
      .drn_qm_disp_valid(drn_qm_disp_valid),
      .drn_qm_disp_voq(drn_qm_disp_voq),
      .drn_qm_disp_seq(drn_qm_disp_seq),
      .qm_drn_disp_ready(qm_drn_disp_ready),
      .qm_drn_disp_desc(qm_drn_disp_desc),
      .drn_qm_view_row(drn_qm_view_row),
      .qm_drn_view_head_valid(qm_drn_view_head_valid),
      .qm_drn_view_head_len(qm_drn_view_head_len),
      .qm_drn_view_head_ready(qm_drn_view_head_ready),
      .qm_drn_view_next_valid(qm_drn_view_next_valid),
      .qm_drn_view_next_len(qm_drn_view_next_len),
      .qm_nonempty(qm_nonempty),
      .drn_qm_scan_voq(drn_qm_scan_voq),
      .qm_drn_scan_stamp(qm_drn_scan_stamp),
      .drn_qm_rst_valid(drn_qm_rst_valid),
      .drn_qm_rst_voq(drn_qm_rst_voq),
      .drn_qm_rst_desc(drn_qm_rst_desc),
      .qm_drn_rst_ready(qm_drn_rst_ready),
      .tbl_walk_valid(tbl_walk_valid),
      .tbl_walk_desc(tbl_walk_desc),
      .tbl_walk_voq(tbl_walk_voq),
      .tbl_walk_seq(tbl_walk_seq)
  );

  // CELL LINKS AND WALKERS
  htm_qm_walk #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .ing_qm_link_valid(ing_qm_link_valid),
      .ing_qm_link_cell(ing_qm_link_cell),
      .ing_qm_link_next(ing_qm_link_next),
      .qm_ing_link_ready(qm_ing_link_ready),
      .tbl_walk_valid(tbl_walk_valid),
      .tbl_walk_desc(tbl_walk_desc),
      .tbl_walk_voq(tbl_walk_voq),
      .tbl_walk_seq(tbl_walk_seq),
      .drn_close_req(drn_close_req),
      .qm_close_ack(qm_close_ack),
      .qm_rd_req_valid(qm_rd_req_valid),
      .qm_rd_req_cell(qm_rd_req_cell),
      .qm_rd_req_meta(qm_rd_req_meta),
      .rd_qm_req_ready(rd_qm_req_ready),
      .qm_rd_first_valid(qm_rd_first_valid),
      .qm_rd_first_bank(qm_rd_first_bank),
      .rd_qm_busy_valid(rd_qm_busy_valid),
      .rd_qm_busy_seq(rd_qm_busy_seq),
      .rd_qm_cut_valid(rd_qm_cut_valid),
      .rd_qm_cut_seq(rd_qm_cut_seq),
      .qm_rd_cut_ready(qm_rd_cut_ready),
      .qm_rd_tail_valid(qm_rd_tail_valid),
      .qm_rd_tail_cell(qm_rd_tail_cell),
      .qm_rd_tail_port(qm_rd_tail_port),
      .qm_rd_tail_class(qm_rd_tail_class),
      .rd_qm_tail_ready(rd_qm_tail_ready)
  );

endmodule
