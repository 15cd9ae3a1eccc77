// Bound checker of the read path boundaries.
module htm_rd_sva (
    clk,
    rst_n,
    qm_rd_req_valid,
    rd_qm_req_ready,
    rd_qm_busy_valid,
    rd_qm_busy_seq,
    ing_bank_wr_mask,
    rd_buf_rd_valid,
    rd_buf_rd_out,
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
    rd_drn_retire,
    drn_close_req,
    qm_close_ack,
    rd_close_ack,
    rd_ev_tx_bytes,
    rd_offer_valid,
    rd_offer_out,
    rd_issue,
    rd_cand_direct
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
  localparam ERR_BIT = TUSER_OUT_W - 1;

  input wire clk;
  input wire rst_n;
  input wire [O-1:0] qm_rd_req_valid;
  input wire [O-1:0] rd_qm_req_ready;
  input wire [O-1:0] rd_qm_busy_valid;
  input wire [O*SEQ_W-1:0] rd_qm_busy_seq;
  input wire [B-1:0] ing_bank_wr_mask;
  input wire [B-1:0] rd_buf_rd_valid;
  input wire [B*OUT_W-1:0] rd_buf_rd_out;
  input wire [P*BEAT_W-1:0] m_axis_tdata;
  input wire [P*KEEP_W-1:0] m_axis_tkeep;
  input wire [P-1:0] m_axis_tlast;
  input wire [P*TUSER_OUT_W-1:0] m_axis_tuser;
  input wire [P-1:0] m_axis_tvalid;
  input wire [P-1:0] m_axis_tready;
  input wire [BEAT_W-1:0] pkt_axis_tdata;
  input wire [KEEP_W-1:0] pkt_axis_tkeep;
  input wire pkt_axis_tlast;
  input wire [TUSER_OUT_W-1:0] pkt_axis_tuser;
  input wire pkt_axis_tvalid;
  input wire pkt_axis_tready;
  input wire [O-1:0] rd_free_valid;
  input wire [O*CELL_W-1:0] rd_free_cell;
  input wire [O*PORT_W-1:0] rd_free_port;
  input wire [O*CLASS_W-1:0] rd_free_class;
  input wire [O-1:0] ing_rd_free_ready;
  input wire [O-1:0] drn_rd_start_ok;
  input wire [O*SEQ_W-1:0] drn_rd_start_ok_seq;
  input wire [O-1:0] rd_drn_start;
  input wire [O-1:0] rd_drn_retire;
  input wire [O-1:0] drn_close_req;
  input wire [O-1:0] qm_close_ack;
  input wire [O-1:0] rd_close_ack;
  input wire [O*BYTES_W-1:0] rd_ev_tx_bytes;
  input wire [B-1:0] rd_offer_valid;
  input wire [B*OUT_W-1:0] rd_offer_out;
  input wire [B-1:0] rd_issue;
  input wire [O-1:0] rd_cand_direct;

  // STREAMS OF ALL OUTPUTS
  wire [O*BEAT_W-1:0] sva_tdata = {pkt_axis_tdata, m_axis_tdata};
  wire [O*KEEP_W-1:0] sva_tkeep = {pkt_axis_tkeep, m_axis_tkeep};
  wire [O-1:0] sva_tlast = {pkt_axis_tlast, m_axis_tlast};
  wire [O*TUSER_OUT_W-1:0] sva_tuser = {pkt_axis_tuser, m_axis_tuser};
  wire [O-1:0] sva_tvalid = {pkt_axis_tvalid, m_axis_tvalid};
  wire [O-1:0] sva_tready = {pkt_axis_tready, m_axis_tready};

  logic [O*B-1:0] sva_lane_hits;
  logic [O*B-1:0] sva_lane_offers;

  always_comb begin
    sva_lane_hits   = '0;
    sva_lane_offers = '0;
    for (int b = 0; b < B; b++) begin
      for (int o = 0; o < O; o++) begin
        if (rd_buf_rd_valid[b] && rd_buf_rd_out[b*OUT_W+:OUT_W] == OUT_W'(o)) begin
          sva_lane_hits[o*B+b] = 1'b1;
        end
        if (rd_offer_valid[b] && rd_offer_out[b*OUT_W+:OUT_W] == OUT_W'(o)) begin
          sva_lane_offers[o*B+b] = 1'b1;
        end
      end
    end
  end

  // BANK READS
  // A read issued now meets at its bank the write that was on the buffer port BUF_WR_LAT - 1 cycles ago.
  logic [B-1:0] sva_wr_mask_q[BUF_WR_LAT-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < BUF_WR_LAT - 1; k++) sva_wr_mask_q[k] <= '0;
    end else begin
      sva_wr_mask_q[0] <= ing_bank_wr_mask;
      for (int k = 1; k < BUF_WR_LAT - 1; k++) sva_wr_mask_q[k] <= sva_wr_mask_q[k-1];
    end
  end

  a_no_read_in_write_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_buf_rd_valid & sva_wr_mask_q[BUF_WR_LAT-2]) == '0);

  genvar go;
  generate
    for (go = 0; go < O; go++) begin : g_out
      wire [KEEP_W-1:0] keep = sva_tkeep[go*KEEP_W+:KEEP_W];
      wire [TUSER_OUT_W-1:0] user = sva_tuser[go*TUSER_OUT_W+:TUSER_OUT_W];

      a_one_read_per_lane :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sva_lane_hits[go*B+:B]));

      // A lane with a queued offer and no direct read of its output takes one of the offers.
      a_lane_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
          (|sva_lane_offers[go*B+:B]) && !rd_cand_direct[go] |->
          (|(sva_lane_offers[go*B+:B] & rd_issue)));

      // A direct read owns its lane, so no queued read of the output is issued beside it.
      a_direct_owns_lane :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_cand_direct[go] |-> (sva_lane_offers[go*B+:B] & rd_issue) == '0);

      // EGRESS STREAM
      // Held beats are compared with a registered copy because $stable on these generate-local
      // nets failed falsely in one of the simulators.
      logic [BEAT_W+KEEP_W+TUSER_OUT_W:0] beat_q;
      wire [BEAT_W+KEEP_W+TUSER_OUT_W:0] beat = {
        sva_tlast[go], user, keep, sva_tdata[go*BEAT_W+:BEAT_W]
      };

      always_ff @(posedge clk) beat_q <= beat;

      a_beat_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          sva_tvalid[go] && !sva_tready[go] |=> sva_tvalid[go] && (beat == beat_q));

      a_keep_contiguous :
      assert property (@(posedge clk) disable iff (!rst_n)
          sva_tvalid[go] |-> ((keep & (keep + 1'b1)) == '0));

      a_inner_beat_full :
      assert property (@(posedge clk) disable iff (!rst_n)
          sva_tvalid[go] && !sva_tlast[go] |-> (&keep));

      a_error_on_last :
      assert property (@(posedge clk) disable iff (!rst_n)
          sva_tvalid[go] && user[ERR_BIT] |-> sva_tlast[go]);

      a_tx_bytes_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_ev_tx_bytes[go*BYTES_W+:BYTES_W] <= KEEP_W);

      // FREES
      a_free_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_free_valid[go] && !ing_rd_free_ready[go] |=> rd_free_valid[go] &&
          $stable(
          rd_free_cell[go*CELL_W+:CELL_W]
      ) && $stable(
          rd_free_port[go*PORT_W+:PORT_W]
      ) && $stable(
          rd_free_class[go*CLASS_W+:CLASS_W]
      ));

      // DRAIN HANDSHAKES
      a_start_permitted :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          rd_qm_busy_valid[go]
      ) |-> $past(
          drn_rd_start_ok[go] && !drn_close_req[go]
      ) && ($past(
          drn_rd_start_ok_seq[go*SEQ_W+:SEQ_W]
      ) == rd_qm_busy_seq[go*SEQ_W+:SEQ_W]));

      a_no_start_in_close :
      assert property (@(posedge clk) disable iff (!rst_n)
          drn_close_req[go] && !rd_qm_busy_valid[go] |=> !rd_qm_busy_valid[go]);

      a_busy_seq_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_qm_busy_valid[go] && !rd_drn_retire[go] && drn_close_req[go] |=>
          $stable(
          rd_qm_busy_seq[go*SEQ_W+:SEQ_W]
      ));

      a_ack_after_walker :
      assert property (@(posedge clk) disable iff (!rst_n) rd_close_ack[go] |-> $past(
          drn_close_req[go] && qm_close_ack[go]
      ));

      a_ack_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_close_ack[go] && drn_close_req[go] |-> !rd_qm_busy_valid[go] && !sva_tvalid[go]);

      c_close_ack :
      cover property (@(posedge clk) disable iff (!rst_n) rd_close_ack[go]);

      c_truncating_beat :
      cover property (@(posedge clk) disable iff (!rst_n)
          sva_tvalid[go] && sva_tready[go] && user[ERR_BIT]);

      c_request_refused :
      cover property (@(posedge clk) disable iff (!rst_n)
          qm_rd_req_valid[go] && !rd_qm_req_ready[go]);
    end
  endgenerate

