module tb;

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;
  parameter PHASE_CYCLES = 6000;

  `include "htm_defs.vh"

  localparam P = NUM_PORTS;
  localparam O = NUM_OUTPUTS;
  localparam B = NUM_BANKS;
  localparam BYTES_W = 6;
  localparam IDLE_LIMIT = 100000;
  localparam CLOSE_LIMIT = 20000;
  localparam WAIT_LIMIT = 50000;  // cycles for any wait on the models
  localparam RUN_LIMIT = 2000000;  // cycles of the whole run
  localparam HOG_CYCLES = 400;

  // frame states
  localparam int F_WRITING = 0;
  localparam int F_READY = 1;
  localparam int F_DISPATCHED = 2;
  localparam int F_DONE = 3;
  localparam int F_TRUNCATED = 4;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [O-1:0] qm_rd_req_valid;
  logic [O*CELL_W-1:0] qm_rd_req_cell;
  logic [O*META_W-1:0] qm_rd_req_meta;
  wire [O-1:0] rd_qm_req_ready;
  logic [O-1:0] qm_rd_first_valid;
  logic [O*BANK_W-1:0] qm_rd_first_bank;
  wire [O-1:0] rd_qm_busy_valid;
  wire [O*SEQ_W-1:0] rd_qm_busy_seq;
  wire [O-1:0] rd_qm_cut_valid;
  wire [O*SEQ_W-1:0] rd_qm_cut_seq;
  logic [O-1:0] qm_rd_cut_ready;
  logic [O-1:0] qm_rd_tail_valid;
  logic [O*CELL_W-1:0] qm_rd_tail_cell;
  logic [O*PORT_W-1:0] qm_rd_tail_port;
  logic [O*CLASS_W-1:0] qm_rd_tail_class;
  wire [O-1:0] rd_qm_tail_ready;
  logic [B-1:0] ing_bank_wr_mask;
  wire [B-1:0] rd_ing_bank_hold;
  wire [B-1:0] rd_buf_rd_valid;
  wire [B*INDEX_W-1:0] rd_buf_rd_index;
  wire [B*OUT_W-1:0] rd_buf_rd_out;
  wire [B*ROB_W-1:0] rd_buf_rd_tag;
  wire [O-1:0] buf_rd_ret_valid;
  wire [O*ROB_W-1:0] buf_rd_ret_tag;
  wire [O*CELL_DATA_W-1:0] buf_rd_ret_data;
  wire [P*BEAT_W-1:0] m_axis_tdata;
  wire [P*KEEP_W-1:0] m_axis_tkeep;
  wire [P-1:0] m_axis_tlast;
  wire [P*TUSER_OUT_W-1:0] m_axis_tuser;
  wire [P-1:0] m_axis_tvalid;
  logic [P-1:0] m_axis_tready;
  wire [BEAT_W-1:0] pkt_axis_tdata;
  wire [KEEP_W-1:0] pkt_axis_tkeep;
  wire pkt_axis_tlast;
  wire [TUSER_OUT_W-1:0] pkt_axis_tuser;
  wire pkt_axis_tvalid;
  logic pkt_axis_tready;
  wire [O-1:0] rd_free_valid;
  wire [O*CELL_W-1:0] rd_free_cell;
  wire [O*PORT_W-1:0] rd_free_port;
  wire [O*CLASS_W-1:0] rd_free_class;
  logic [O-1:0] ing_rd_free_ready;
  logic [O-1:0] drn_rd_start_ok;
  logic [O*SEQ_W-1:0] drn_rd_start_ok_seq;
  wire [O-1:0] rd_drn_start;
  wire [O*SEQ_W-1:0] rd_drn_start_seq;
  wire [O-1:0] rd_drn_retire;
  wire [O*SEQ_W-1:0] rd_drn_retire_seq;
  wire [O-1:0] rd_drn_stall;
  logic [O-1:0] drn_close_req;
  logic [O-1:0] drn_close_trunc;
  logic [P-1:0] drn_rd_down;
  logic [O-1:0] qm_close_ack;
  wire [O-1:0] rd_close_ack;
  wire [O-1:0] rd_ev_tx_frame;
  wire [O*BYTES_W-1:0] rd_ev_tx_bytes;
  wire [O-1:0] rd_ev_trunc;
  logic [P-1:0] ing_buf_wr_valid;
  logic [P*CELL_W-1:0] ing_buf_wr_cell;
  logic [P*CELL_DATA_W-1:0] ing_buf_wr_data;

  // EGRESS VIEW PER OUTPUT
  wire [O*BEAT_W-1:0] eg_tdata = {pkt_axis_tdata, m_axis_tdata};
  wire [O*KEEP_W-1:0] eg_tkeep = {pkt_axis_tkeep, m_axis_tkeep};
  wire [O-1:0] eg_tlast = {pkt_axis_tlast, m_axis_tlast};
  wire [O*TUSER_OUT_W-1:0] eg_tuser = {pkt_axis_tuser, m_axis_tuser};
  wire [O-1:0] eg_tvalid = {pkt_axis_tvalid, m_axis_tvalid};
  wire [O-1:0] eg_tready = {pkt_axis_tready, m_axis_tready};

  // The mask is the decode of the writes, as the ingress drives it.
  always_comb begin
    ing_bank_wr_mask = '0;
    for (int p = 0; p < P; p++) begin
      if (ing_buf_wr_valid[p]) begin
        ing_bank_wr_mask[ing_buf_wr_cell[p*CELL_W+INDEX_W+:BANK_W]] = 1'b1;
      end
    end
  end

  htm_buf #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_buf (
      .clk             (clk),
      .rst_n           (rst_n),
      .ing_buf_wr_valid(ing_buf_wr_valid),
      .ing_buf_wr_cell (ing_buf_wr_cell),
      .ing_buf_wr_data (ing_buf_wr_data),
      .rd_buf_rd_valid (rd_buf_rd_valid),
      .rd_buf_rd_index (rd_buf_rd_index),
      .rd_buf_rd_out   (rd_buf_rd_out),
      .rd_buf_rd_tag   (rd_buf_rd_tag),
      .buf_rd_ret_valid(buf_rd_ret_valid),
      .buf_rd_ret_tag  (buf_rd_ret_tag),
      .buf_rd_ret_data (buf_rd_ret_data)
  );

  htm_rd #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_rd (
      .clk                (clk),
      .rst_n              (rst_n),
      .qm_rd_req_valid    (qm_rd_req_valid),
      .qm_rd_req_cell     (qm_rd_req_cell),
      .qm_rd_req_meta     (qm_rd_req_meta),
      .rd_qm_req_ready    (rd_qm_req_ready),
      .qm_rd_first_valid  (qm_rd_first_valid),
      .qm_rd_first_bank   (qm_rd_first_bank),
      .rd_qm_busy_valid   (rd_qm_busy_valid),
      .rd_qm_busy_seq     (rd_qm_busy_seq),
      .rd_qm_cut_valid    (rd_qm_cut_valid),
      .rd_qm_cut_seq      (rd_qm_cut_seq),
      .qm_rd_cut_ready    (qm_rd_cut_ready),
      .qm_rd_tail_valid   (qm_rd_tail_valid),
      .qm_rd_tail_cell    (qm_rd_tail_cell),
      .qm_rd_tail_port    (qm_rd_tail_port),
      .qm_rd_tail_class   (qm_rd_tail_class),
      .rd_qm_tail_ready   (rd_qm_tail_ready),
      .ing_bank_wr_mask   (ing_bank_wr_mask),
      .rd_ing_bank_hold   (rd_ing_bank_hold),
      .rd_buf_rd_valid    (rd_buf_rd_valid),
      .rd_buf_rd_index    (rd_buf_rd_index),
      .rd_buf_rd_out      (rd_buf_rd_out),
      .rd_buf_rd_tag      (rd_buf_rd_tag),
      .buf_rd_ret_valid   (buf_rd_ret_valid),
      .buf_rd_ret_tag     (buf_rd_ret_tag),
      .buf_rd_ret_data    (buf_rd_ret_data),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tkeep       (m_axis_tkeep),
      .m_axis_tlast       (m_axis_tlast),
      .m_axis_tuser       (m_axis_tuser),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .pkt_axis_tdata     (pkt_axis_tdata),
      .pkt_axis_tkeep     (pkt_axis_tkeep),
      .pkt_axis_tlast     (pkt_axis_tlast),
      .pkt_axis_tuser     (pkt_axis_tuser),
      .pkt_axis_tvalid    (pkt_axis_tvalid),
      .pkt_axis_tready    (pkt_axis_tready),
      .rd_free_valid      (rd_free_valid),
      .rd_free_cell       (rd_free_cell),
      .rd_free_port       (rd_free_port),
      .rd_free_class      (rd_free_class),
      .ing_rd_free_ready  (ing_rd_free_ready),
      .drn_rd_start_ok    (drn_rd_start_ok),
      .drn_rd_start_ok_seq(drn_rd_start_ok_seq),
      .rd_drn_start       (rd_drn_start),
      .rd_drn_start_seq   (rd_drn_start_seq),
      .rd_drn_retire      (rd_drn_retire),
      .rd_drn_retire_seq  (rd_drn_retire_seq),
      .rd_drn_stall       (rd_drn_stall),
      .drn_close_req      (drn_close_req),
      .drn_close_trunc    (drn_close_trunc),
      .drn_rd_down        (drn_rd_down),
      .qm_close_ack       (qm_close_ack),
      .rd_close_ack       (rd_close_ack),
      .rd_ev_tx_frame     (rd_ev_tx_frame),
      .rd_ev_tx_bytes     (rd_ev_tx_bytes),
      .rd_ev_trunc        (rd_ev_trunc)
  );

  always #1 clk = ~clk;

  // RESULTS
  int passed = 0;
  int failed = 0;
  int cyc = 0;

  function automatic void fail(string what);
    failed++;
    $display("FAIL cycle %0d: %s", cyc, what);
  endfunction

  // FRAME RECORDS, indexed by frame id
  int f_len[$];
  int f_ncells[$];
  int f_base[$];  // first entry of the frame in f_cells and f_words
  int f_port[$];
  int f_voq[$];
  int f_out[$];
  int f_seq[$];
  int f_state[$];
  int f_written[$];  // cells written so far
  int f_ready_at[$];
  int f_off[$];  // bytes transferred
  bit f_presented[$];
  bit f_trunc_ok[$];
  int f_cut_at[$];  // cycle in which the read path saw the cut, or -1
  bit f_last_offered[$];
  bit f_bad[$];
  int f_freed[$];
  int f_cells[$];
  logic [CELL_DATA_W-1:0] f_words[$];

  // CELL RECORDS, indexed by cell pointer
  int c_owner[int];  // frame id while the cell is in use
  bit c_sent[int];  // last beat of the cell transferred

  // FREE POOL per bank; index 0 of each bank is kept as the scratch cell for write hogging
  int pool[B][$];

  // INGRESS WRITE QUEUES per port (frame ids)
  int wq[P][$];

  // PER OUTPUT STATE
  int ready_q[O][$];  // frames waiting for dispatch
  int exp_q[O][$];  // dispatched frames not yet ended, in order
  int walk_q[O][$];  // frames the walker still has to request
  int walk_idx[O];
  int unstarted_q[O][$];  // dispatched frames without a start pulse
  int start_exp_q[O][$];  // seqs whose start pulse is due
  int retire_exp_q[O][$];  // seqs whose retire pulse is due
  int pend_rd_q[O][$];  // requested cells not yet read, in request order
  int next_seq[O];
  int outstanding[O];
  bit closing[O];
  int close_start[O];
  int qm_ack_delay[O];
  int close_cool[O];  // no new close before this cycle
  bit hold_abandoned[O];
  bit req_live[O];  // the request on the bus belongs to a walk still wanted
  bit first_told[O];  // the first cell of the walked frame was announced a cycle ahead
  int owed_frees[O];  // cells of ended frames of o not yet freed
  int tail_q[O][$];  // cells handed to the walker's tail, not yet offered
  int tail_owed[O];  // cells handed to the tail and not yet freed
  bit c_tail[int];  // the cell is freed through the tail
  bit trunc_drain[O];
  bit prev_ok[O];
  int prev_ok_seq[O];
  bit prev_close[O];
  bit close_drive_bad[O];  // the close drive left the drain model, reported once
  bit prev_down[O];
  bit prev_valid[O];
  bit prev_ready[O];
  logic [BEAT_W+KEEP_W+TUSER_OUT_W:0] prev_beat[O];
  bit stall_exp[O];
  bit stall_chk[O];
  longint tx_bytes_seen[O];
  longint tx_bytes_exp[O];
  int tx_frames_seen[O];
  int tx_frames_exp[O];
  int trunc_seen[O];
  int trunc_exp[O];

  // STIMULUS CONTROLS, set by the phases below
  int gen_rate = 0;  // frames created per 1000 cycles
  int gen_out = -1;  // fixed output, or -1 for any
  int skip_out = -1;  // output the source leaves out
  int fixed_len = 0;
  int meas_out = -1;  // output whose beat rate is measured
  int meas_beats = 0;
  int meas_first = -1;
  int meas_last = 0;
  int ready_pct = 100;
  int free_pct = 100;
  int start_pct = 100;
  int close_rate = 0;  // closes per 100000 cycles per output
  int cut_rate = 0;  // downs per 100000 cycles per uplink
  int cut_late = 0;  // beats first offered after a cut that were not the truncating beat
  int cut_slow = 0;  // cycles after a cut in which the truncating beat was due and missing
  int cuts_seen = 0;
  int req_pct = 100;
  int tail_pct = 100;  // chance that the tail model offers a cell in a cycle
  int cut_take_pct = 70;  // chance that the walker model takes a cut it can take
  int tail_takes = 0;
  int flood_until = 0;  // every port without a frame cell writes its scratch cell until then
  int flood_writes = 0;
  int flood_held = 0;  // flood writes left out because the bank was held
  bit disp_hold = 0;  // the drain model dispatches nothing
  int disp_pct = 50;
  int hog_bank = -1;
  int hog_until = 0;
  int hog_hold_seen = 0;
  int out_of_order = 0;
  int lane_errors = 0;
  int direct_reads = 0;
  int mask_errors = 0;
  logic [B-1:0] wr_mask_hist[BUF_WR_LAT-1];  // writes on the port in the last cycles, newest first
  int frames_made = 0;
  int frames_ended = 0;
  int closes_done = 0;
  int truncations = 0;
  int rewinds = 0;
  int max_len = MAX_FRAME;

  // HELPERS
  function automatic int rnd(int n);
    return $urandom_range(n - 1, 0);
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic string frame_text(int f);
    return $sformatf(
        "frame %0d (output %0d seq %0d port %0d voq %0d length %0d cells %0d, first cell 0x%0h)",
        f,
        f_out[f],
        f_seq[f],
        f_port[f],
        f_voq[f],
        f_len[f],
        f_ncells[f],
        f_cells[f_base[f]]
    );
  endfunction

  function automatic logic [7:0] frame_byte(int f, int q);
    logic [CELL_DATA_W-1:0] w;
    w = f_words[f_base[f]+q/CELL_BYTES];
    return w[8*(q%CELL_BYTES)+:8];
  endfunction

  function automatic logic [TUSER_OUT_W-1:0] frame_user(int f, bit err);
    logic [ DEST_W-1:0] dest;
    logic [ PORT_W-1:0] port;
    logic [CLASS_W-1:0] cls;
    dest = DEST_W'(f_voq[f] >> CLASS_W);
    port = PORT_W'(f_port[f]);
    cls  = CLASS_W'(f_voq[f]);
    return {err, port, dest, cls};
  endfunction

  function automatic int pick_len();
    int r;
    int len;
    if (fixed_len != 0) return fixed_len;
    r = rnd(100);
    if (r < 30) len = MIN_FRAME + rnd(65);
    else if (r < 70) len = 129 + rnd(472);
    else if (r < 95) len = 601 + rnd(1400);
    else len = 2001 + rnd(MAX_FRAME - 2000);
    if (len > max_len) len = MIN_FRAME + rnd(max_len - MIN_FRAME + 1);
    return len;
  endfunction

  function automatic void make_frame(int port, int out);
    int f;
    f = f_len.size();
    f_len.push_back(pick_len());
    f_ncells.push_back((f_len[f] + CELL_BYTES - 1) / CELL_BYTES);
    f_base.push_back(f_cells.size());
    f_port.push_back(port);
    f_voq.push_back(rnd(NUM_DESTS * NUM_CLASSES));
    f_out.push_back(out);
    f_seq.push_back(0);
    f_state.push_back(F_WRITING);
    f_written.push_back(0);
    f_ready_at.push_back(0);
    f_off.push_back(0);
    f_presented.push_back(0);
    f_trunc_ok.push_back(0);
    f_cut_at.push_back(-1);
    f_last_offered.push_back(0);
    f_bad.push_back(0);
    f_freed.push_back(0);
    for (int k = 0; k < f_ncells[f]; k++) begin
      f_cells.push_back(-1);
      f_words.push_back('0);
    end
    wq[port].push_back(f);
    frames_made++;
  endfunction

  function automatic logic [CELL_DATA_W-1:0] random_word();
    logic [CELL_DATA_W-1:0] w;
    for (int k = 0; k < CELL_DATA_W / 32; k++) w[32*k+:32] = $urandom;
    return w;
  endfunction

  function automatic int queue_index(int q[$], int v);
    for (int k = 0; k < q.size(); k++) if (q[k] == v) return k;
    return -1;
  endfunction

  // RESET AND POOLS
  task automatic init_state();
    for (int k = 0; k < BUF_WR_LAT - 1; k++) wr_mask_hist[k] = '0;
    for (int b = 0; b < B; b++) begin
      pool[b].delete();
      for (int i = 1; i < BANK_DEPTH; i++) pool[b].push_back(i);
    end
    for (int o = 0; o < O; o++) begin
      next_seq[o] = rnd(1 << SEQ_W);
      outstanding[o] = 0;
      closing[o] = 0;
      close_cool[o] = 0;
      walk_idx[o] = 0;
    end
  endtask

  // LANE AND MASK CHECKS
  task automatic check_reads();
    int hits[O];
    for (int o = 0; o < O; o++) hits[o] = 0;
    for (int b = 0; b < B; b++) begin
      if (rd_buf_rd_valid[b]) begin
        int o;
        int cptr;
        int k;
        o = int'(rd_buf_rd_out[b*OUT_W+:OUT_W]);
        if (o >= O) begin
          fail($sformatf("bank %0d read names output %0d, outside 0..%0d", b, o, O - 1));
          continue;
        end
        hits[o]++;
        if (wr_mask_hist[BUF_WR_LAT-2][b]) begin
          mask_errors++;
          fail($sformatf(
               "bank %0d read for output %0d meets a write at the bank, mask 0x%0h",
               b,
               o,
               wr_mask_hist[BUF_WR_LAT-2]
               ));
        end
        cptr = (b << INDEX_W) | int'(rd_buf_rd_index[b*INDEX_W+:INDEX_W]);
        k = queue_index(pend_rd_q[o], cptr);
        if (k > 0) out_of_order++;
        if (k >= 0) pend_rd_q[o].delete(k);
      end
    end
    for (int o = 0; o < O; o++) begin
      if (hits[o] > 1) begin
        lane_errors++;
        fail($sformatf(
             "output lane %0d named by %0d bank reads in one cycle, expected at most 1", o, hits[o]
             ));
      end
    end
    for (int k = BUF_WR_LAT - 2; k > 0; k--) wr_mask_hist[k] = wr_mask_hist[k-1];
    wr_mask_hist[0] = ing_bank_wr_mask;
    if (hog_bank >= 0 && rd_ing_bank_hold[hog_bank]) hog_hold_seen++;
    // reads of head frames go to the bank from the candidate register, ahead of queued reads
    direct_reads += $countones(u_rd.rd_bank_direct_grant);
  endtask

  // EGRESS CHECKS
  task automatic check_egress(int o);
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic [TUSER_OUT_W-1:0] user;
    logic [BEAT_W+KEEP_W+TUSER_OUT_W:0] beat;
    bit last;
    bit xfer;
    bit slot_free;
    data = eg_tdata[o*BEAT_W+:BEAT_W];
    keep = eg_tkeep[o*KEEP_W+:KEEP_W];
    user = eg_tuser[o*TUSER_OUT_W+:TUSER_OUT_W];
    last = eg_tlast[o];
    beat = {last, user, keep, data};
    xfer = eg_tvalid[o] && eg_tready[o];

    // the output register may take a new beat in this cycle
    slot_free = !prev_valid[o] || prev_ready[o];

    // held beat must not change
    if (prev_valid[o] && !prev_ready[o]) begin
      if (!eg_tvalid[o]) fail($sformatf("output %0d dropped tvalid before the transfer", o));
      else if (beat != prev_beat[o]) fail($sformatf("output %0d changed a held beat", o));
    end
    prev_valid[o] = eg_tvalid[o];
    prev_ready[o] = eg_tready[o];
    prev_beat[o]  = beat;

    // first presentation of a frame
    if (eg_tvalid[o] && exp_q[o].size() != 0) begin
      int f;
      f = exp_q[o][0];
      if (f_off[f] == 0 && !f_presented[f] && !user[TUSER_OUT_W-1]) begin
        f_presented[f] = 1;
        if (!prev_ok[o] || prev_ok_seq[o] != f_seq[f] || prev_close[o] || prev_down[o]) begin
          fail($sformatf(
               "output %0d: %s presented its first beat without start_ok (ok %0d seq %0d close %0d down %0d)",
               o,
               frame_text(
                   f
               ),
               prev_ok[o],
               prev_ok_seq[o],
               prev_close[o],
               prev_down[o]
               ));
          f_bad[f] = 1;
        end
      end
    end

    // CUT OF THE FRAME IN PROGRESS
    // After the cut, the first beat that the register takes is the truncating beat.
    if (exp_q[o].size() != 0) begin
      int f;
      f = exp_q[o][0];
      if (f_cut_at[f] >= 0 && slot_free) begin
        if (!eg_tvalid[o]) begin
          cut_slow++;
          fail($sformatf(
               "output %0d: %s cut in cycle %0d, no truncating beat offered in cycle %0d",
               o,
               frame_text(
                   f
               ),
               f_cut_at[f],
               cyc
               ));
        end else if (!user[TUSER_OUT_W-1]) begin
          cut_late++;
          fail($sformatf(
               "output %0d: %s cut in cycle %0d, plain beat first offered in cycle %0d",
               o,
               frame_text(
                   f
               ),
               f_cut_at[f],
               cyc
               ));
        end
      end
      if (eg_tvalid[o] && last && !user[TUSER_OUT_W-1]) f_last_offered[f] = 1;
      if ((((o < P) && drn_rd_down[o]) || (drn_close_req[o] && drn_close_trunc[o])) &&
          f_cut_at[f] < 0 && (f_presented[f] || f_off[f] != 0) && !f_last_offered[f]) begin
        f_cut_at[f]   = cyc;
        f_trunc_ok[f] = 1;
        cuts_seen++;
      end
    end

    stall_chk[o] = stall_exp[o];
    stall_exp[o] = 0;
    if (!xfer) begin
      if (exp_q[o].size() != 0) begin
        int f;
        f = exp_q[o][0];
        stall_exp[o] = (f_off[f] != 0);
      end
      return;
    end

    if (o == meas_out) begin
      if (meas_first < 0) meas_first = cyc;
      meas_last = cyc;
      meas_beats++;
    end

    if (exp_q[o].size() == 0) begin
      fail($sformatf(
           "output %0d: beat with no frame dispatched, tuser 0x%0h tlast %0d", o, user, last));
      return;
    end

    begin
      int f;
      int rem;
      int nb;
      logic [KEEP_W-1:0] keep_exp;
      f = exp_q[o][0];
      if (f_off[f] == 0 && !user[TUSER_OUT_W-1]) begin
        start_exp_q[o].push_back(f_seq[f]);
        if (queue_index(unstarted_q[o], f) != 0) begin
          fail($sformatf("output %0d: %s started out of dispatch order", o, frame_text(f)));
        end
      end

      // truncating beat, which may be the beat offered as the truncation arrives
      if (user[TUSER_OUT_W-1]) begin
        if (!f_trunc_ok[f]) begin
          fail($sformatf(
               "output %0d: %s ended with the error marker at byte %0d, no truncation asked",
               o,
               frame_text(
                   f
               ),
               f_off[f]
               ));
          f_bad[f] = 1;
        end
        if (!last) begin
          fail($sformatf("output %0d: %s error marker without tlast", o, frame_text(f)));
          f_bad[f] = 1;
        end
        if (user != frame_user(f, 1'b1)) begin
          fail($sformatf(
               "output %0d: %s truncating tuser expected 0x%0h seen 0x%0h",
               o,
               frame_text(
                   f
               ),
               frame_user(
                   f, 1'b1
               ),
               user
               ));
          f_bad[f] = 1;
        end
        f_state[f] = F_TRUNCATED;
        trunc_exp[o]++;
        tx_frames_exp[o]++;
        truncations++;
        retire_exp_q[o].push_back(f_seq[f]);
        trunc_drain[o] = 1;
        for (int k = 0; k < f_ncells[f]; k++) if (f_cells[f_base[f]+k] >= 0) owed_frees[o]++;
        owed_frees[o] -= f_freed[f];
        exp_q[o].pop_front();
        frames_ended++;
        outstanding[o]--;
        if (f_bad[f]) failed++;
        else passed++;
        return;
      end

      rem = f_len[f] - f_off[f];
      nb = (rem > KEEP_W) ? KEEP_W : rem;
      keep_exp = (nb == KEEP_W) ? '1 : ((KEEP_W'(1) << nb) - 1'b1);
      if (keep != keep_exp) begin
        fail($sformatf(
             "output %0d: %s byte %0d tkeep expected 0x%0h seen 0x%0h",
             o,
             frame_text(
                 f
             ),
             f_off[f],
             keep_exp,
             keep
             ));
        f_bad[f] = 1;
      end
      if (last != (rem <= KEEP_W)) begin
        fail($sformatf(
             "output %0d: %s byte %0d tlast expected %0d seen %0d",
             o,
             frame_text(
                 f
             ),
             f_off[f],
             rem <= KEEP_W,
             last
             ));
        f_bad[f] = 1;
      end
      if (user != frame_user(f, 1'b0)) begin
        fail($sformatf(
             "output %0d: %s byte %0d tuser expected 0x%0h seen 0x%0h",
             o,
             frame_text(
                 f
             ),
             f_off[f],
             frame_user(
                 f, 1'b0
             ),
             user
             ));
        f_bad[f] = 1;
      end
      for (int i = 0; i < nb; i++) begin
        if (data[8*i+:8] !== frame_byte(f, f_off[f] + i)) begin
          fail($sformatf(
               "output %0d: %s byte %0d expected 0x%02h seen 0x%02h",
               o,
               frame_text(
                   f
               ),
               f_off[f] + i,
               frame_byte(
                   f, f_off[f] + i
               ),
               data[8*i+:8]
               ));
          f_bad[f] = 1;
          break;
        end
      end
      f_off[f] += nb;
      tx_bytes_exp[o] += longint'(nb);
      if (f_off[f] % CELL_BYTES == 0 || f_off[f] == f_len[f]) begin
        c_sent[f_cells[f_base[f]+(f_off[f]-1)/CELL_BYTES]] = 1;
      end
      if (f_off[f] >= f_len[f] || last) begin
        f_state[f] = F_DONE;
        tx_frames_exp[o]++;
        retire_exp_q[o].push_back(f_seq[f]);
        owed_frees[o] += f_ncells[f] - f_freed[f];
        exp_q[o].pop_front();
        frames_ended++;
        outstanding[o]--;
        if (f_bad[f]) failed++;
        else passed++;
      end else begin
        stall_exp[o] = 0;
      end
    end
  endtask

  // FREE CHECKS
  task automatic check_frees(int o);
    int cptr;
    int f;
    if (!(rd_free_valid[o] && ing_rd_free_ready[o])) return;
    cptr = int'(rd_free_cell[o*CELL_W+:CELL_W]);
    if (!c_owner.exists(cptr) || c_owner[cptr] < 0) begin
      fail($sformatf("output %0d freed cell 0x%0h that is not in use (double free?)", o, cptr));
      return;
    end
    f = c_owner[cptr];
    if (f_out[f] != o || f_state[f] < F_DISPATCHED) begin
      fail($sformatf(
           "output %0d freed cell 0x%0h of %s, not dispatched there", o, cptr, frame_text(f)));
      return;
    end
    if (!c_sent[cptr] && !f_trunc_ok[f]) begin
      fail($sformatf(
           "output %0d freed cell 0x%0h of %s before its last beat (%0d bytes sent)",
           o,
           cptr,
           frame_text(
               f
           ),
           f_off[f]
           ));
      return;
    end
    if (int'(rd_free_port[o*PORT_W+:PORT_W]) != f_port[f] ||
        int'(rd_free_class[o*CLASS_W+:CLASS_W]) != (f_voq[f] % NUM_CLASSES)) begin
      fail($sformatf(
           "output %0d free of cell 0x%0h: port/class expected %0d/%0d seen %0d/%0d",
           o,
           cptr,
           f_port[f],
           f_voq[f] % NUM_CLASSES,
           rd_free_port[o*PORT_W+:PORT_W],
           rd_free_class[o*CLASS_W+:CLASS_W]
           ));
      return;
    end
    passed++;
    c_owner[cptr] = -1;
    c_sent[cptr]  = 0;
    f_freed[f]++;
    if (f_state[f] == F_DONE || f_state[f] == F_TRUNCATED) owed_frees[o]--;
    if (c_tail.exists(cptr) && c_tail[cptr]) begin
      c_tail[cptr] = 0;
      tail_owed[o]--;
    end
    pool[cptr>>INDEX_W].push_back(cptr & ((1 << INDEX_W) - 1));
  endtask

  // DRAIN PULSES, EVENTS AND CLOSE
  task automatic check_drain(int o);
    // drive of the close
    if ((drn_close_req[o] !== closing[o] || (drn_close_trunc[o] && !drn_close_req[o])) &&
        !close_drive_bad[o]) begin
      close_drive_bad[o] = 1;
      fail($sformatf(
           "output %0d: close request %b trunc %b, the drain model is %0s",
           o,
           drn_close_req[o],
           drn_close_trunc[o],
           closing[o] ? "closing" : "open"
           ));
    end

    if (rd_drn_start[o]) begin
      int seq;
      seq = int'(rd_drn_start_seq[o*SEQ_W+:SEQ_W]);
      if (start_exp_q[o].size() == 0 || start_exp_q[o][0] != seq) begin
        fail($sformatf(
             "output %0d: start pulse for seq %0d, expected %0s",
             o,
             seq,
             start_exp_q[o].size() != 0 ? $sformatf(
                 "%0d", start_exp_q[o][0]
             ) : "none"
             ));
      end else begin
        start_exp_q[o].pop_front();
        unstarted_q[o].pop_front();
      end
    end
    if (rd_drn_retire[o]) begin
      int seq;
      seq = int'(rd_drn_retire_seq[o*SEQ_W+:SEQ_W]);
      if (retire_exp_q[o].size() == 0 || retire_exp_q[o][0] != seq) begin
        fail($sformatf(
             "output %0d: retire pulse for seq %0d, expected %0s",
             o,
             seq,
             retire_exp_q[o].size() != 0 ? $sformatf(
                 "%0d", retire_exp_q[o][0]
             ) : "none"
             ));
      end else begin
        retire_exp_q[o].pop_front();
        trunc_drain[o] = 0;
      end
    end
    if (stall_chk[o] && !rd_drn_stall[o] && !trunc_drain[o]) begin
      fail($sformatf("output %0d: frame in progress, no beat, but no stall pulse", o));
    end
    if (rd_ev_tx_frame[o]) tx_frames_seen[o]++;
    if (rd_ev_trunc[o]) trunc_seen[o]++;
    tx_bytes_seen[o] += longint'(rd_ev_tx_bytes[o*BYTES_W+:BYTES_W]);

    if (closing[o] && rd_close_ack[o] && drn_close_req[o]) begin
      bit ok;
      ok = 1;
      if (!qm_close_ack[o]) begin
        fail($sformatf("output %0d: close acknowledged before the walker stopped", o));
        ok = 0;
      end
      for (int k = 0; k < exp_q[o].size(); k++) begin
        if (f_off[exp_q[o][k]] != 0) begin
          fail($sformatf(
               "output %0d: close acknowledged with %s in progress", o, frame_text(exp_q[o][k])));
          ok = 0;
        end
      end
      // the cells handed to the tail are freed in the background
      if (owed_frees[o] != tail_owed[o]) begin
        fail($sformatf(
             "output %0d: close acknowledged with %0d cells of ended frames not freed",
             o,
             owed_frees[o] - tail_owed[o]
             ));
        ok = 0;
      end
      // rewind every unstarted frame, in order, to the front of the dispatch queue
      for (int k = exp_q[o].size() - 1; k >= 0; k--) begin
        int f;
        f = exp_q[o][k];
        if (f_freed[f] != 0) begin
          fail($sformatf("output %0d: rewound %s had %0d cells freed", o, frame_text(f), f_freed[f]
               ));
          ok = 0;
        end
        f_state[f] = F_READY;
        f_presented[f] = 0;
        f_ready_at[f] = cyc;
        ready_q[o].push_front(f);
        outstanding[o]--;
        rewinds++;
      end
      exp_q[o].delete();
      unstarted_q[o].delete();
      walk_q[o].delete();
      pend_rd_q[o].delete();
      walk_idx[o] = 0;
      closing[o] = 0;
      close_cool[o] = cyc + 4;
      closes_done++;
      drn_close_req[o] <= 1'b0;
      drn_close_trunc[o] <= 1'b0;
      qm_close_ack[o] <= 1'b0;
      if (ok) passed++;
      else failed++;
    end else if (closing[o] && cyc - close_start[o] > CLOSE_LIMIT) begin
      fail($sformatf("output %0d: close not acknowledged in %0d cycles", o, CLOSE_LIMIT));
      close_start[o] = cyc;
    end
  endtask

  // INGRESS WRITER
  // Port p may write only a bank of pair (p + t) mod (B / 2) in cycle t, and stays off held banks.
  task automatic drive_ingress();
    logic [P-1:0] valid;
    logic [P*CELL_W-1:0] cells;
    logic [P*CELL_DATA_W-1:0] data;
    valid = '0;
    cells = '0;
    data  = '0;
    for (int p = 0; p < P; p++) begin
      int pair;
      pair = (p + cyc) % NUM_PAIRS;
      if (hog_bank >= 0 && cyc < hog_until && pair == hog_bank / 2) begin
        if (rd_ing_bank_hold[hog_bank]) continue;
        valid[p] = 1'b1;
        cells[p*CELL_W+:CELL_W] = CELL_W'(hog_bank << INDEX_W);
        data[p*CELL_DATA_W+:CELL_DATA_W] = random_word();
        continue;
      end
      if (wq[p].size() != 0 && chance(70)) begin
        int f;
        int b;
        int first;
        f = wq[p][0];
        first = rnd(2);
        b = -1;
        for (int k = 0; k < 2; k++) begin
          int cand;
          cand = 2 * pair + ((first + k) % 2);
          if (b < 0 && pool[cand].size() != 0 && !rd_ing_bank_hold[cand]) b = cand;
        end
        if (b >= 0) begin
          int idx;
          int cptr;
          int k;
          logic [CELL_DATA_W-1:0] w;
          idx  = pool[b].pop_front();
          cptr = (b << INDEX_W) | idx;
          k    = f_written[f];
          w    = random_word();
          f_cells[f_base[f]+k] = cptr;
          f_words[f_base[f]+k] = w;
          c_owner[cptr] = f;
          c_sent[cptr] = 0;
          valid[p] = 1'b1;
          cells[p*CELL_W+:CELL_W] = CELL_W'(cptr);
          data[p*CELL_DATA_W+:CELL_DATA_W] = w;
          f_written[f]++;
          if (f_written[f] == f_ncells[f]) begin
            f_state[f] = F_READY;
            f_ready_at[f] = cyc + 1 + BUF_WR_LAT;
            ready_q[f_out[f]].push_back(f);
            void'(wq[p].pop_front());
          end
        end
      end
    end
    if (cyc < flood_until) begin
      for (int p = 0; p < P; p++) begin
        int pair;
        if (valid[p]) continue;
        pair = (p + cyc) % NUM_PAIRS;
        for (int k = 0; k < 2; k++) begin
          int b;
          b = 2 * pair + ((p + cyc / NUM_PAIRS + k) % 2);
          if (valid[p]) continue;
          if (rd_ing_bank_hold[b]) begin
            flood_held++;
            continue;
          end
          valid[p] = 1'b1;
          cells[p*CELL_W+:CELL_W] = CELL_W'(b << INDEX_W);
          data[p*CELL_DATA_W+:CELL_DATA_W] = random_word();
          flood_writes++;
        end
      end
    end
    ing_buf_wr_valid <= valid;
    ing_buf_wr_cell  <= cells;
    ing_buf_wr_data  <= data;
  endtask

  // FRAME SOURCE
  task automatic drive_source();
    if (gen_rate != 0 && rnd(1000) < gen_rate) begin
      int port;
      int out;
      port = rnd(P);
      out  = (gen_out >= 0) ? gen_out : rnd(O);
      if (out == skip_out) out = (out + 1) % O;
      if (wq[port].size() < 4) make_frame(port, out);
    end
  endtask

  // DRAIN MODEL
  task automatic drive_drain(int o);
    // dispatch
    if (!closing[o] && !disp_hold && outstanding[o] < DISP_MAX && ready_q[o].size() != 0 && chance(
            disp_pct
        )) begin
      int f;
      f = ready_q[o][0];
      if (f_ready_at[f] <= cyc) begin
        void'(ready_q[o].pop_front());
        f_seq[f] = next_seq[o];
        next_seq[o] = (next_seq[o] + 1) % (1 << SEQ_W);
        f_state[f] = F_DISPATCHED;
        f_off[f] = 0;
        f_trunc_ok[f] = 0;
        f_cut_at[f] = -1;
        f_last_offered[f] = 0;
        exp_q[o].push_back(f);
        walk_q[o].push_back(f);
        unstarted_q[o].push_back(f);
        outstanding[o]++;
      end
    end

    // start permission, sometimes for the wrong frame to check the compare
    prev_ok[o] = drn_rd_start_ok[o];
    prev_ok_seq[o] = int'(drn_rd_start_ok_seq[o*SEQ_W+:SEQ_W]);
    prev_close[o] = drn_close_req[o];
    prev_down[o] = (o < P) && drn_rd_down[o];
    if (!closing[o] && unstarted_q[o].size() != 0 && chance(start_pct)) begin
      drn_rd_start_ok[o] <= 1'b1;
      drn_rd_start_ok_seq[o*SEQ_W+:SEQ_W] <= SEQ_W'(f_seq[unstarted_q[o][0]]);
    end else if (chance(10)) begin
      drn_rd_start_ok[o] <= 1'b1;
      drn_rd_start_ok_seq[o*SEQ_W+:SEQ_W] <= SEQ_W'(next_seq[o] + 2);
    end else begin
      drn_rd_start_ok[o] <= 1'b0;
    end

    // close
    if (!closing[o] && close_rate != 0 && cyc >= close_cool[o] && (exp_q[o].size() != 0 || chance(
            5
        )) && rnd(
            100000
        ) < close_rate) begin
      closing[o] = 1;
      close_start[o] = cyc;
      qm_ack_delay[o] = rnd(6);
      hold_abandoned[o] = chance(50);
      drn_close_req[o]   <= 1'b1;
      drn_close_trunc[o] <= chance(60);
      drn_rd_start_ok[o] <= 1'b0;
    end
    // circuit_down of an uplink, one cycle long
    if (o < P) drn_rd_down[o] <= (cut_rate != 0) && (rnd(100000) < cut_rate);
  endtask

  // WALKER MODEL
  task automatic drive_walker(int o);
    bit xfer;
    xfer = qm_rd_req_valid[o] && rd_qm_req_ready[o];
    qm_rd_first_valid[o] <= 1'b0;

    // tail frees, held until taken
    if (!(qm_rd_tail_valid[o] && !rd_qm_tail_ready[o])) begin
      if (tail_q[o].size() != 0 && chance(tail_pct)) begin
        int cptr;
        int tf;
        cptr = tail_q[o].pop_front();
        tf   = c_owner[cptr];
        qm_rd_tail_valid[o] <= 1'b1;
        qm_rd_tail_cell[o*CELL_W+:CELL_W] <= CELL_W'(cptr);
        qm_rd_tail_port[o*PORT_W+:PORT_W] <= PORT_W'(f_port[tf]);
        qm_rd_tail_class[o*CLASS_W+:CLASS_W] <= CLASS_W'(f_voq[tf] % NUM_CLASSES);
      end else begin
        qm_rd_tail_valid[o] <= 1'b0;
      end
    end

    if (xfer && req_live[o]) begin
      int f;
      f = walk_q[o][0];
      pend_rd_q[o].push_back(f_cells[f_base[f]+walk_idx[o]]);
      walk_idx[o]++;
      first_told[o] = 0;
      if (walk_idx[o] == f_ncells[f]) begin
        void'(walk_q[o].pop_front());
        walk_idx[o] = 0;
      end
    end

    // cut: taken at once unless the walk of the frame goes on, and then taken by handing the rest
    // of the frame to the tail, only while no request is left on the bus and the tail is empty
    qm_rd_cut_ready[o] <= 1'b0;
    if (rd_qm_cut_valid[o] && !qm_rd_cut_ready[o]) begin
      bit holds;
      holds = walk_q[o].size() != 0 &&
          (SEQ_W'(f_seq[walk_q[o][0]]) == rd_qm_cut_seq[o*SEQ_W+:SEQ_W]);
      if (!holds) begin
        qm_rd_cut_ready[o] <= 1'b1;
      end else if ((!qm_rd_req_valid[o] || xfer) && tail_q[o].size() == 0 && !qm_rd_tail_valid[o] &&
                   chance(
              cut_take_pct
          )) begin
        int f;
        f = walk_q[o][0];
        for (int k = walk_idx[o]; k < f_ncells[f]; k++) begin
          tail_q[o].push_back(f_cells[f_base[f]+k]);
          c_tail[f_cells[f_base[f]+k]] = 1;
          tail_owed[o]++;
        end
        void'(walk_q[o].pop_front());
        walk_idx[o] = 0;
        req_live[o] = 0;
        tail_takes++;
        qm_rd_cut_ready[o] <= 1'b1;
      end
    end

    if (closing[o] && drn_close_req[o]) begin
      // finish only the frame the egress has in progress
      if (walk_q[o].size() != 0 &&
          !(rd_qm_busy_valid[o] && rd_qm_busy_seq[o*SEQ_W+:SEQ_W] == SEQ_W'(f_seq[walk_q[o][0]])) &&
          !(rd_qm_cut_valid[o] && rd_qm_cut_seq[o*SEQ_W+:SEQ_W] == SEQ_W'(f_seq[walk_q[o][0]]))) begin
        walk_q[o].delete();
        walk_idx[o] = 0;
        req_live[o] = 0;
      end
      if (walk_q[o].size() == 0) begin
        // an abandoned request may stay valid until it transfers, and the read path drops it
        if (qm_rd_req_valid[o] && !xfer && hold_abandoned[o]) return;
        qm_rd_req_valid[o] <= 1'b0;
        if (qm_ack_delay[o] != 0) qm_ack_delay[o]--;
        else qm_close_ack[o] <= 1'b1;
        return;
      end
    end

    if (qm_rd_req_valid[o] && !xfer && walk_q[o].size() != 0) return;
    if (walk_q[o].size() != 0 && chance(req_pct)) begin
      int f;
      logic [META_W-1:0] meta;
      int bytes;
      f = walk_q[o][0];
      bytes = f_len[f] - CELL_BYTES * walk_idx[o];
      if (bytes > CELL_BYTES) bytes = CELL_BYTES;
      meta = '0;
      meta[META_SOP] = (walk_idx[o] == 0);
      meta[META_EOP] = (walk_idx[o] == f_ncells[f] - 1);
      meta[META_BYTES_LSB+:CBYTES_W] = CBYTES_W'(bytes);
      meta[META_SEQ_LSB+:SEQ_W] = SEQ_W'(f_seq[f]);
      meta[META_VOQ_LSB+:VOQ_W] = VOQ_W'(f_voq[f]);
      meta[META_PORT_LSB+:PORT_W] = PORT_W'(f_port[f]);
      // Half of the first cells are announced one cycle before they are offered, as the walker
      // does after the link read of a long frame's cell 0.
      if (meta[META_SOP] && !first_told[o] && chance(50)) begin
        first_told[o] = 1;
        qm_rd_first_valid[o] <= 1'b1;
        qm_rd_first_bank[o*BANK_W+:BANK_W] <= BANK_W'(f_cells[f_base[f]] >> INDEX_W);
        qm_rd_req_valid[o] <= 1'b0;
      end else begin
        req_live[o] = 1;
        qm_rd_req_valid[o] <= 1'b1;
        qm_rd_req_cell[o*CELL_W+:CELL_W] <= CELL_W'(f_cells[f_base[f]+walk_idx[o]]);
        qm_rd_req_meta[o*META_W+:META_W] <= meta;
      end
    end else begin
      qm_rd_req_valid[o] <= 1'b0;
    end
  endtask

  // CYCLE ENGINE
  always @(posedge clk) begin
    if (rst_n) begin
      check_reads();
      for (int o = 0; o < O; o++) begin
        check_egress(o);
        check_frees(o);
        check_drain(o);
      end
      drive_source();
      drive_ingress();
      for (int o = 0; o < O; o++) begin
        drive_walker(o);
        drive_drain(o);
        if (o == PKT_OUTPUT) pkt_axis_tready <= chance(ready_pct);
        else m_axis_tready[o] <= chance(ready_pct);
        ing_rd_free_ready[o] <= chance(free_pct);
      end
      cyc++;
    end
  end

  // BOUNDARY PHASE
  // Frames of 1,500 and 64 bytes are written for every output and dispatched to all outputs in one
  // cycle, with start permissions at once, while every port writes its scratch cell whenever it has
  // no frame cell. The first beats must come within the models' two cycles to the request, ten
  // cycles of read latency and one full wait of a direct read.
  localparam BOUNDARY_FIRST_MAX = 2 + 10 + DIRECT_WAIT;
  int boundary_first[O];
  int boundary_at = -1;

  task automatic boundary_phase();
    int waited;
    int worst;
    int held;
    disp_hold = 1;
    gen_rate  = 0;
    for (int o = 0; o < O; o++) begin
      fixed_len = 1500;
      make_frame(o % P, o);
      fixed_len = 64;
      make_frame((o + 1) % P, o);
      fixed_len = 1500;
      make_frame((o + 2) % P, o);
    end
    fixed_len = 0;
    waited = 0;
    while (!boundary_written() && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    flood_writes = 0;
    flood_held = 0;
    flood_until = cyc + 600;
    held = 0;
    repeat (100) begin
      @(posedge clk);
      held += $countones(rd_ing_bank_hold);
    end
    for (int o = 0; o < O; o++) boundary_first[o] = -1;
    disp_pct = 100;
    ready_pct = 100;
    start_pct = 100;
    req_pct = 100;
    boundary_at = cyc;
    disp_hold = 0;
    repeat (400) begin
      @(posedge clk);
      held += $countones(rd_ing_bank_hold);
    end
    flood_until = 0;
    disp_pct = 50;
    boundary_at = -1;
    wait_idle("boundary");
    worst = 0;
    for (int o = 0; o < O; o++) begin
      if (boundary_first[o] < 0) fail($sformatf("boundary: output %0d sent no frame", o));
      else if (boundary_first[o] > worst) worst = boundary_first[o];
    end
    if (worst > BOUNDARY_FIRST_MAX)
      fail($sformatf(
           "boundary: first beat %0d cycles after dispatch, limit %0d", worst, BOUNDARY_FIRST_MAX));
    else passed++;
    if (P == NUM_PAIRS && flood_held == 0) fail("boundary: no port write was held back");
    else passed++;
    $display(
        "boundary: first beat at most %0d cycles after dispatch, %0d port writes, %0d held back, %0d bank hold cycles",
        worst, flood_writes, flood_held, held);
  endtask

  function automatic bit boundary_written();
    for (int o = 0; o < O; o++) if (ready_q[o].size() < 3) return 0;
    return 1;
  endfunction

  // First beat of each output after the boundary dispatch
  always @(posedge clk) begin
    if (boundary_at >= 0) begin
      for (int o = 0; o < O; o++) begin
        if (boundary_first[o] < 0 && eg_tvalid[o] && eg_tready[o])
          boundary_first[o] = cyc - boundary_at;
      end
    end
  end

  // LONGEST WAIT OF A DIRECT READ
  int direct_wait_max = 0;

  for (genvar go = 0; go < O; go++) begin : g_direct_wait
    int wait_now = 0;
    always @(posedge clk) begin
      if (u_rd.g_out[go].u_out.out_cand_direct && !u_rd.g_out[go].u_out.out_cand_accept) begin
        wait_now <= wait_now + 1;
        if (wait_now + 1 > direct_wait_max) direct_wait_max <= wait_now + 1;
      end else begin
        wait_now <= 0;
      end
    end
  end

  // PHASES
  function automatic bit idle();
    for (int p = 0; p < P; p++) if (wq[p].size() != 0) return 0;
    for (int o = 0; o < O; o++) begin
      if (ready_q[o].size() != 0 || exp_q[o].size() != 0 || closing[o]) return 0;
      if (owed_frees[o] != 0 || retire_exp_q[o].size() != 0) return 0;
    end
    return 1;
  endfunction

  task automatic wait_idle(string phase);
    int waited;
    waited = 0;
    while (!idle() && waited < IDLE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (!idle()) begin
      fail($sformatf("%s: traffic did not drain in %0d cycles", phase, IDLE_LIMIT));
      for (int o = 0; o < O; o++) begin
        if (exp_q[o].size() != 0)
          $display(
              "  output %0d waits for %s, %0d bytes sent",
              o,
              frame_text(
                  exp_q[o][0]
              ),
              f_off[exp_q[o][0]]
          );
      end
    end else begin
      $display("%s: drained at cycle %0d, %0d frames ended", phase, cyc, frames_ended);
    end
  endtask

  task automatic run_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  initial begin
    qm_rd_req_valid = '0;
    qm_rd_req_cell = '0;
    qm_rd_req_meta = '0;
    m_axis_tready = '0;
    pkt_axis_tready = 1'b0;
    ing_rd_free_ready = '0;
    drn_rd_start_ok = '0;
    drn_rd_start_ok_seq = '0;
    drn_close_req = '0;
    drn_close_trunc = '0;
    drn_rd_down = '0;
    qm_close_ack = '0;
    qm_rd_cut_ready = '0;
    qm_rd_tail_valid = '0;
    qm_rd_first_valid = '0;
    qm_rd_first_bank = '0;
    qm_rd_tail_cell = '0;
    qm_rd_tail_port = '0;
    qm_rd_tail_class = '0;
    ing_buf_wr_valid = '0;
    ing_buf_wr_cell = '0;
    ing_buf_wr_data = '0;
    init_state();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // single frames on one output, sinks always ready
    max_len = 600;
    gen_out = 0;
    for (int k = 0; k < 8; k++) begin
      make_frame(k % P, 0);
      run_cycles(40);
    end
    wait_idle("directed");

    // a maximum frame cut after eight cells, whose tail the walker model frees slowly, so the next
    // frame of the output must start while the tail is still being freed
    begin
      int cut_frame;
      int next_frame;
      int trunc_cyc;
      int owed_at_first;
      int waited;
      disp_pct  = 100;
      fixed_len = MAX_FRAME;
      cut_frame = f_len.size();
      make_frame(0, 0);
      fixed_len = 0;
      tail_pct = 25;
      cut_take_pct = 100;
      waited = 0;
      while (f_off[cut_frame] < 8 * CELL_BYTES && waited < WAIT_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      fixed_len  = 6 * CELL_BYTES;
      next_frame = f_len.size();
      make_frame(1, 0);
      fixed_len = 0;
      @(negedge clk);
      closing[0] = 1;
      close_start[0] = cyc;
      qm_ack_delay[0] = 0;
      hold_abandoned[0] = 0;
      // Written at the falling edge without a nonblocking assignment. A variable that a suspending
      // process writes that way gets one pending update per statement in Verilator, so the close
      // acks of two outputs in one cycle would keep only the later one.
      drn_close_req[0] = 1'b1;
      drn_close_trunc[0] = 1'b1;
      drn_rd_start_ok[0] = 1'b0;
      while (f_state[cut_frame] != F_TRUNCATED && waited < WAIT_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      trunc_cyc = cyc;
      while (f_off[next_frame] == 0 && waited < WAIT_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      owed_at_first = tail_owed[0];
      if (waited >= WAIT_LIMIT) fail("tail: frames did not end");
      else if (tail_takes == 0) fail("tail: the cut was never handed to the tail");
      else if (owed_at_first == 0)
        fail("tail: the next frame started only after the tail was freed");
      else passed++;
      $display(
          "tail: next first beat %0d cycles after the truncating beat, %0d tail cells still owed",
          cyc - trunc_cyc, owed_at_first);

      // frees held back while the tail and the next frame both fill the free queue
      begin
        int stall_tail;
        int stall_max;
        stall_tail = 0;
        stall_max  = 0;
        tail_pct   = 100;
        free_pct   = 0;
        repeat (40) begin
          @(posedge clk);
          if (u_rd.g_out[0].u_out.rd_free_tail) stall_tail++;
          if (int'(u_rd.g_out[0].u_out.rd_free_count) > stall_max)
            stall_max = int'(u_rd.g_out[0].u_out.rd_free_count);
        end
        free_pct = 100;
        if (stall_tail == 0) fail("tail: no tail free met the held free queue");
        else if (stall_max > 7) fail($sformatf("tail: free queue reached %0d entries", stall_max));
        else passed++;
        $display("tail: %0d tail frees while frees were held, free queue at most %0d", stall_tail,
                 stall_max);
      end
      tail_pct = 100;
      cut_take_pct = 70;
      disp_pct = 50;
      wait_idle("tail");
    end

    // every output, random backpressure on streams, frees and starts
    max_len   = MAX_FRAME;
    gen_out   = -1;
    gen_rate  = 120;
    ready_pct = 70;
    free_pct  = 60;
    start_pct = 70;
    req_pct   = 70;
    run_cycles(PHASE_CYCLES);
    gen_rate = 0;
    wait_idle("random");

    // frees taken rarely, so the free queue fills and holds the egress back
    gen_rate  = 60;
    free_pct  = 5;
    ready_pct = 90;
    run_cycles(PHASE_CYCLES / 3);
    gen_rate = 0;
    wait_idle("slow frees");

    // one bank held by writes while later reads of the same output go ahead
    gen_out   = 0;
    gen_rate  = 300;
    max_len   = 2000;
    ready_pct = 100;
    free_pct  = 100;
    start_pct = 100;
    req_pct   = 100;
    run_cycles(200);
    out_of_order = 0;
    hog_bank = rnd(B);
    hog_until = cyc + HOG_CYCLES;
    run_cycles(HOG_CYCLES + 50);
    gen_rate = 0;
    wait_idle("bank hog");
    // With fewer ports than bank pairs the hogged bank has idle write cycles, so reads need no hold.
    if (P == NUM_PAIRS) begin
      if (out_of_order == 0) fail("bank hog: no read overtook an older read of its output");
      else passed++;
      if (hog_hold_seen == 0) fail($sformatf("bank hog: hold of bank %0d never raised", hog_bank));
      else passed++;
    end
    $display("bank hog: bank %0d, %0d reads overtook older ones, hold high %0d cycles", hog_bank,
             out_of_order, hog_hold_seen);
    hog_bank = -1;

    // every output opens at once while every port writes at bus rate
    boundary_phase();

    // one output streams maximum frames while the others carry random traffic
    begin
      int rate_x100;
      int waited;
      gen_out   = -1;
      skip_out  = 0;
      gen_rate  = 40;
      start_pct = 0;
      fixed_len = MAX_FRAME;
      for (int k = 0; k < DISP_MAX; k++) make_frame(k % P, 0);
      fixed_len = 0;
      waited = 0;
      while (ready_q[0].size() + exp_q[0].size() < DISP_MAX && waited < WAIT_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      if (waited == WAIT_LIMIT)
        fail($sformatf("stream: frames not written in %0d cycles", WAIT_LIMIT));
      run_cycles(100);
      meas_out = 0;
      start_pct = 100;
      waited = 0;
      while ((exp_q[0].size() != 0 || ready_q[0].size() != 0) && waited < WAIT_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      if (waited == WAIT_LIMIT)
        fail($sformatf("stream: frames not sent in %0d cycles", WAIT_LIMIT));
      meas_out = -1;
      gen_rate = 0;
      skip_out = -1;
      wait_idle("stream");
      rate_x100 = (100 * meas_beats) / (meas_last - meas_first + 1);
      $display("stream: %0d beats in %0d cycles on output 0", meas_beats,
               meas_last - meas_first + 1);
      // 100 Gb/s needs 0.82 beats a cycle of 256 bits at 480 MHz
      if (rate_x100 < 90)
        fail($sformatf("stream: %0d beats per 100 cycles, expected 90 or more", rate_x100));
      else passed++;
    end

    // closes with and without truncation under traffic
    gen_out = -1;
    gen_rate = 120;
    max_len = MAX_FRAME;
    ready_pct = 80;
    free_pct = 70;
    start_pct = 80;
    req_pct = 80;
    close_rate = 400;
    cut_rate = 300;
    run_cycles(PHASE_CYCLES);
    close_rate = 0;
    cut_rate   = 0;
    gen_rate   = 0;
    wait_idle("close");
    $display("close: %0d closes, %0d truncated frames, %0d frames rewound", closes_done,
             truncations, rewinds);
    $display("close: %0d cuts of a frame in progress, %0d late plain beats, %0d late truncations",
             cuts_seen, cut_late, cut_slow);
    $display("close: %0d cuts handed to the tail", tail_takes);
    if (cuts_seen == 0) fail("close: no frame in progress was cut");
    else if (cut_late == 0 && cut_slow == 0) passed++;

    // FINAL ACCOUNTING
    run_cycles(10);
    if (frames_ended != frames_made) begin
      fail($sformatf("frames made %0d, ended %0d", frames_made, frames_ended));
    end else passed++;
    for (int b = 0; b < B; b++) begin
      if (pool[b].size() != BANK_DEPTH - 1) begin
        fail($sformatf(
             "bank %0d: %0d cells back in the pool, expected %0d", b, pool[b].size(), BANK_DEPTH - 1
             ));
      end
    end
    for (int o = 0; o < O; o++) begin
      if (tx_bytes_seen[o] != tx_bytes_exp[o] || tx_frames_seen[o] != tx_frames_exp[o] ||
          trunc_seen[o] != trunc_exp[o]) begin
        fail($sformatf(
             "output %0d events: bytes %0d/%0d frames %0d/%0d truncated %0d/%0d (seen/expected)",
             o,
             tx_bytes_seen[o],
             tx_bytes_exp[o],
             tx_frames_seen[o],
             tx_frames_exp[o],
             trunc_seen[o],
             trunc_exp[o]
             ));
      end else passed++;
      if (start_exp_q[o].size() != 0) fail($sformatf("output %0d: start pulses missing", o));
    end
    if (closes_done == 0 || truncations == 0) begin
      fail($sformatf(
           "close phase exercised %0d closes and %0d truncations", closes_done, truncations));
    end
    if (direct_reads == 0) fail("no direct read was issued");
    if (direct_wait_max > DIRECT_WAIT)
      fail($sformatf("a direct read waited %0d cycles, bound %0d", direct_wait_max, DIRECT_WAIT));
    else passed++;
    $display("longest wait of a direct read %0d cycles, bound %0d", direct_wait_max, DIRECT_WAIT);
    $display("%0d frames, %0d closes, %0d truncated, %0d rewound, %0d direct reads", frames_made,
             closes_done, truncations, rewinds, direct_reads);
    finish_run();
  end

  task automatic finish_run();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("unit test of the read path failed");
    $finish;
  endtask

  // WATCHDOG
  // A phase that never ends still closes the run with its counts.
  always @(posedge clk) begin
    if (cyc == RUN_LIMIT) begin
      fail($sformatf("run not finished in %0d cycles", RUN_LIMIT));
      finish_run();
    end
  end

endmodule
