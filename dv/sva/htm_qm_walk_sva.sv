// Bound checker of htm_qm_walk: handshakes, request order per output, close.
module htm_qm_walk_sva (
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
    rd_qm_busy_valid,
    rd_qm_busy_seq,
    walk_frame_full
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  // Not every unit uses every shared definition.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam O = NUM_OUTPUTS;
  localparam P = NUM_PORTS;
  localparam NUM_SEQS = 1 << SEQ_W;
  localparam OFFSET_W = $clog2(CELL_BYTES);
  localparam [CBYTES_W-1:0] FULL_BYTES = CELL_BYTES;
  localparam [LEN_W-1:0] CELL_ROUND = CELL_BYTES - 1;

  /* verilator lint_off UNUSEDSIGNAL */
  input wire clk;
  input wire rst_n;
  input wire [P-1:0] ing_qm_link_valid;
  input wire [P*CELL_W-1:0] ing_qm_link_cell;
  input wire [P*CELL_W-1:0] ing_qm_link_next;
  input wire [P-1:0] qm_ing_link_ready;
  input wire [O-1:0] tbl_walk_valid;
  input wire [O*DESC_W-1:0] tbl_walk_desc;
  input wire [O*VOQ_W-1:0] tbl_walk_voq;
  input wire [O*SEQ_W-1:0] tbl_walk_seq;
  input wire [O-1:0] drn_close_req;
  input wire [O-1:0] qm_close_ack;
  input wire [O-1:0] qm_rd_req_valid;
  input wire [O*CELL_W-1:0] qm_rd_req_cell;
  input wire [O*META_W-1:0] qm_rd_req_meta;
  input wire [O-1:0] rd_qm_req_ready;
  input wire [O-1:0] rd_qm_busy_valid;
  input wire [O*SEQ_W-1:0] rd_qm_busy_seq;
  input wire [O-1:0] walk_frame_full;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic [CCNT_W-1:0] cells_of(input [LEN_W-1:0] len);
    /* verilator lint_off UNUSEDSIGNAL */
    reg [LEN_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      rounded  = len + CELL_ROUND;
      cells_of = rounded[OFFSET_W+:CCNT_W];
    end
  endfunction

  // Bytes of the last cell, the length less the full cells before it
  function automatic [CBYTES_W-1:0] tail_bytes_of(input [LEN_W-1:0] len);
    /* verilator lint_off UNUSEDSIGNAL */
    reg [LEN_W-1:0] rest;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      rest = len - {cells_of(len) - 1'b1, {OFFSET_W{1'b0}}};
      tail_bytes_of = rest[CBYTES_W-1:0];
    end
  endfunction

  // INGRESS HANDSHAKES
  genvar p;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_port
      a_link_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          ing_qm_link_valid[p] && !qm_ing_link_ready[p] |=> ing_qm_link_valid[p] &&
          $stable(
          ing_qm_link_cell[p*CELL_W+:CELL_W]
      ) && $stable(
          ing_qm_link_next[p*CELL_W+:CELL_W]
      ));
    end
  endgenerate

  // PER OUTPUT
  genvar o;
  generate
    for (o = 0; o < O; o = o + 1) begin : g_out
      wire [META_W-1:0] meta = qm_rd_req_meta[o*META_W+:META_W];
      wire [SEQ_W-1:0] meta_seq = meta[META_SEQ_LSB+:SEQ_W];
      wire fire = qm_rd_req_valid[o] && rd_qm_req_ready[o];
      reg [LEN_W-1:0] len_by_seq[0:NUM_SEQS-1];
      reg [VOQ_W-1:0] voq_by_seq[0:NUM_SEQS-1];
      reg [PORT_W-1:0] port_by_seq[0:NUM_SEQS-1];
      reg open_q;  // a frame has had its first cell requested and not its last
      reg [SEQ_W-1:0] open_seq_q;
      reg [CCNT_W-1:0] done_q;  // cells of the open frame requested
      reg cut_q;  // a close came since the open frame started
      wire [CCNT_W-1:0] index = meta[META_SOP] ? {CCNT_W{1'b0}} : done_q;
      wire [LEN_W-1:0] len = len_by_seq[meta_seq];
      wire [CCNT_W-1:0] cells = cells_of(len);
      wire last = (index + 1'b1) == cells;
      wire [CBYTES_W-1:0] bytes = last ? tail_bytes_of(len) : FULL_BYTES;
      wire start_ok = !meta[META_SOP] || !open_q || cut_q;
      wire cont_ok = meta[META_SOP] || (open_q && meta_seq == open_seq_q);
      wire                field_ok = (meta[META_EOP] == last) &&
                                     (meta[META_BYTES_LSB+:CBYTES_W] == bytes) &&
                                     (meta[META_VOQ_LSB+:VOQ_W] == voq_by_seq[meta_seq]) &&
                                     (meta[META_PORT_LSB+:PORT_W] == port_by_seq[meta_seq]) &&
                                     (index < cells);

      always @(posedge clk) begin
        if (tbl_walk_valid[o]) begin
          len_by_seq[tbl_walk_seq[o*SEQ_W+:SEQ_W]] <= tbl_walk_desc[o*DESC_W+DESC_LEN_LSB+:LEN_W];
          voq_by_seq[tbl_walk_seq[o*SEQ_W+:SEQ_W]] <= tbl_walk_voq[o*VOQ_W+:VOQ_W];
          port_by_seq[tbl_walk_seq[o*SEQ_W+:SEQ_W]] <= tbl_walk_desc[o*DESC_W+DESC_PORT_LSB+:PORT_W];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          open_q     <= 1'b0;
          open_seq_q <= {SEQ_W{1'b0}};
          done_q     <= {CCNT_W{1'b0}};
          cut_q      <= 1'b0;
        end else begin
          if (fire) begin
            open_q     <= !meta[META_EOP];
            open_seq_q <= meta_seq;
            done_q     <= index + 1'b1;
          end
          if (drn_close_req[o]) begin
            cut_q <= 1'b1;
          end else if (fire && meta[META_SOP]) begin
            cut_q <= 1'b0;
          end
        end
      end

      a_req_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          qm_rd_req_valid[o] && !rd_qm_req_ready[o] |=> qm_rd_req_valid[o] &&
          $stable(
          qm_rd_req_cell[o*CELL_W+:CELL_W]
      ) && $stable(
          qm_rd_req_meta[o*META_W+:META_W]
      ));

      a_req_start :
      assert property (@(posedge clk) disable iff (!rst_n) fire |-> start_ok);

      a_req_continue :
      assert property (@(posedge clk) disable iff (!rst_n) fire |-> cont_ok);

      a_req_fields :
      assert property (@(posedge clk) disable iff (!rst_n) fire |-> field_ok);

      a_queue_room :
      assert property (@(posedge clk) disable iff (!rst_n) tbl_walk_valid[o] |-> !walk_frame_full[o]);

      // The acknowledge is a flop, so it falls one cycle after the request.
      a_ack_in_close :
      assert property (@(posedge clk) disable iff (!rst_n) qm_close_ack[o] |-> $past(
          drn_close_req[o]
      ));

      a_ack_falls :
      assert property (@(posedge clk) disable iff (!rst_n) !drn_close_req[o] |=> !qm_close_ack[o]);

      a_ack_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          qm_close_ack[o] && drn_close_req[o] |=> qm_close_ack[o] || !drn_close_req[o]);

      // In a close, a request loaded after the close began is of the frame in progress.
      a_close_keep :
      assert property (@(posedge clk) disable iff (!rst_n) drn_close_req[o] && $past(
          drn_close_req[o]
      ) && qm_rd_req_valid[o] && (!$past(
          qm_rd_req_valid[o]
      ) || $past(
          rd_qm_req_ready[o]
      )) |-> rd_qm_busy_valid[o] && meta_seq == rd_qm_busy_seq[o*SEQ_W+:SEQ_W]);
    end
  endgenerate

endmodule

bind htm_qm_walk htm_qm_walk_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DESTS(NUM_DESTS),
    .NUM_CELLS(NUM_CELLS),
    .NUM_BANKS(NUM_BANKS)
) u_qm_walk_sva (.*);
