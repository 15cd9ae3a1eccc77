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
    rd_qm_cut_valid,
    rd_qm_cut_seq,
    qm_rd_cut_ready,
    qm_rd_tail_valid,
    qm_rd_tail_cell,
    qm_rd_tail_port,
    qm_rd_tail_class,
    rd_qm_tail_ready,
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
  input wire [O-1:0] rd_qm_cut_valid;
  input wire [O*SEQ_W-1:0] rd_qm_cut_seq;
  input wire [O-1:0] qm_rd_cut_ready;
  input wire [O-1:0] qm_rd_tail_valid;
  input wire [O*CELL_W-1:0] qm_rd_tail_cell;
  input wire [O*PORT_W-1:0] qm_rd_tail_port;
  input wire [O*CLASS_W-1:0] qm_rd_tail_class;
  input wire [O-1:0] rd_qm_tail_ready;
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
      reg cut_q;  // a close or a taken cut came since the open frame started
      reg taken_q;  // a cut was taken in the previous cycle
      reg [SEQ_W-1:0] taken_seq_q;
      reg gone_q;  // a cut was taken and no later request of its frame may be loaded
      reg [SEQ_W-1:0] gone_seq_q;
      wire cut_seq_hit = rd_qm_cut_valid[o] && (meta_seq == rd_qm_cut_seq[o*SEQ_W+:SEQ_W]);
      reg prev_valid_q;
      reg prev_ready_q;
      wire loaded = qm_rd_req_valid[o] && (!prev_valid_q || prev_ready_q);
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
          if (drn_close_req[o] || (rd_qm_cut_valid[o] && qm_rd_cut_ready[o])) begin
            cut_q <= 1'b1;
          end else if (fire && meta[META_SOP]) begin
            cut_q <= 1'b0;
          end
        end
      end

      // The request register may take one more cell of a cut frame in the cycle the cut is taken.
      always @(posedge clk) begin
        if (!rst_n) begin
          prev_valid_q <= 1'b0;
          prev_ready_q <= 1'b0;
          taken_q <= 1'b0;
          gone_q <= 1'b0;
        end else begin
          prev_valid_q <= qm_rd_req_valid[o];
          prev_ready_q <= rd_qm_req_ready[o];
          taken_q <= rd_qm_cut_valid[o] && qm_rd_cut_ready[o];
          if (rd_qm_cut_valid[o] && qm_rd_cut_ready[o]) begin
            taken_seq_q <= rd_qm_cut_seq[o*SEQ_W+:SEQ_W];
          end
          if (taken_q) begin
            gone_q     <= 1'b1;
            gone_seq_q <= taken_seq_q;
          end else if (tbl_walk_valid[o] && (tbl_walk_seq[o*SEQ_W+:SEQ_W] == gone_seq_q)) begin
            gone_q <= 1'b0;
          end
        end
      end

      // CUT AND TAIL HANDSHAKES
      a_cut_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_qm_cut_valid[o] && !qm_rd_cut_ready[o] |=> rd_qm_cut_valid[o] && $stable(
          rd_qm_cut_seq[o*SEQ_W+:SEQ_W]
      ));

      a_tail_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          qm_rd_tail_valid[o] && !rd_qm_tail_ready[o] |=> qm_rd_tail_valid[o] && $stable(
          qm_rd_tail_cell[o*CELL_W+:CELL_W]
      ) && $stable(
          qm_rd_tail_port[o*PORT_W+:PORT_W]
      ) && $stable(
          qm_rd_tail_class[o*CLASS_W+:CLASS_W]
      ));

      a_cut_no_request :
      assert property (@(posedge clk) disable iff (!rst_n)
          gone_q && loaded |-> meta_seq != gone_seq_q);

      c_cut_taken :
      cover property (@(posedge clk) disable iff (!rst_n) rd_qm_cut_valid[o] && qm_rd_cut_ready[o]);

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
      ) && loaded |-> (rd_qm_busy_valid[o] && meta_seq == rd_qm_busy_seq[o*SEQ_W+:SEQ_W]) ||
          cut_seq_hit || (taken_q && meta_seq == taken_seq_q));
    end
  endgenerate

