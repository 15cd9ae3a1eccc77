// Cell-link RAM with the per-output cell walkers.
module htm_qm_walk (
    clk,
    rst_n,
    ing_qm_link_valid,
    ing_qm_link_cell,
    ing_qm_link_next,
    qm_ing_link_ready,
    tbl_walk_valid,
    tbl_walk_desc,
    tbl_walk_voq,
    tbl_walk_seq,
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

  // Not every unit uses every shared definition.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CHAINS = 2;
  localparam NUM_READERS = CHAINS * NUM_OUTPUTS;

  input wire clk;
  input wire rst_n;

  // INGRESS
  input wire [NUM_PORTS-1:0] ing_qm_link_valid;
  input wire [NUM_PORTS*CELL_W-1:0] ing_qm_link_cell;
  input wire [NUM_PORTS*CELL_W-1:0] ing_qm_link_next;
  output wire [NUM_PORTS-1:0] qm_ing_link_ready;

  // DISPATCHES FROM THE TABLE
  input wire [NUM_OUTPUTS-1:0] tbl_walk_valid;
  input wire [NUM_OUTPUTS*DESC_W-1:0] tbl_walk_desc;
  input wire [NUM_OUTPUTS*VOQ_W-1:0] tbl_walk_voq;
  input wire [NUM_OUTPUTS*SEQ_W-1:0] tbl_walk_seq;

  // CLOSE
  input wire [NUM_OUTPUTS-1:0] drn_close_req;
  output wire [NUM_OUTPUTS-1:0] qm_close_ack;

  // CELL READ REQUESTS
  output wire [NUM_OUTPUTS-1:0] qm_rd_req_valid;
  output wire [NUM_OUTPUTS*CELL_W-1:0] qm_rd_req_cell;
  output wire [NUM_OUTPUTS*META_W-1:0] qm_rd_req_meta;
  input wire [NUM_OUTPUTS-1:0] rd_qm_req_ready;
  output wire [NUM_OUTPUTS-1:0] qm_rd_first_valid;
  output wire [NUM_OUTPUTS*BANK_W-1:0] qm_rd_first_bank;
  input wire [NUM_OUTPUTS-1:0] rd_qm_busy_valid;
  input wire [NUM_OUTPUTS*SEQ_W-1:0] rd_qm_busy_seq;

  // CUT FRAMES AND THEIR TAILS
  input wire [NUM_OUTPUTS-1:0] rd_qm_cut_valid;
  input wire [NUM_OUTPUTS*SEQ_W-1:0] rd_qm_cut_seq;
  output wire [NUM_OUTPUTS-1:0] qm_rd_cut_ready;
  output wire [NUM_OUTPUTS-1:0] qm_rd_tail_valid;
  output wire [NUM_OUTPUTS*CELL_W-1:0] qm_rd_tail_cell;
  output wire [NUM_OUTPUTS*PORT_W-1:0] qm_rd_tail_port;
  output wire [NUM_OUTPUTS*CLASS_W-1:0] qm_rd_tail_class;
  input wire [NUM_OUTPUTS-1:0] rd_qm_tail_ready;

  wire [          NUM_READERS-1:0] lnk_rd_valid;
  wire [          NUM_OUTPUTS-1:0] lnk_rd_first;
  wire [   NUM_READERS*CELL_W-1:0] lnk_rd_cell;
  wire [NUM_READERS*NUM_BANKS-1:0] lnk_rd_bank;
  wire [          NUM_READERS-1:0] lnk_rd_granted;
  wire [          NUM_READERS-1:0] lnk_rd_data_valid;
  wire [   NUM_READERS*CELL_W-1:0] lnk_rd_data;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          NUM_OUTPUTS-1:0] walk_frame_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // CELL-LINK RAM
  htm_qm_clink #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_clink (
      .clk              (clk),
      .rst_n            (rst_n),
      .ing_qm_link_valid(ing_qm_link_valid),
      .ing_qm_link_cell (ing_qm_link_cell),
      .ing_qm_link_next (ing_qm_link_next),
      .qm_ing_link_ready(qm_ing_link_ready),
      .lnk_rd_valid     (lnk_rd_valid),
      .lnk_rd_first     (lnk_rd_first),
      .lnk_rd_cell      (lnk_rd_cell),
      .lnk_rd_bank      (lnk_rd_bank),
      .lnk_rd_granted   (lnk_rd_granted),
      .lnk_rd_data_valid(lnk_rd_data_valid),
      .lnk_rd_data      (lnk_rd_data)
  );

  // OUTPUT WALKERS
  genvar o;
  generate
    for (o = 0; o < NUM_OUTPUTS; o = o + 1) begin : g_out
      htm_qm_walker #(
          .NUM_PORTS  (NUM_PORTS),
          .NUM_DESTS  (NUM_DESTS),
          .NUM_CELLS  (NUM_CELLS),
          .NUM_BANKS  (NUM_BANKS),
          .FRAME_SLOTS(DISP_MAX)
      ) u_walker (
          .clk              (clk),
          .rst_n            (rst_n),
          .frm_valid        (tbl_walk_valid[o]),
          .frm_desc         (tbl_walk_desc[o*DESC_W+:DESC_W]),
          .frm_voq          (tbl_walk_voq[o*VOQ_W+:VOQ_W]),
          .frm_seq          (tbl_walk_seq[o*SEQ_W+:SEQ_W]),
          .frm_full         (walk_frame_full[o]),
          .close_req        (drn_close_req[o]),
          .close_ack        (qm_close_ack[o]),
          .busy_valid       (rd_qm_busy_valid[o]),
          .busy_seq         (rd_qm_busy_seq[o*SEQ_W+:SEQ_W]),
          .cut_valid        (rd_qm_cut_valid[o]),
          .cut_seq          (rd_qm_cut_seq[o*SEQ_W+:SEQ_W]),
          .cut_ready        (qm_rd_cut_ready[o]),
          .req_valid        (qm_rd_req_valid[o]),
          .req_cell         (qm_rd_req_cell[o*CELL_W+:CELL_W]),
          .req_meta         (qm_rd_req_meta[o*META_W+:META_W]),
          .req_ready        (rd_qm_req_ready[o]),
          .first_valid      (qm_rd_first_valid[o]),
          .first_bank       (qm_rd_first_bank[o*BANK_W+:BANK_W]),
          .tail_valid       (qm_rd_tail_valid[o]),
          .tail_cell        (qm_rd_tail_cell[o*CELL_W+:CELL_W]),
          .tail_port        (qm_rd_tail_port[o*PORT_W+:PORT_W]),
          .tail_class       (qm_rd_tail_class[o*CLASS_W+:CLASS_W]),
          .tail_ready       (rd_qm_tail_ready[o]),
          .lnk_rd_valid     (lnk_rd_valid[o*CHAINS+:CHAINS]),
          .lnk_rd_first     (lnk_rd_first[o]),
          .lnk_rd_cell      (lnk_rd_cell[o*CHAINS*CELL_W+:CHAINS*CELL_W]),
          .lnk_rd_bank      (lnk_rd_bank[o*CHAINS*NUM_BANKS+:CHAINS*NUM_BANKS]),
          .lnk_rd_granted   (lnk_rd_granted[o*CHAINS+:CHAINS]),
          .lnk_rd_data_valid(lnk_rd_data_valid[o*CHAINS+:CHAINS]),
          .lnk_rd_data      (lnk_rd_data[o*CHAINS*CELL_W+:CHAINS*CELL_W])
      );
    end
  endgenerate

endmodule