endmodule

bind htm_rd htm_rd_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DESTS(NUM_DESTS),
    .NUM_CELLS(NUM_CELLS),
    .NUM_BANKS(NUM_BANKS)
) u_rd_sva (.*);

// Head pointers of one output, kept ahead of the reorder buffer.
module htm_rd_out_sva (
    clk,
    rst_n,
    rd_rob_head,
    rd_rob_head_step,
    rd_rob_count,
    rd_rob_ready,
    rd_head_ready,
    rd_qm_req_ready,
    drn_close_trunc,
    drn_rd_down,
    rd_fr_active,
    rd_fr_trunc,
    rd_fr_cut_q,
    rd_fr_last_cm,
    rd_cut_valid_q,
    rd_c_cut,
    out_tvalid,
    out_tready,
    out_tlast,
    out_tuser,
    rd_release,
    rd_rel_drop,
    rd_ld_beat,
    rd_c_last_beat,
    rd_free_head,
    rd_free_tail,
    rd_free_push,
    rd_free_full,
    ing_rd_free_ready,
    rd_ld_first,
    rd_head_queued,
    out_cand_direct,
    out_cand_queue,
    out_cand_accept,
    rd_rob_fetch,
    rd_fetch_ahead,
    rd_ram_read,
    rd_word_live,
    rd_data_ok,
    rd_c_word_seq,
    rd_c_seq,
    rd_c_cell,
    rd_m_cell,
    buf_rd_ret_valid,
    buf_rd_ret_tag
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [ROB_W-1:0] rd_rob_head;
  input wire [ROB_W-1:0] rd_rob_head_step;
  input wire [ROB_W:0] rd_rob_count;
  input wire [ROB_DEPTH-1:0] rd_rob_ready;
  input wire rd_head_ready;
  input wire rd_qm_req_ready;
  input wire drn_close_trunc;
  input wire drn_rd_down;
  input wire rd_fr_active;
  input wire rd_fr_trunc;
  input wire rd_fr_cut_q;
  input wire rd_fr_last_cm;
  input wire rd_cut_valid_q;
  input wire rd_c_cut;
  input wire out_tvalid;
  input wire out_tready;
  input wire out_tlast;
  input wire [TUSER_OUT_W-1:0] out_tuser;
  input wire rd_release;
  input wire rd_rel_drop;
  input wire rd_ld_beat;
  input wire rd_c_last_beat;
  input wire rd_free_head;
  input wire rd_ld_first;
  input wire rd_free_tail;
  input wire rd_free_push;
  input wire rd_free_full;
  input wire ing_rd_free_ready;
  input wire rd_head_queued;
  input wire out_cand_direct;
  input wire out_cand_queue;
  input wire out_cand_accept;
  input wire [ROB_W-1:0] rd_rob_fetch;
  input wire [1:0] rd_fetch_ahead;
  input wire rd_ram_read;
  input wire rd_word_live;
  input wire rd_data_ok;
  input wire [SEQ_W-1:0] rd_c_word_seq;
  input wire [SEQ_W-1:0] rd_c_seq;
  input wire [CELL_W-1:0] rd_c_cell;
  input wire [CELL_W-1:0] rd_m_cell;
  input wire buf_rd_ret_valid;
  input wire [ROB_W-1:0] buf_rd_ret_tag;

  a_head_step :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rob_head_step == ROB_W'(rd_rob_head + 1));

  a_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_head_ready == rd_rob_ready[rd_rob_head]);

  // A slot outside the occupied ring has a clear ready flag, which lets the release skip the count.
  logic [ROB_DEPTH-1:0] sva_occupied;

  always_comb begin
    for (int i = 0; i < ROB_DEPTH; i++) begin
      sva_occupied[i] = ((ROB_W + 1)'(ROB_W'(i - rd_rob_head)) < rd_rob_count);
    end
  end

  a_free_slot_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_rob_ready & ~sva_occupied) == '0);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rob_count <= (ROB_W + 1)'(ROB_DEPTH));

  a_ready_is_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_qm_req_ready == (rd_rob_count < (ROB_W + 1)'(ROB_DEPTH)));

  // The release is written out per value of the sink's ready for timing, and must match its plain form.
  a_release_forms :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_release == (rd_rel_drop || (rd_ld_beat && rd_c_last_beat) || rd_free_head));

  // DATA RAM AND WORD STAGE
  // The fetch pointer reads from flops only and runs at most two slots ahead of the head.
  a_fetch_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_fetch_ahead <= 2'd2) && (rd_fetch_ahead == ROB_W'(rd_rob_fetch - rd_rob_head)));

  a_fetch_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_ram_read == (rd_rob_ready[rd_rob_fetch] && (rd_fetch_ahead != 2'd2)));

  // Shadow of each word register: the slot whose read loaded it, and whether that word is still the
  // slot's own (not written in the cycle of the read, nor since).
  logic sva_read_q;
  logic [ROB_W-1:0] sva_read_slot_q;
  logic sva_read_clean_q;
  logic [ROB_W-1:0] sva_entry_slot[2];
  logic [1:0] sva_entry_clean;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_read_q <= 1'b0;
      sva_read_slot_q <= '0;
      sva_read_clean_q <= 1'b0;
      sva_entry_slot[0] <= '0;
      sva_entry_slot[1] <= '0;
      sva_entry_clean <= '0;
    end else begin
      sva_read_q <= rd_ram_read;
      sva_read_slot_q <= rd_rob_fetch;
      sva_read_clean_q <= !(buf_rd_ret_valid && (buf_rd_ret_tag == rd_rob_fetch));
      for (int e = 0; e < 2; e++) begin
        if (sva_read_q && (sva_read_slot_q[0] == e[0])) begin
          sva_entry_slot[e] <= sva_read_slot_q;
          sva_entry_clean[e] <= sva_read_clean_q && !(buf_rd_ret_valid && (buf_rd_ret_tag == sva_read_slot_q));
        end else if (buf_rd_ret_valid && (buf_rd_ret_tag == sva_entry_slot[e])) begin
          sva_entry_clean[e] <= 1'b0;
        end
      end
    end
  end

  // The macros drive unknown data after a cycle without a read, and the behavioural RAM holds its word,
  // so every beat must come from a read of the head slot in the cycle before, or from the word register
  // that such a read loaded.
  a_word_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ld_beat |-> (rd_word_live ?
      (sva_read_q && (sva_read_slot_q == rd_rob_head) && sva_read_clean_q) :
      ((sva_entry_slot[rd_rob_head[0]] == rd_rob_head) && sva_entry_clean[rd_rob_head[0]])));

  // Beat fields kept with the word must be those of the head slot.
  a_word_meta :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_ok |-> (rd_c_word_seq == rd_c_seq));

  a_word_cell :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ld_beat |=> (rd_m_cell == $past(
      rd_c_cell
  )));

  c_beat_from_ram :
  cover property (@(posedge clk) disable iff (!rst_n) rd_ld_beat && rd_word_live);

  c_beat_from_register :
  cover property (@(posedge clk) disable iff (!rst_n) rd_ld_beat && !rd_word_live);

  // DELIVERY OF A STARTED FRAME
  // Every read of a committed frame was issued before its first beat or is a direct read, and a direct
  // read is issued within DIRECT_WAIT cycles, so its word is back BUF_RD_LAT cycles later.
  int sva_direct_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_direct_wait <= 0;
    else if (out_cand_direct && !out_cand_accept) sva_direct_wait <= sva_direct_wait + 1;
    else sva_direct_wait <= 0;
  end

  a_commit_unqueued :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ld_first |-> !rd_head_queued);

  a_direct_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_cand_direct |-> sva_direct_wait <= DIRECT_WAIT);

  a_direct_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_cand_direct && out_cand_queue));

  c_direct_read_waited :
  cover property (@(posedge clk) disable iff (!rst_n) out_cand_direct && !out_cand_accept);

  // CUT
  // Cells of a cut frame are freed, never dropped, and no frame starts while any may still arrive.
  a_cut_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rel_drop |-> !rd_c_cut);

  a_cut_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cut_valid_q |-> !rd_ld_first);

  // Tail frees take the room check of the loads, so a stalled free queue never overflows.
  a_free_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rd_free_push |-> !rd_free_full);

  c_free_tail_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) rd_free_tail && !ing_rd_free_ready);

  c_cut_record :
  cover property (@(posedge clk) disable iff (!rst_n) rd_cut_valid_q && !rd_fr_active);

  // Once a cut frame may load a beat, that beat is the truncating one.
  a_cut_next_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_fr_active && !rd_fr_trunc && (rd_fr_cut_q || ((drn_close_trunc || drn_rd_down) && !rd_fr_last_cm)) &&
      (!out_tvalid || out_tready) |=> out_tvalid && out_tlast && out_tuser[TUSER_OUT_W-1]);

endmodule

bind htm_rd_out htm_rd_out_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DESTS(NUM_DESTS),
    .NUM_CELLS(NUM_CELLS),
    .NUM_BANKS(NUM_BANKS)
) u_rd_out_sva (.*);