endmodule

bind htm_qm_walk htm_qm_walk_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DESTS(NUM_DESTS),
    .NUM_CELLS(NUM_CELLS),
    .NUM_BANKS(NUM_BANKS)
) u_qm_walk_sva (.*);

// Tail context of one walker: it frees only cells of the cut frame, each once, and all of them.
module htm_qm_walker_sva (
    clk,
    rst_n,
    frm_valid,
    frm_desc,
    frm_seq,
    req_valid,
    req_cell,
    req_meta,
    req_ready,
    cut_valid,
    cut_seq,
    handoff,
    park,
    tail_load,
    tail_sel,
    tail_seq_q,
    wc_idle,
    walk_active,
    walk_seq,
    tail_emit,
    tail_entry,
    tail_valid,
    tail_cell,
    tail_ready,
    walk_sel,
    wc_rd_valid,
    port_owner,
    lnk_rd_granted
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;
  parameter FRAME_SLOTS = 12;

  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OFFSET_W = $clog2(CELL_BYTES);
  localparam [LEN_W-1:0] CELL_ROUND = CELL_BYTES - 1;
  // A sanity bound on a tail's life. The tail yields the link ports and the free queue, so its
  // true time depends on the traffic around it.
  localparam TAIL_LIMIT = 8 * NUM_OUTPUTS * 144;

  /* verilator lint_off UNUSEDSIGNAL */
  input wire clk;
  input wire rst_n;
  input wire frm_valid;
  input wire [DESC_W-1:0] frm_desc;
  input wire [SEQ_W-1:0] frm_seq;
  input wire req_valid;
  input wire [CELL_W-1:0] req_cell;
  input wire [META_W-1:0] req_meta;
  input wire req_ready;
  input wire cut_valid;
  input wire [SEQ_W-1:0] cut_seq;
  input wire handoff;
  input wire park;
  input wire tail_load;
  input wire tail_sel;
  input wire [SEQ_W-1:0] tail_seq_q;
  input wire [1:0] wc_idle;
  input wire walk_active;
  input wire [SEQ_W-1:0] walk_seq;
  input wire tail_emit;
  input wire [CELL_W+META_W-1:0] tail_entry;
  input wire tail_valid;
  input wire [CELL_W-1:0] tail_cell;
  input wire tail_ready;
  input wire walk_sel;
  input wire [3:0] wc_rd_valid;
  input wire [1:0] port_owner;
  input wire [1:0] lnk_rd_granted;
  /* verilator lint_on UNUSEDSIGNAL */

  int frame_count;
  int id_of_seq[int];  // newest frame of each sequence number
  int len_of[int];
  bit req_cells[int][int];  // cells requested, by frame
  bit tail_cells[int];  // cells freed by the tail in this episode
  int parked[$];  // frames parked for the tail, in order
  bit ep_active;
  int ep_frame;
  int ep_cycles;
  wire [SEQ_W-1:0] req_seq = req_meta[META_SEQ_LSB+:SEQ_W];
  wire [CELL_W-1:0] tail_entry_cell = tail_entry[META_W+:CELL_W];

  function automatic int cells_of(int len);
    return (len + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  task automatic start_episode(int frame);
    a_handoff_idle :
    assert (!ep_active)
    else $error("tail handed a frame while busy");
    ep_active = 1;
    ep_cycles = 0;
    ep_frame  = frame;
    tail_cells.delete();
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      ep_active   = 0;
      ep_cycles   = 0;
      frame_count = 0;
      id_of_seq.delete();
      len_of.delete();
      req_cells.delete();
      tail_cells.delete();
      parked.delete();
    end else begin
      if (req_valid && req_ready && id_of_seq.exists(int'(req_seq)))
        req_cells[id_of_seq[int'(req_seq)]][int'(req_cell)] = 1;
      // Cells of a later frame may sit behind the cut frame's cells in the queues handed over, and
      // they are dropped there, since that frame is rewound by the close that follows the cut.
      if (tail_emit) begin
        a_tail_seq :
        assert (ep_active && tail_entry[META_SEQ_LSB+:SEQ_W] == tail_seq_q)
        else
          $error(
              "tail frees cell 0x%0h of seq %0d, the cut frame is seq %0d",
              tail_entry_cell,
              tail_entry[META_SEQ_LSB+:SEQ_W],
              tail_seq_q
          );
        a_tail_once :
        assert (!tail_cells.exists(
            int'(tail_entry_cell)
        ) && !(req_cells.exists(
            ep_frame
        ) && req_cells[ep_frame].exists(
            int'(tail_entry_cell)
        )))
        else $error("cell 0x%0h of the cut frame freed twice", tail_entry_cell);
        tail_cells[int'(tail_entry_cell)] = 1;
      end
      if (ep_active) begin
        ep_cycles++;
        a_tail_limit :
        assert (ep_cycles <= TAIL_LIMIT)
        else $error("tail of frame %0d not freed in %0d cycles", ep_frame, TAIL_LIMIT);
        // every cell of the frame left once, as a request, as the request still held, or from the
        // tail
        if (wc_idle[tail_sel]) begin
          int n_req;
          int n_held;
          n_req = req_cells.exists(ep_frame) ? req_cells[ep_frame].size() : 0;
          n_held = (req_valid && id_of_seq.exists(int'(req_seq)) &&
                    id_of_seq[int'(req_seq)] == ep_frame &&
                    !(req_cells.exists(ep_frame) && req_cells[ep_frame].exists(int'(req_cell))));
          a_tail_all :
          assert (n_req + n_held + tail_cells.size() == cells_of(len_of[ep_frame]))
          else
            $error(
                "cut frame %0d: %0d cells requested, %0d held and %0d freed by the tail, %0d in the frame",
                ep_frame,
                n_req,
                n_held,
                tail_cells.size(),
                cells_of(
                    len_of[ep_frame]
                )
            );
          ep_active = 0;
        end
      end
      if (handoff) start_episode(id_of_seq[int'(cut_seq)]);
      if (park) parked.push_back(id_of_seq[int'(cut_seq)]);
      if (tail_load) begin
        a_park_order :
        assert (parked.size() > 0)
        else $error("tail loaded with nothing parked");
        if (parked.size() > 0) start_episode(parked.pop_front());
      end
      if (frm_valid) begin
        frame_count++;
        id_of_seq[int'(frm_seq)] = frame_count;
        len_of[frame_count] = int'(frm_desc[DESC_LEN_LSB+:LEN_W]);
      end
    end
  end

  // LINK PORTS
  // The walking context has its chain port whenever it asks, except in the cycle after a grant.
  for (genvar c = 0; c < 2; c++) begin : g_port
    a_walk_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        wc_rd_valid[walk_sel*2+c] && !lnk_rd_granted[c] |-> port_owner[c] == walk_sel);
  end

  // A cut handed over after the walk had moved on to the next frame
  c_handoff_next_loaded :
  cover property (@(posedge clk) disable iff (!rst_n) handoff && !(walk_active && walk_seq == cut_seq));

  c_park :
  cover property (@(posedge clk) disable iff (!rst_n) park);

endmodule

bind htm_qm_walker htm_qm_walker_sva #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DESTS  (NUM_DESTS),
    .NUM_CELLS  (NUM_CELLS),
    .NUM_BANKS  (NUM_BANKS),
    .FRAME_SLOTS(FRAME_SLOTS)
) u_qm_walker_sva (.*);
