// Cell-link RAM with the per-output cell walkers and the reclaim walker.
module htm_qm_walk (
    clk,
    rst_n,
    ing_qm_link_valid,
    ing_qm_link_cell,
    ing_qm_link_next,
    qm_ing_link_ready,
    ing_qm_dis_valid,
    ing_qm_dis_desc,
    ing_qm_dis_class,
    qm_ing_dis_ready,
    qm_free_valid,
    qm_free_cell,
    qm_free_port,
    qm_free_class,
    ing_qm_free_ready,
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
    rd_qm_busy_valid,
    rd_qm_busy_seq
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
  localparam REC_WALKERS = 3;
  localparam REC_W = $clog2(REC_WALKERS);
  localparam NUM_READERS = CHAINS * (NUM_OUTPUTS + REC_WALKERS);  // reclaim chains last
  localparam REC_SLOTS = 2;  // discarded frames queued for each reclaim walker

  input wire clk;
  input wire rst_n;

  // INGRESS
  input wire [NUM_PORTS-1:0] ing_qm_link_valid;
  input wire [NUM_PORTS*CELL_W-1:0] ing_qm_link_cell;
  input wire [NUM_PORTS*CELL_W-1:0] ing_qm_link_next;
  output wire [NUM_PORTS-1:0] qm_ing_link_ready;
  input wire [NUM_PORTS-1:0] ing_qm_dis_valid;
  input wire [NUM_PORTS*DESC_W-1:0] ing_qm_dis_desc;
  input wire [NUM_PORTS*CLASS_W-1:0] ing_qm_dis_class;
  output wire [NUM_PORTS-1:0] qm_ing_dis_ready;

  // FREES
  output wire qm_free_valid;
  output wire [CELL_W-1:0] qm_free_cell;
  output wire [PORT_W-1:0] qm_free_port;
  output wire [CLASS_W-1:0] qm_free_class;
  input wire ing_qm_free_ready;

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
  input wire [NUM_OUTPUTS-1:0] rd_qm_busy_valid;
  input wire [NUM_OUTPUTS*SEQ_W-1:0] rd_qm_busy_seq;

  wire [          NUM_READERS-1:0] lnk_rd_valid;
  wire [   NUM_READERS*CELL_W-1:0] lnk_rd_cell;
  wire [NUM_READERS*NUM_BANKS-1:0] lnk_rd_bank;
  wire [          NUM_READERS-1:0] lnk_rd_granted;
  wire [          NUM_READERS-1:0] lnk_rd_data_valid;
  wire [   NUM_READERS*CELL_W-1:0] lnk_rd_data;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          NUM_OUTPUTS-1:0] walk_frame_full;
  wire [          REC_WALKERS-1:0] rec_frame_push;
  wire [               DESC_W-1:0] rec_frame_desc;
  wire [               META_W-1:0] rec_free_meta;
  wire [                REC_W-1:0] rec_free_walker;
  /* verilator lint_on UNUSEDSIGNAL */

  // The reclaim walker never closes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          REC_WALKERS-1:0] rec_close_ack;
  /* verilator lint_on UNUSEDSIGNAL */

  // CELL-LINK RAM
  htm_qm_clink #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DESTS  (NUM_DESTS),
      .NUM_CELLS  (NUM_CELLS),
      .NUM_BANKS  (NUM_BANKS),
      .REC_WALKERS(REC_WALKERS)
  ) u_clink (
      .clk              (clk),
      .rst_n            (rst_n),
      .ing_qm_link_valid(ing_qm_link_valid),
      .ing_qm_link_cell (ing_qm_link_cell),
      .ing_qm_link_next (ing_qm_link_next),
      .qm_ing_link_ready(qm_ing_link_ready),
      .lnk_rd_valid     (lnk_rd_valid),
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
          .req_valid        (qm_rd_req_valid[o]),
          .req_cell         (qm_rd_req_cell[o*CELL_W+:CELL_W]),
          .req_meta         (qm_rd_req_meta[o*META_W+:META_W]),
          .req_ready        (rd_qm_req_ready[o]),
          .lnk_rd_valid     (lnk_rd_valid[o*CHAINS+:CHAINS]),
          .lnk_rd_cell      (lnk_rd_cell[o*CHAINS*CELL_W+:CHAINS*CELL_W]),
          .lnk_rd_bank      (lnk_rd_bank[o*CHAINS*NUM_BANKS+:CHAINS*NUM_BANKS]),
          .lnk_rd_granted   (lnk_rd_granted[o*CHAINS+:CHAINS]),
          .lnk_rd_data_valid(lnk_rd_data_valid[o*CHAINS+:CHAINS]),
          .lnk_rd_data      (lnk_rd_data[o*CHAINS*CELL_W+:CHAINS*CELL_W])
      );
    end
  endgenerate

  // RECLAIM INTAKE
  // One discard is held per port, and one held discard a cycle moves to a
  // reclaim walker in round-robin order over the ports.
  reg [NUM_PORTS-1:0] hold_valid_q;
  reg [NUM_PORTS*DESC_W-1:0] hold_desc_q;
  reg [NUM_PORTS*CLASS_W-1:0] hold_class_q;
  reg [NUM_PORTS-1:0] dis_ready_q;
  wire [NUM_PORTS-1:0] hold_grant;
  wire [REC_WALKERS-1:0] rec_full;
  wire hold_move = (|hold_valid_q) && !(&rec_full);
  wire [NUM_PORTS-1:0] dis_take = ing_qm_dis_valid & dis_ready_q;
  wire [NUM_PORTS-1:0] hold_valid_next =
      dis_take | (hold_valid_q & ~(hold_move ? hold_grant : {NUM_PORTS{1'b0}}));
  reg [DESC_W-1:0] move_desc;
  reg [CLASS_W-1:0] move_class;
  integer i;

  htm_rr_arb #(
      .N(NUM_PORTS)
  ) u_hold_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (hold_valid_q),
      .accept(!(&rec_full)),
      .grant (hold_grant)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= {NUM_PORTS{1'b0}};
      dis_ready_q  <= {NUM_PORTS{1'b0}};
    end else begin
      hold_valid_q <= hold_valid_next;
      dis_ready_q  <= ~hold_valid_next;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (dis_take[i]) begin
        hold_desc_q[i*DESC_W+:DESC_W]    <= ing_qm_dis_desc[i*DESC_W+:DESC_W];
        hold_class_q[i*CLASS_W+:CLASS_W] <= ing_qm_dis_class[i*CLASS_W+:CLASS_W];
      end
    end
  end

  always @(*) begin
    move_desc  = {DESC_W{1'b0}};
    move_class = {CLASS_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (hold_grant[i]) begin
        move_desc  = move_desc | hold_desc_q[i*DESC_W+:DESC_W];
        move_class = move_class | hold_class_q[i*CLASS_W+:CLASS_W];
      end
    end
  end

  assign qm_ing_dis_ready = dis_ready_q;

  // RECLAIM WALKERS
  // One walker frees only two cells per link round trip, and link reads wait behind the output
  // walkers and the link writes at a busy bank. Three walkers keep enough reads in flight for
  // one free a cycle. A frame goes to the next walker with room in round-robin order, its class
  // rides in the class field of the VOQ, and a reclaim walker never sees a close.
  wire [REC_WALKERS-1:0] rec_pick;
  wire [REC_WALKERS-1:0] rec_push = hold_move ? rec_pick : {REC_WALKERS{1'b0}};
  wire [REC_WALKERS-1:0] rec_req_valid;
  wire [REC_WALKERS*CELL_W-1:0] rec_req_cell;
  wire [REC_WALKERS*META_W-1:0] rec_req_meta;
  wire [REC_WALKERS-1:0] rec_req_ready;

  htm_rr_arb #(
      .N(REC_WALKERS)
  ) u_rec_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (~rec_full),
      .accept(hold_move),
      .grant (rec_pick)
  );

  genvar k;
  generate
    for (k = 0; k < REC_WALKERS; k = k + 1) begin : g_rec
      localparam R = NUM_OUTPUTS + k;  // reader pair of this walker

      htm_qm_walker #(
          .NUM_PORTS  (NUM_PORTS),
          .NUM_DESTS  (NUM_DESTS),
          .NUM_CELLS  (NUM_CELLS),
          .NUM_BANKS  (NUM_BANKS),
          .FRAME_SLOTS(REC_SLOTS)
      ) u_reclaim (
          .clk              (clk),
          .rst_n            (rst_n),
          .frm_valid        (rec_push[k]),
          .frm_desc         (move_desc),
          .frm_voq          ({{ROW_W{1'b0}}, move_class}),
          .frm_seq          ({SEQ_W{1'b0}}),
          .frm_full         (rec_full[k]),
          .close_req        (1'b0),
          .close_ack        (rec_close_ack[k]),
          .busy_valid       (1'b0),
          .busy_seq         ({SEQ_W{1'b0}}),
          .req_valid        (rec_req_valid[k]),
          .req_cell         (rec_req_cell[k*CELL_W+:CELL_W]),
          .req_meta         (rec_req_meta[k*META_W+:META_W]),
          .req_ready        (rec_req_ready[k]),
          .lnk_rd_valid     (lnk_rd_valid[R*CHAINS+:CHAINS]),
          .lnk_rd_cell      (lnk_rd_cell[R*CHAINS*CELL_W+:CHAINS*CELL_W]),
          .lnk_rd_bank      (lnk_rd_bank[R*CHAINS*NUM_BANKS+:CHAINS*NUM_BANKS]),
          .lnk_rd_granted   (lnk_rd_granted[R*CHAINS+:CHAINS]),
          .lnk_rd_data_valid(lnk_rd_data_valid[R*CHAINS+:CHAINS]),
          .lnk_rd_data      (lnk_rd_data[R*CHAINS*CELL_W+:CHAINS*CELL_W])
      );
    end
  endgenerate

  // FREE PORT
  // The walkers' frees enter one register in round-robin order.
  reg free_valid_q;
  reg [CELL_W-1:0] free_cell_q;
  reg [META_W-1:0] free_meta_q;
  reg [REC_W-1:0] free_walker_q;
  wire free_open = !free_valid_q || ing_qm_free_ready;
  wire free_load = free_open && (|rec_req_valid);
  wire [REC_WALKERS-1:0] free_grant;
  reg [CELL_W-1:0] free_cell_pick;
  reg [META_W-1:0] free_meta_pick;
  reg [REC_W-1:0] free_walker_pick;

  htm_rr_arb #(
      .N(REC_WALKERS)
  ) u_free_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (rec_req_valid),
      .accept(free_open),
      .grant (free_grant)
  );

  assign rec_req_ready = free_open ? free_grant : {REC_WALKERS{1'b0}};

  always @(*) begin
    free_cell_pick   = {CELL_W{1'b0}};
    free_meta_pick   = {META_W{1'b0}};
    free_walker_pick = {REC_W{1'b0}};
    for (i = 0; i < REC_WALKERS; i = i + 1) begin
      if (free_grant[i]) begin
        free_cell_pick   = free_cell_pick | rec_req_cell[i*CELL_W+:CELL_W];
        free_meta_pick   = free_meta_pick | rec_req_meta[i*META_W+:META_W];
        free_walker_pick = free_walker_pick | i[REC_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
    end else begin
      if (free_load) begin
        free_valid_q <= 1'b1;
      end else if (ing_qm_free_ready) begin
        free_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (free_load) begin
      free_cell_q   <= free_cell_pick;
      free_meta_q   <= free_meta_pick;
      free_walker_q <= free_walker_pick;
    end
  end

  assign qm_free_valid   = free_valid_q;
  assign qm_free_cell    = free_cell_q;
  assign qm_free_port    = free_meta_q[META_PORT_LSB+:PORT_W];
  assign qm_free_class   = free_meta_q[META_VOQ_LSB+:CLASS_W];
  assign rec_frame_push  = rec_push;
  assign rec_frame_desc  = move_desc;
  assign rec_free_meta   = free_meta_q;
  assign rec_free_walker = free_walker_q;

endmodule
