`define QM_CHECK(COND, WHAT) if (COND) n_pass++; else fail(WHAT);

module tb;

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = (2 * NUM_PORTS <= 16) ? 16 : (2 * NUM_PORTS <= 32) ? 32 : 64;
  parameter RANDOM_CYCLES = 6000;  // +cycles=N overrides
  bit short_run;  // +short: fewer restore and bank rounds, for the largest build
  bit round_trip_run;  // +round_trip: only the round trip with every output at once

  `include "htm_defs.vh"

  localparam P = NUM_PORTS;
  localparam O = NUM_OUTPUTS;
  localparam VIEW_LAG = 2;
  localparam NEXT_HIDE_MAX = 12;  // cycles a fetched slot may stay hidden from the view
  localparam FETCH_BOUND = 4;  // dispatch to the fetched frame at the view, banks otherwise idle
  localparam HOT_ROWS = (2 * O < NUM_DESTS) ? 2 * O : NUM_DESTS;
  localparam ROUND_TRIP_MAX = 6;  // dispatch of F to the first cycle the drain can dispatch F+2
  localparam RT_FRAMES = 12;  // frames of each output's VOQ in the round-trip case
  localparam RT_SELECT = 2;  // cycles from the view to a dispatch in the drain
  localparam RT_CADENCE = 3;  // fewest cycles between two dispatches of an uplink

  // FRAMES
  class frame_t;
    int id;
    int port;
    int voq;
    int len;
    int ncells;
    int cells[$];
    int seq;
    int out;
    bit started;
    int cells_seen;
    int links_left;
    bit restored;
    bit freed[int];  // cells of a cut frame freed so far

    function logic [DESC_W-1:0] desc();
      logic [DESC_W-1:0] d;
      d = '0;
      d[DESC_FIRST_LSB+:CELL_W] = cells[0];
      d[DESC_SECOND_LSB+:CELL_W] = (ncells > 1) ? cells[1] : 0;
      d[DESC_LEN_LSB+:LEN_W] = len;
      d[DESC_PORT_LSB+:PORT_W] = port;
      return d;
    endfunction
  endclass

  // CLOCK, RESET, TIME
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  always #1 clk = ~clk;

  logic [TIME_W-1:0] timebase_ns = '0;

  // DUT PORTS
  logic [P-1:0] ing_qm_link_valid;
  logic [P*CELL_W-1:0] ing_qm_link_cell;
  logic [P*CELL_W-1:0] ing_qm_link_next;
  wire [P-1:0] qm_ing_link_ready;
  logic [P-1:0] ing_qm_enq_valid;
  logic [P*VOQ_W-1:0] ing_qm_enq_voq;
  logic [P*DESC_W-1:0] ing_qm_enq_desc;
  wire [P-1:0] qm_ing_enq_ready;
  logic [O-1:0] drn_qm_disp_valid;
  logic [O*VOQ_W-1:0] drn_qm_disp_voq;
  logic [O*SEQ_W-1:0] drn_qm_disp_seq;
  wire [O-1:0] qm_drn_disp_ready;
  wire [O*DESC_W-1:0] qm_drn_disp_desc;
  logic [O*ROW_W-1:0] drn_qm_view_row;
  wire [O*NUM_CLASSES-1:0] qm_drn_view_head_valid;
  wire [O*NUM_CLASSES*LEN_W-1:0] qm_drn_view_head_len;
  wire [O*NUM_CLASSES-1:0] qm_drn_view_head_ready;
  wire [O*NUM_CLASSES-1:0] qm_drn_view_next_valid;
  wire [O*NUM_CLASSES*LEN_W-1:0] qm_drn_view_next_len;
  wire [NUM_VOQS-1:0] qm_nonempty;
  logic [VOQ_W-1:0] drn_qm_scan_voq;
  wire [STAMP_W-1:0] qm_drn_scan_stamp;
  logic drn_qm_rst_valid;
  logic [VOQ_W-1:0] drn_qm_rst_voq;
  logic [DESC_W-1:0] drn_qm_rst_desc;
  wire qm_drn_rst_ready;
  logic [O-1:0] drn_close_req;
  wire [O-1:0] qm_close_ack;
  wire [O-1:0] qm_rd_req_valid;
  wire [O*CELL_W-1:0] qm_rd_req_cell;
  wire [O*META_W-1:0] qm_rd_req_meta;
  logic [O-1:0] rd_qm_req_ready;
  wire [O-1:0] qm_rd_first_valid;
  wire [O*BANK_W-1:0] qm_rd_first_bank;
  logic [O-1:0] rd_qm_busy_valid;
  logic [O*SEQ_W-1:0] rd_qm_busy_seq;
  logic [O-1:0] rd_qm_cut_valid;
  logic [O*SEQ_W-1:0] rd_qm_cut_seq;
  wire [O-1:0] qm_rd_cut_ready;
  wire [O-1:0] qm_rd_tail_valid;
  wire [O*CELL_W-1:0] qm_rd_tail_cell;
  wire [O*PORT_W-1:0] qm_rd_tail_port;
  wire [O*CLASS_W-1:0] qm_rd_tail_class;
  logic [O-1:0] rd_qm_tail_ready;

  htm_qm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .timebase_ns           (timebase_ns),
      .ing_qm_link_valid     (ing_qm_link_valid),
      .ing_qm_link_cell      (ing_qm_link_cell),
      .ing_qm_link_next      (ing_qm_link_next),
      .qm_ing_link_ready     (qm_ing_link_ready),
      .ing_qm_enq_valid      (ing_qm_enq_valid),
      .ing_qm_enq_voq        (ing_qm_enq_voq),
      .ing_qm_enq_desc       (ing_qm_enq_desc),
      .qm_ing_enq_ready      (qm_ing_enq_ready),
      .drn_qm_disp_valid     (drn_qm_disp_valid),
      .drn_qm_disp_voq       (drn_qm_disp_voq),
      .drn_qm_disp_seq       (drn_qm_disp_seq),
      .qm_drn_disp_ready     (qm_drn_disp_ready),
      .qm_drn_disp_desc      (qm_drn_disp_desc),
      .drn_qm_view_row       (drn_qm_view_row),
      .qm_drn_view_head_valid(qm_drn_view_head_valid),
      .qm_drn_view_head_len  (qm_drn_view_head_len),
      .qm_drn_view_head_ready(qm_drn_view_head_ready),
      .qm_drn_view_next_valid(qm_drn_view_next_valid),
      .qm_drn_view_next_len  (qm_drn_view_next_len),
      .qm_nonempty           (qm_nonempty),
      .drn_qm_scan_voq       (drn_qm_scan_voq),
      .qm_drn_scan_stamp     (qm_drn_scan_stamp),
      .drn_qm_rst_valid      (drn_qm_rst_valid),
      .drn_qm_rst_voq        (drn_qm_rst_voq),
      .drn_qm_rst_desc       (drn_qm_rst_desc),
      .qm_drn_rst_ready      (qm_drn_rst_ready),
      .drn_close_req         (drn_close_req),
      .qm_close_ack          (qm_close_ack),
      .qm_rd_req_valid       (qm_rd_req_valid),
      .qm_rd_req_cell        (qm_rd_req_cell),
      .qm_rd_req_meta        (qm_rd_req_meta),
      .rd_qm_req_ready       (rd_qm_req_ready),
      .qm_rd_first_valid     (qm_rd_first_valid),
      .qm_rd_first_bank      (qm_rd_first_bank),
      .rd_qm_busy_valid      (rd_qm_busy_valid),
      .rd_qm_busy_seq        (rd_qm_busy_seq),
      .rd_qm_cut_valid       (rd_qm_cut_valid),
      .rd_qm_cut_seq         (rd_qm_cut_seq),
      .qm_rd_cut_ready       (qm_rd_cut_ready),
      .qm_rd_tail_valid      (qm_rd_tail_valid),
      .qm_rd_tail_cell       (qm_rd_tail_cell),
      .qm_rd_tail_port       (qm_rd_tail_port),
      .qm_rd_tail_class      (qm_rd_tail_class),
      .rd_qm_tail_ready      (rd_qm_tail_ready)
  );

  // CHECK COUNTS
  int n_pass = 0;
  int n_fail = 0;

  function automatic void fail(string what);
    n_fail++;
    $error("FAIL cycle %0d: %s", cyc, what);
  endfunction

  // LINK WRITES
  int link_cell_todo[P][$];
  int link_next_todo[P][$];
  frame_t link_frame_todo[P][$];
  frame_t link_cur[P];
  bit link_fired[P];

  // CELL POOL
  int free_cells[$];
  int next_id = 0;

  function automatic int alloc_cell();
    int k;
    int c;
    k = $urandom_range(free_cells.size() - 1);
    c = free_cells[k];
    free_cells[k] = free_cells[free_cells.size()-1];
    void'(free_cells.pop_back());
    return c;
  endfunction

  // A free cell of the given frame-link bank, for cases that aim at one bank.
  function automatic int alloc_cell_in_bank(int bank);
    int c;
    foreach (free_cells[k]) begin
      if ((free_cells[k] >> INDEX_W) == bank) begin
        c = free_cells[k];
        free_cells[k] = free_cells[free_cells.size()-1];
        void'(free_cells.pop_back());
        return c;
      end
    end
    return -1;
  endfunction

  function automatic void release_frame(frame_t f);
    foreach (f.cells[k]) free_cells.push_back(f.cells[k]);
  endfunction

  function automatic int voq_of(int row, int cls);
    return row * NUM_CLASSES + cls;
  endfunction

  function automatic int owner_of(int voq);
    return (voq / NUM_CLASSES) % O;
  endfunction

  function automatic frame_t new_frame(int port, int voq, int len, int first_bank = -1);
    frame_t f;
    f = new();
    f.id = next_id++;
    f.port = port;
    f.voq = voq;
    f.len = len;
    f.ncells = (len + CELL_BYTES - 1) / CELL_BYTES;
    for (int k = 0; k < f.ncells; k++) begin
      int c;
      c = (k == 0 && first_bank >= 0) ? alloc_cell_in_bank(first_bank) : alloc_cell();
      f.cells.push_back(c);
    end
    f.links_left = (f.ncells > 2) ? f.ncells - 2 : 0;
    f.out = -1;
    for (int k = 0; k + 2 < f.ncells; k++) begin
      link_cell_todo[port].push_back(f.cells[k]);
      link_next_todo[port].push_back(f.cells[k+2]);
      link_frame_todo[port].push_back(f);
    end
    return f;
  endfunction

  function automatic int rand_len();
    int r;
    r = $urandom_range(99);
    if (r < 50) return $urandom_range(MIN_FRAME, 256);
    if (r < 90) return $urandom_range(257, 1518);
    return $urandom_range(1519, MAX_FRAME);
  endfunction

  // REFERENCE QUEUES
  frame_t model_q[NUM_VOQS][$];
  int model_stamp[NUM_VOQS];
  int rst_pending[NUM_VOQS];

  // DRIVER QUEUES
  frame_t enq_todo[P][$];  // frames in enqueue order per port
  int enq_at[P][$];  // earliest cycle of each
  frame_t enq_cur[P];
  int disp_todo[O][$];  // directed dispatches, VOQ per entry
  int disp_at[O][$];
  bit disp_on[O];
  int disp_cur_voq[O];
  int disp_seq[O];
  frame_t outstanding[O][$];  // dispatched and not retired
  int last_disp_cyc[O];
  int first_disp_cyc[O];
  int disp_gap_max[O];
  frame_t rst_todo[$];
  bit enq_fired[P];  // transfers seen at the last edge
  bit disp_fired[O];
  bit rst_fired;
  frame_t rst_cur;
  bit rand_enq = 0;
  bit rand_disp = 0;
  bit rand_rewind = 0;
  bit closing[O];
  int enq_total = 0;
  int retire_total = 0;
  int restore_total = 0;

  // READ PATH
  frame_t rd_frame[O];  // frame in progress
  frame_t cut_list[O][$];  // truncated frames with cells not yet freed
  bit cut_on[O];  // cut raised and not yet taken
  int cut_raised_cyc[O];
  int cut_taken_wait[O];  // cycles from the last cut to its transfer
  int tail_pct[O];  // chance that the tail output is ready in a cycle
  int req_budget[O];  // requests taken before ready falls, -1 for no limit
  int cut_frees = 0;  // cells of cut frames freed through the tail
  bit rd_block[O];
  bit close_wait[O];
  int cells_checked = 0;
  int dropped_total = 0;

  // COVERAGE OF THE DIRECTED CASES
  int cov_only_and_splice = 0;
  int cov_splice_in_flight = 0;
  int cov_splice_on_next = 0;
  int cov_two_ports = 0;
  int cov_forward = 0;
  int cov_rst_empty = 0;
  int cov_rst_nonempty = 0;
  int cov_disp_and_rst = 0;
  int cov_meet = 0;  // a refill read and a splice write reach one bank in one cycle
  int cov_reserve = 0;  // VOQs served again by a second output and the packet path
  int cov_rst_link = 0;  // restores in front of two or more frames, which write a link
  int cov_splice_restored = 0;  // splices that write the link entry of a restored frame

  // A fetch served from a queued frame-link write, and reads meeting writes at a bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_fwd_cov
    always @(posedge clk) begin
      if (dut.u_table.u_flink.g_bank[b].u_bank.fwd_use) cov_forward++;
      if (rst_n && dut.u_table.u_flink.g_bank[b].u_bank.rd_any &&
          (|dut.u_table.u_flink.g_bank[b].u_bank.push_valid))
        cov_meet++;
    end
  end

  // VIEW HISTORY
  bit snap_hv[VIEW_LAG+1][O][NUM_CLASSES];
  int snap_hlen[VIEW_LAG+1][O][NUM_CLASSES];
  int snap_hid[VIEW_LAG+1][O][NUM_CLASSES];
  bit snap_nv[VIEW_LAG+1][O][NUM_CLASSES];
  int snap_nlen[VIEW_LAG+1][O][NUM_CLASSES];
  int snap_nid[VIEW_LAG+1][O][NUM_CLASSES];
  int snap_row[VIEW_LAG+1][O];
  bit [NUM_VOQS-1:0] snap_ne[VIEW_LAG+1];
  int next_hidden[O][NUM_CLASSES];
  int head_hidden[O][NUM_CLASSES];

  // DISPATCH LEGALITY
  // As the drain does, a head is taken only once a view that already shows the VOQ's last
  // dispatch or restore has shown it ready, or has shown it fetched as the frame behind the
  // head that was dispatched since.
  bit view_ready[NUM_VOQS];
  bit view_next_ready[NUM_VOQS];
  int last_change[NUM_VOQS];
  int view_pin[O];  // row the view of an output must show, or -1

  // FETCH BOUND
  // Each dispatch that leaves two frames in its VOQ fetches the second of them, which must
  // reach the view within FETCH_BOUND cycles while the bound is judged.
  bit fetch_judge = 0;
  int fetch_frame[$];
  int fetch_voq[$];
  int fetch_cyc[$];
  int fetch_worst = 0;
  int fetch_checked = 0;

  // ROUND TRIP
  // Each output runs as an uplink does: a frame may be dispatched RT_SELECT cycles after the
  // view first showed it and RT_CADENCE cycles after the output's last dispatch.
  bit rt_judge = 0;
  int rt_seen[int];  // first cycle the view showed a frame, by frame id
  int rt_voq[O];
  int rt_left[O];
  int rt_last[O];
  int rt_acc[O][$];
  bit scan_expect_valid = 0;
  int scan_expect = 0;
  int scan_voq_prev = 0;

  function automatic int now_stamp();
    return int'(timebase_ns[STAMP_SHIFT+:STAMP_W]);
  endfunction

  // SAMPLE AND MODEL
  // All checks sample the values of the cycle that ends at this edge.
  always @(posedge clk) begin
    if (rst_n) begin
      sample_cycle();
    end
    cyc <= cyc + 1;
  end

  task automatic sample_cycle();
    int slot;
    int enq_voq_seen[$];
    int enq_count[int];
    bit disp_hit[int];
    slot = cyc % (VIEW_LAG + 1);

    // views, nonempty and scan against the table of VIEW_LAG cycles ago
    if (cyc > VIEW_LAG + 4) begin
      int old;
      old = (cyc - VIEW_LAG) % (VIEW_LAG + 1);
      for (int o = 0; o < O; o++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          int b;
          b = o * NUM_CLASSES + c;
          `QM_CHECK(qm_drn_view_head_valid[b] == snap_hv[old][o][c], $sformatf(
                    "view head_valid of output %0d class %0d is %0d, model %0d",
                    o,
                    c,
                    qm_drn_view_head_valid[b],
                    snap_hv[old][o][c]
                    ))
          if (qm_drn_view_head_ready[b]) begin
            `QM_CHECK(snap_hv[old][o][c],
                      $sformatf("view head_ready of output %0d class %0d on an empty VOQ", o, c))
            `QM_CHECK(qm_drn_view_head_len[b*LEN_W+:LEN_W] == snap_hlen[old][o][c],
                      $sformatf("view head_len of output %0d class %0d is %0d, model %0d", o, c,
                                qm_drn_view_head_len[b*LEN_W+:LEN_W], snap_hlen[old][o][c]))
            head_hidden[o][c] = 0;
          end else if (snap_hv[old][o][c]) begin
            head_hidden[o][c]++;
            if (head_hidden[o][c] > NEXT_HIDE_MAX) begin
              fail($sformatf(
                   "head of output %0d class %0d not ready for %0d cycles", o, c, head_hidden[o][c]
                   ));
              head_hidden[o][c] = 0;
            end
          end else begin
            head_hidden[o][c] = 0;
          end
          if (qm_drn_view_next_valid[b]) begin
            `QM_CHECK(snap_nv[old][o][c],
                      $sformatf("view next_valid of output %0d class %0d with one frame", o, c))
            `QM_CHECK(qm_drn_view_next_len[b*LEN_W+:LEN_W] == snap_nlen[old][o][c],
                      $sformatf("view next_len of output %0d class %0d is %0d, model %0d", o, c,
                                qm_drn_view_next_len[b*LEN_W+:LEN_W], snap_nlen[old][o][c]))
            next_hidden[o][c] = 0;
          end else if (snap_nv[old][o][c]) begin
            next_hidden[o][c]++;
            if (next_hidden[o][c] > NEXT_HIDE_MAX) begin
              fail($sformatf(
                   "frame behind the head of output %0d class %0d hidden for %0d cycles",
                   o,
                   c,
                   next_hidden[o][c]
                   ));
              next_hidden[o][c] = 0;
            end
          end else begin
            next_hidden[o][c] = 0;
          end
          begin
            int v;
            v = voq_of(snap_row[old][o], c);
            if (cyc - VIEW_LAG >= last_change[v]) begin
              view_ready[v] = qm_drn_view_head_ready[b];
              view_next_ready[v] = qm_drn_view_next_valid[b];
            end
          end
        end
      end
      if (fetch_judge) check_fetches(old);
      if (rt_judge) begin
        for (int o = 0; o < O; o++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            int b;
            b = o * NUM_CLASSES + c;
            if (qm_drn_view_head_ready[b] && !rt_seen.exists(snap_hid[old][o][c]))
              rt_seen[snap_hid[old][o][c]] = cyc;
            if (qm_drn_view_next_valid[b] && !rt_seen.exists(snap_nid[old][o][c]))
              rt_seen[snap_nid[old][o][c]] = cyc;
          end
        end
      end
      if (qm_nonempty != snap_ne[old]) begin
        for (int v = 0; v < NUM_VOQS; v++) begin
          if (qm_nonempty[v] != snap_ne[old][v])
            fail($sformatf("qm_nonempty[%0d] is %0d, model %0d", v, qm_nonempty[v], snap_ne[old][v]
                 ));
        end
      end else begin
        n_pass++;
      end
      if (scan_expect_valid) begin
        `QM_CHECK(qm_drn_scan_stamp == scan_expect[STAMP_W-1:0],
                  $sformatf("scan stamp of VOQ %0d is %0d, model %0d", scan_voq_prev,
                            qm_drn_scan_stamp, scan_expect))
      end
    end

    // the scan answers next cycle with the table as it stands now
    scan_voq_prev = drn_qm_scan_voq;
    scan_expect_valid = (model_q[drn_qm_scan_voq].size() > 0);
    scan_expect = model_stamp[drn_qm_scan_voq];

    // coverage of collisions, seen on the table state before this edge
    for (int p = 0; p < P; p++) begin
      if (ing_qm_enq_valid[p] && qm_ing_enq_ready[p]) begin
        int v;
        v = ing_qm_enq_voq[p*VOQ_W+:VOQ_W];
        enq_voq_seen.push_back(v);
        enq_count[v] = enq_count.exists(v) ? enq_count[v] + 1 : 1;
        if (dut.u_table.ent_nv[v] && !dut.u_table.ent_nr[v]) cov_splice_in_flight++;
        if (dut.u_table.ent_nv[v] && dut.u_table.ent_nr[v] &&
            dut.u_table.ent_tail[v*CELL_W+:CELL_W] ==
            dut.u_table.ent_next[v*DESC_W+DESC_FIRST_LSB+:CELL_W])
          cov_splice_on_next++;
      end
    end
    foreach (enq_count[v]) if (enq_count[v] > 1) cov_two_ports++;

    // dequeues first
    for (int o = 0; o < O; o++) begin
      `QM_CHECK(dut.tbl_walk_valid[o] == (drn_qm_disp_valid[o] && qm_drn_disp_ready[o]), $sformatf(
                "walker hand-off of output %0d differs from the transfer", o))
      disp_fired[o] = drn_qm_disp_valid[o] && qm_drn_disp_ready[o];
      if (drn_qm_disp_valid[o] && qm_drn_disp_ready[o]) begin
        int v;
        frame_t f;
        v = drn_qm_disp_voq[o*VOQ_W+:VOQ_W];
        disp_hit[v] = 1;
        `QM_CHECK(view_ready[v],
                  $sformatf("output %0d dispatched VOQ %0d before the view showed its head ready",
                            o, v))
        view_ready[v] = view_next_ready[v];
        view_next_ready[v] = 0;
        last_change[v] = cyc;
        if (model_q[v].size() == 0) begin
          fail($sformatf("output %0d dispatched empty VOQ %0d", o, v));
        end else begin
          f = model_q[v].pop_front();
          `QM_CHECK(qm_drn_disp_desc[o*DESC_W+:DESC_W] == f.desc(), $sformatf(
                    "output %0d VOQ %0d dispatched %h, model frame %0d is %h",
                    o,
                    v,
                    qm_drn_disp_desc[o*DESC_W+:DESC_W],
                    f.id,
                    f.desc()
                    ))
          `QM_CHECK(
              dut.tbl_walk_desc[o*DESC_W+:DESC_W] == f.desc() &&
                dut.tbl_walk_voq[o*VOQ_W+:VOQ_W] == v &&
                dut.tbl_walk_seq[o*SEQ_W+:SEQ_W] == drn_qm_disp_seq[o*SEQ_W+:SEQ_W],
              $sformatf("walker hand-off of output %0d carries the wrong frame", o))
          if (model_q[v].size() == 0 && enq_count.exists(v)) cov_only_and_splice++;
          if (fetch_judge && model_q[v].size() >= 2) begin
            fetch_frame.push_back(model_q[v][1].id);
            fetch_voq.push_back(v);
            fetch_cyc.push_back(cyc);
          end
          f.seq = drn_qm_disp_seq[o*SEQ_W+:SEQ_W];
          f.out = o;
          outstanding[o].push_back(f);
          model_stamp[v] = now_stamp();
          if (last_disp_cyc[o] < 0) first_disp_cyc[o] = cyc;
          if (last_disp_cyc[o] >= 0 && cyc - last_disp_cyc[o] > disp_gap_max[o])
            disp_gap_max[o] = cyc - last_disp_cyc[o];
          last_disp_cyc[o] = cyc;
          if (rt_judge) begin
            rt_acc[o].push_back(cyc);
            rt_last[o] = cyc;
          end
        end
        disp_seq[o]++;
      end
    end

    // then the restore
    rst_fired = drn_qm_rst_valid && qm_drn_rst_ready;
    if (drn_qm_rst_valid && qm_drn_rst_ready) begin
      frame_t f;
      f = rst_cur;
      `QM_CHECK(drn_qm_rst_voq == f.voq, "restore carries the wrong VOQ")
      if (model_q[f.voq].size() == 0) begin
        cov_rst_empty++;
        model_stamp[f.voq] = now_stamp();
      end else begin
        cov_rst_nonempty++;
      end
      if (disp_hit.exists(f.voq)) cov_disp_and_rst++;
      if (model_q[f.voq].size() >= 2) cov_rst_link++;
      f.restored = 1;
      view_ready[f.voq] = 0;
      view_next_ready[f.voq] = 0;
      last_change[f.voq] = cyc;
      model_q[f.voq].push_front(f);
      rst_pending[f.voq]--;
      for (int k = 0; k < outstanding[f.out].size(); k++) begin
        if (outstanding[f.out][k] == f) begin
          outstanding[f.out].delete(k);
          break;
        end
      end
      f.out = -1;
      restore_total++;
    end

    // then enqueues in port order
    for (int p = 0; p < P; p++) begin
      enq_fired[p] = ing_qm_enq_valid[p] && qm_ing_enq_ready[p];
      if (ing_qm_enq_valid[p] && qm_ing_enq_ready[p]) begin
        frame_t f;
        f = enq_cur[p];
        `QM_CHECK(ing_qm_enq_voq[p*VOQ_W+:VOQ_W] == f.voq, "enqueue carries the wrong VOQ")
        if (model_q[f.voq].size() == 0) model_stamp[f.voq] = now_stamp();
        if (model_q[f.voq].size() >= 2 && model_q[f.voq][model_q[f.voq].size()-2].restored)
          cov_splice_restored++;
        model_q[f.voq].push_back(f);
        enq_total++;
      end
    end

    // snapshot of the table at the end of this cycle
    for (int o = 0; o < O; o++) begin
      int row;
      row = drn_qm_view_row[o*ROW_W+:ROW_W];
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int v;
        v = voq_of(row, c);
        snap_hv[slot][o][c] = (model_q[v].size() > 0);
        snap_hlen[slot][o][c] = (model_q[v].size() > 0) ? model_q[v][0].len : 0;
        snap_hid[slot][o][c] = (model_q[v].size() > 0) ? model_q[v][0].id : -1;
        snap_nv[slot][o][c] = (model_q[v].size() > 1);
        snap_nlen[slot][o][c] = (model_q[v].size() > 1) ? model_q[v][1].len : 0;
        snap_nid[slot][o][c] = (model_q[v].size() > 1) ? model_q[v][1].id : -1;
      end
      snap_row[slot][o] = row;
    end
    for (int v = 0; v < NUM_VOQS; v++) snap_ne[slot][v] = (model_q[v].size() > 0);

    sample_walk();
    sample_cut();
  endtask

  // An announced first cell must be the next request, in the announced bank.
  bit first_told[O];
  int first_bank_told[O];
  int first_announced = 0;

  task automatic check_first(int o);
    if (first_told[o]) begin
      `QM_CHECK(qm_rd_req_valid[o] && qm_rd_req_meta[o*META_W+META_SOP] &&
                (qm_rd_req_cell[o*CELL_W+INDEX_W+:BANK_W] == first_bank_told[o]), $sformatf(
                "output %0d announced a first cell in bank %0d and did not offer it next", o,
                first_bank_told[o]))
    end
    first_told[o] = qm_rd_first_valid[o] && !drn_close_req[o];
    first_bank_told[o] = qm_rd_first_bank[o*BANK_W+:BANK_W];
    if (first_told[o]) first_announced++;
  endtask

  // Link writes and cell read requests.
  task automatic sample_walk();
    for (int p = 0; p < P; p++) begin
      link_fired[p] = ing_qm_link_valid[p] && qm_ing_link_ready[p];
      if (link_fired[p]) link_cur[p].links_left--;
    end

    for (int o = 0; o < O; o++) begin
      check_first(o);
      if (qm_rd_req_valid[o] && rd_qm_req_ready[o]) begin
        read_request(o, qm_rd_req_cell[o*CELL_W+:CELL_W], qm_rd_req_meta[o*META_W+:META_W]);
      end
      // close completes once the walker stopped and the kept frame ended
      if (close_wait[o] && qm_close_ack[o] && rd_frame[o] == null) begin
        for (int k = 0; k < outstanding[o].size(); k++) begin
          `QM_CHECK(!outstanding[o][k].started, $sformatf(
                    "output %0d rewinds started frame %0d", o, outstanding[o][k].id))
        end
        rewind(o, outstanding[o].size());
        close_wait[o] = 0;
      end
    end
  endtask

  // A fetched frame counts as arrived once the view shows it ready as the head or as the frame
  // behind the head, or once it has left the VOQ.
  task automatic check_fetches(int old);
    int k;
    k = 0;
    while (k < fetch_frame.size()) begin
      int v;
      int id;
      bit seen;
      v = fetch_voq[k];
      id = fetch_frame[k];
      seen = 1;
      foreach (model_q[v][n]) if (model_q[v][n].id == id) seen = 0;
      for (int o = 0; o < O; o++) begin
        int b;
        if (snap_row[old][o] != v / NUM_CLASSES) continue;
        b = o * NUM_CLASSES + v % NUM_CLASSES;
        if (qm_drn_view_head_ready[b] && snap_hid[old][o][v%NUM_CLASSES] == id) seen = 1;
        if (qm_drn_view_next_valid[b] && snap_nid[old][o][v%NUM_CLASSES] == id) seen = 1;
      end
      if (seen) begin
        if (cyc - fetch_cyc[k] > fetch_worst) fetch_worst = cyc - fetch_cyc[k];
        fetch_checked++;
        fetch_frame.delete(k);
        fetch_voq.delete(k);
        fetch_cyc.delete(k);
      end else if (cyc - fetch_cyc[k] >= FETCH_BOUND) begin
        fail($sformatf(
             "frame %0d of VOQ %0d fetched by the dispatch in cycle %0d not at the view by %0d",
             id,
             v,
             fetch_cyc[k],
             fetch_cyc[k] + FETCH_BOUND
             ));
        fetch_frame.delete(k);
        fetch_voq.delete(k);
        fetch_cyc.delete(k);
      end else begin
        k++;
      end
    end
  endtask

  task automatic read_request(int o, int req_cell, logic [META_W-1:0] meta);
    frame_t f;
    int k;
    int bytes;
    if (req_budget[o] > 0) req_budget[o]--;
    // a request of a cut frame is freed by the read path
    foreach (cut_list[o][n]) begin
      if (cut_list[o][n].seq[SEQ_W-1:0] == meta[META_SEQ_LSB+:SEQ_W]) begin
        f = cut_list[o][n];
        k = f.cells_seen;
        `QM_CHECK(k < f.ncells && req_cell == f.cells[k] && !f.freed.exists(req_cell), $sformatf(
                  "output %0d cut frame %0d request of cell %0d, expected cell %0d", o, f.id,
                  req_cell, (k < f.ncells) ? f.cells[k] : -1))
        f.cells_seen++;
        f.freed[req_cell] = 1;
        cut_settle(o);
        return;
      end
    end
    if (rd_frame[o] == null) begin
      if (drn_close_req[o]) begin
        dropped_total++;
        return;
      end
      if (outstanding[o].size() == 0) begin
        fail($sformatf("output %0d requested cell %0d with nothing dispatched", o, req_cell));
        return;
      end
      f = outstanding[o][0];
      `QM_CHECK(meta[META_SOP] && !f.started,
                $sformatf("output %0d: first request of frame %0d lacks sop", o, f.id))
      f.started = 1;
      f.cells_seen = 0;
      rd_frame[o] = f;
    end
    f = rd_frame[o];
    k = f.cells_seen;
    bytes = (k == f.ncells - 1) ? f.len - CELL_BYTES * (f.ncells - 1) : CELL_BYTES;
    `QM_CHECK(req_cell == f.cells[k], $sformatf(
                                          "output %0d frame %0d req_cell %0d is %0d, linked %0d",
                                          o, f.id, k, req_cell, f.cells[k]))
    `QM_CHECK(
        meta[META_SOP] == (k == 0) && meta[META_EOP] == (k == f.ncells - 1) && meta[META_BYTES_LSB+:CBYTES_W] == bytes[CBYTES_W-1:0] && meta[META_SEQ_LSB+:SEQ_W] == f.seq[SEQ_W-1:0] && meta[META_VOQ_LSB+:VOQ_W] == f.voq[VOQ_W-1:0] && meta[META_PORT_LSB+:PORT_W] == f.port[PORT_W-1:0],
        $sformatf("output %0d frame %0d req_cell %0d meta %h wrong", o, f.id, k, meta))
    cells_checked++;
    f.cells_seen++;
    if (f.cells_seen == f.ncells) begin
      rd_frame[o] = null;
      if (outstanding[o].size() > 0 && outstanding[o][0] == f) void'(outstanding[o].pop_front());
      else fail($sformatf("output %0d finished frame %0d out of order", o, f.id));
      release_frame(f);
      retire_total++;
    end
  endtask

  // A cut frame ends once every cell has been requested or freed by the tail.
  task automatic cut_settle(int o);
    int n;
    n = 0;
    while (n < cut_list[o].size()) begin
      frame_t f;
      f = cut_list[o][n];
      if (f.freed.size() == f.ncells) begin
        release_frame(f);
        retire_total++;
        cut_list[o].delete(n);
      end else begin
        n++;
      end
    end
  endtask

  // Tail frees and the cut handshake.
  task automatic sample_cut();
    for (int o = 0; o < O; o++) begin
      if (rd_qm_cut_valid[o] && qm_rd_cut_ready[o]) begin
        cut_on[o] = 0;
        cut_taken_wait[o] = cyc - cut_raised_cyc[o];
      end
      if (qm_rd_tail_valid[o] && rd_qm_tail_ready[o]) begin
        int cptr;
        bit found;
        cptr  = int'(qm_rd_tail_cell[o*CELL_W+:CELL_W]);
        found = 0;
        foreach (cut_list[o][n]) begin
          frame_t f;
          f = cut_list[o][n];
          foreach (f.cells[k]) begin
            if (f.cells[k] == cptr && !found) begin
              found = 1;
              `QM_CHECK(!f.freed.exists(cptr), $sformatf(
                        "output %0d tail frees cell %0d of cut frame %0d twice", o, cptr, f.id))
              `QM_CHECK(int'(qm_rd_tail_port[o*PORT_W+:PORT_W]) == f.port &&
                        int'(qm_rd_tail_class[o*CLASS_W+:CLASS_W]) == f.voq % NUM_CLASSES,
                        $sformatf("output %0d tail free of cell %0d has the wrong port or class",
                                  o, cptr))
              f.freed[cptr] = 1;
              cut_frees++;
            end
          end
        end
        if (!found) fail($sformatf("output %0d tail frees cell %0d of no cut frame", o, cptr));
        cut_settle(o);
      end
    end
  endtask

  // Truncate the frame in progress on output o, with the close that follows it unless told.
  task automatic cut_now(int o, bit close = 1);
    frame_t f;
    f = rd_frame[o];
    rd_frame[o] = null;
    if (outstanding[o].size() > 0 && outstanding[o][0] == f) void'(outstanding[o].pop_front());
    else fail($sformatf("output %0d cut frame %0d out of order", o, f.id));
    foreach (f.cells[k]) if (k < f.cells_seen) f.freed[f.cells[k]] = 1;
    cut_list[o].push_back(f);
    cut_on[o] = 1;
    cut_raised_cyc[o] = cyc;
    closing[o] = close;
    close_wait[o] = close;
  endtask

  // DRIVE
  // Inputs change on the falling edge, so every edge samples settled values.
  always @(negedge clk) begin
    timebase_ns <= TIME_W'((64'(cyc) * 25) / 12);
    if (!rst_n) begin
      idle_inputs();
    end else begin
      drive_cycle();
    end
  end

  task automatic idle_inputs();
    ing_qm_link_valid <= '0;
    ing_qm_link_cell <= '0;
    ing_qm_link_next <= '0;
    ing_qm_enq_valid <= '0;
    ing_qm_enq_voq <= '0;
    ing_qm_enq_desc <= '0;
    drn_qm_disp_valid <= '0;
    drn_qm_disp_voq <= '0;
    drn_qm_disp_seq <= '0;
    drn_qm_view_row <= '0;
    drn_qm_scan_voq <= '0;
    drn_qm_rst_valid <= 1'b0;
    drn_qm_rst_voq <= '0;
    drn_qm_rst_desc <= '0;
    drn_close_req <= '0;
    rd_qm_req_ready <= '1;
    rd_qm_busy_valid <= '0;
    rd_qm_busy_seq <= '0;
    rd_qm_cut_valid <= '0;
    rd_qm_cut_seq <= '0;
    rd_qm_tail_ready <= '1;
  endtask

  function automatic bit owns_restore(int o);
    foreach (rst_todo[k]) if (rst_todo[k].out == o) return 1;
    if (drn_qm_rst_valid && rst_cur != null && rst_cur.out == o) return 1;
    return 0;
  endfunction

  task automatic drive_cycle();
    // enqueues
    for (int p = 0; p < P; p++) begin
      if (ing_qm_enq_valid[p] && !enq_fired[p]) begin
        // hold
      end else begin
        ing_qm_enq_valid[p] <= 1'b0;
        if (enq_todo[p].size() > 0 && enq_at[p][0] <= cyc && enq_todo[p][0].links_left == 0) begin
          enq_cur[p] = enq_todo[p].pop_front();
          void'(enq_at[p].pop_front());
          ing_qm_enq_valid[p] <= 1'b1;
          ing_qm_enq_voq[p*VOQ_W+:VOQ_W] <= enq_cur[p].voq;
          ing_qm_enq_desc[p*DESC_W+:DESC_W] <= enq_cur[p].desc();
        end
      end
    end

    // dispatches
    if (rt_judge) round_trip_drive();
    for (int o = 0; o < O; o++) begin
      if (closing[o] && !close_wait[o] && !owns_restore(o) && !(drn_qm_disp_valid[o]))
        closing[o] = 0;
      if (drn_qm_disp_valid[o] && !disp_fired[o]) begin
        // hold
      end else begin
        int v;
        v = -1;
        drn_qm_disp_valid[o] <= 1'b0;
        if (disp_todo[o].size() > 0) begin
          if (disp_at[o][0] <= cyc && view_ready[disp_todo[o][0]]) begin
            v = disp_todo[o].pop_front();
            void'(disp_at[o].pop_front());
          end
        end else if (rand_disp && !closing[o] && outstanding[o].size() < DISP_MAX) begin
          v = pick_voq(o);
        end
        if (v >= 0) begin
          drn_qm_disp_valid[o] <= 1'b1;
          drn_qm_disp_voq[o*VOQ_W+:VOQ_W] <= v;
          drn_qm_disp_seq[o*SEQ_W+:SEQ_W] <= disp_seq[o];
        end
      end
    end

    // rewinds: the newest unretired frames of an output go back in reverse order
    if (rand_rewind) begin
      for (int o = 0; o < O; o++) begin
        if (!closing[o] && !drn_qm_disp_valid[o] && outstanding[o].size() > 0 && $urandom_range(
                199
            ) == 0) begin
          closing[o] = 1;
          close_wait[o] = 1;
        end
      end
    end

    // restore
    if (drn_qm_rst_valid && !rst_fired) begin
      // hold
    end else begin
      drn_qm_rst_valid <= 1'b0;
      if (rst_todo.size() > 0) begin
        rst_cur = rst_todo.pop_front();
        drn_qm_rst_valid <= 1'b1;
        drn_qm_rst_voq   <= rst_cur.voq;
        drn_qm_rst_desc  <= rst_cur.desc();
      end
    end

    // views and scan
    for (int o = 0; o < O; o++) begin
      int row;
      if (view_pin[o] >= 0) row = view_pin[o];
      else if (disp_todo[o].size() > 0) row = disp_todo[o][0] / NUM_CLASSES;
      else if (o < HOT_ROWS && $urandom_range(3) != 0)
        row = o + O * $urandom_range((HOT_ROWS - 1 - o) / O);
      else row = $urandom_range(HOT_ROWS - 1);
      drn_qm_view_row[o*ROW_W+:ROW_W] <= row;
    end
    drn_qm_scan_voq <= $urandom_range(HOT_ROWS * NUM_CLASSES - 1);

    drive_walk();
    if (rand_enq) random_arrivals();
  endtask

  function automatic bit rt_busy();
    for (int o = 0; o < O; o++) if (rt_left[o] > 0) return 1;
    return 0;
  endfunction

  task automatic round_trip_drive();
    for (int o = 0; o < O; o++) begin
      int v;
      v = rt_voq[o];
      if (rt_left[o] == 0 || disp_todo[o].size() > 0) continue;
      if (drn_qm_disp_valid[o] && !disp_fired[o]) continue;
      if (cyc < rt_last[o] + RT_CADENCE || model_q[v].size() == 0) continue;
      if (!rt_seen.exists(model_q[v][0].id) || rt_seen[model_q[v][0].id] > cyc - RT_SELECT) continue;
      put_disp(o, v, cyc);
      rt_left[o]--;
    end
  endtask

  task automatic drive_walk();
    for (int p = 0; p < P; p++) begin
      if (!(ing_qm_link_valid[p] && !link_fired[p])) begin
        ing_qm_link_valid[p] <= 1'b0;
        if (link_cell_todo[p].size() > 0) begin
          link_cur[p] = link_frame_todo[p].pop_front();
          ing_qm_link_valid[p] <= 1'b1;
          ing_qm_link_cell[p*CELL_W+:CELL_W] <= link_cell_todo[p].pop_front();
          ing_qm_link_next[p*CELL_W+:CELL_W] <= link_next_todo[p].pop_front();
        end
      end
    end
    for (int o = 0; o < O; o++) begin
      // the read path drops what it takes during a close, so it keeps taking
      rd_qm_req_ready[o] <= (close_wait[o] || !rd_block[o]) && ($urandom_range(3) != 0) &&
          (req_budget[o] != 0);
      rd_qm_cut_valid[o] <= cut_on[o];
      if (cut_list[o].size() > 0)
        rd_qm_cut_seq[o*SEQ_W+:SEQ_W] <= cut_list[o][cut_list[o].size()-1].seq[SEQ_W-1:0];
      rd_qm_tail_ready[o] <= ($urandom_range(99) < tail_pct[o]);
      rd_qm_busy_valid[o] <= (rd_frame[o] != null);
      rd_qm_busy_seq[o*SEQ_W+:SEQ_W] <= (rd_frame[o] != null) ? rd_frame[o].seq : 0;
      drn_close_req[o] <= close_wait[o];
    end
  endtask

  function automatic int pick_voq(int o);
    int cand[$];
    for (int r = o; r < HOT_ROWS; r += O) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int v;
        v = voq_of(r, c);
        if (model_q[v].size() > 0 && rst_pending[v] == 0 && view_ready[v]) cand.push_back(v);
      end
    end
    if (cand.size() == 0 || $urandom_range(3) == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  // Take the newest n outstanding frames of output o and queue their restores newest first.
  function automatic void rewind(int o, int n);
    for (int k = 0; k < n && outstanding[o].size() > 0; k++) begin
      frame_t f;
      f = outstanding[o].pop_back();
      rst_pending[f.voq]++;
      rst_todo.push_back(f);
    end
  endfunction

  function automatic void random_arrivals();
    for (int p = 0; p < P; p++) begin
      if (enq_todo[p].size() < 2 && free_cells.size() > 4 * MAX_CELLS && $urandom_range(
              2
          ) == 0) begin
        int v;
        v = voq_of($urandom_range(HOT_ROWS - 1), $urandom_range(NUM_CLASSES - 1));
        enq_todo[p].push_back(new_frame(p, v, rand_len()));
        enq_at[p].push_back(0);
      end
    end
  endfunction

  // DIRECTED HELPERS
  function automatic bit phase_now();
    return dut.u_table.tbl_phase_q;
  endfunction

  // First cycle at or after 'from' whose parity is 'par'.
  function automatic int slot_at(int from, int par);
    int t;
    t = from;
    if (((phase_now() + t - cyc) & 1) != par) t++;
    return t;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_quiet();
    int guard;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (guard < 2000 && (busy_drivers() || rst_todo.size() > 0 || drn_qm_rst_valid));
    if (guard >= 2000) begin
      for (int p = 0; p < P; p++) begin
        if (enq_todo[p].size() > 0 || ing_qm_enq_valid[p] || link_cell_todo[p].size() > 0)
          $display(
              "port %0d: %0d enqueues, %0d link writes waiting, valid %b%b",
              p,
              enq_todo[p].size(),
              link_cell_todo[p].size(),
              ing_qm_enq_valid[p],
              ing_qm_link_valid[p]
          );
      end
      for (int o = 0; o < O; o++) begin
        if (disp_todo[o].size() > 0 || drn_qm_disp_valid[o] || close_wait[o])
          $display(
              "output %0d: %0d dispatches waiting, valid %b, close %b",
              o,
              disp_todo[o].size(),
              drn_qm_disp_valid[o],
              close_wait[o]
          );
      end
      $display("%0d restores waiting", rst_todo.size());
    end
    `QM_CHECK(guard < 2000, "drivers did not finish")
    wait_cycles(6);
  endtask

  function automatic bit busy_drivers();
    for (int p = 0; p < P; p++) if (enq_todo[p].size() > 0 || ing_qm_enq_valid[p]) return 1;
    for (int o = 0; o < O; o++) if (close_wait[o]) return 1;
    for (int o = 0; o < O; o++) if (disp_todo[o].size() > 0 || drn_qm_disp_valid[o]) return 1;
    return 0;
  endfunction

  task automatic put_frame(int p, int v, int at);
    enq_todo[p].push_back(new_frame(p, v, rand_len()));
    enq_at[p].push_back(at);
  endtask

  task automatic put_disp(int o, int v, int at);
    disp_todo[o].push_back(v);
    disp_at[o].push_back(at);
  endtask

  // Empty one VOQ through its owner and let the frames retire.
  task automatic drain_voq(int v);
    int o;
    int n;
    o = owner_of(v);
    n = model_q[v].size();
    for (int k = 0; k < n; k++) put_disp(o, v, 0);
    wait_quiet();
    `QM_CHECK(model_q[v].size() == 0, $sformatf("VOQ %0d not drained", v))
  endtask

  task automatic release_outstanding();
    int guard;
    guard = 0;
    while (guard < 20000 && !no_outstanding()) begin
      @(posedge clk);
      guard++;
    end
    `QM_CHECK(no_outstanding(), "dispatched frames never finished on the read path")
  endtask

  function automatic bit no_outstanding();
    for (int o = 0; o < O; o++) if (outstanding[o].size() > 0) return 0;
    return 1;
  endfunction

  // DIRECTED CASES
  task automatic case_only_and_splice();
    for (int k = 0; k < 4; k++) begin
      int v;
      int o;
      int p;
      int t;
      v = voq_of(k % HOT_ROWS, k);
      o = owner_of(v);
      p = (o + 2 * k) % P;
      if ((p % 2) != (o % 2)) p = (p + 1) % P;
      put_frame(p, v, 0);
      wait_quiet();
      t = slot_at(cyc + 3, o % 2);
      put_disp(o, v, t);
      put_frame(p, v, t);
      wait_quiet();
      drain_voq(v);
    end
  endtask

  // Splices from two cycles before to three cycles after a dequeue. A splice just before the
  // dequeue leaves its link write queued when the new head's fetch reads the same entry.
  task automatic case_splice_in_flight();
    for (int depth = 1; depth <= 3; depth++) begin
      for (int d = -2; d < 4; d++) begin
        int v;
        int o;
        int p;
        int t;
        int lane;
        v = voq_of((depth + d + 2) % HOT_ROWS, (depth * 3 + d + 2) % NUM_CLASSES);
        o = owner_of(v);
        for (int k = 0; k <= depth; k++) put_frame(k % P, v, 0);
        wait_quiet();
        t = slot_at(cyc + 5, o % 2);
        lane = (d + 2) % (P / 2);
        p = (((o + d) % 2 + 2) % 2 == 0) ? 2 * lane : 2 * lane + 1;
        put_disp(o, v, t);
        put_frame(p, v, t + d);
        wait_quiet();
        drain_voq(v);
      end
    end
  endtask

  task automatic case_two_ports();
    for (int depth = 0; depth <= 2; depth++) begin
      for (int with_disp = 0; with_disp < 2; with_disp++) begin
        int v;
        int o;
        int t;
        int par;
        v = voq_of((depth + 2 * with_disp) % HOT_ROWS, 5 - depth);
        o = owner_of(v);
        for (int k = 0; k < depth; k++) put_frame(k, v, 0);
        wait_quiet();
        par = (with_disp && depth > 0) ? o % 2 : depth % 2;
        t   = slot_at(cyc + 3, par);
        for (int p = par; p < P; p += 2) put_frame(p, v, t);
        if (with_disp && depth > 0) put_disp(o, v, t);
        wait_quiet();
        drain_voq(v);
      end
    end
  endtask

  task automatic case_restore();
    for (int depth = 1; depth <= (short_run ? 3 : 5); depth++) begin
      for (int taken = 1; taken <= depth; taken++) begin
        for (int late = 0; late < 2; late++) begin
          int v;
          int o;
          v = voq_of((depth + taken) % HOT_ROWS, (late + depth) % NUM_CLASSES);
          o = owner_of(v);
          for (int k = 0; k < depth; k++) put_frame(k % P, v, 0);
          wait_quiet();
          // nothing starts on the read path, so every dispatched frame is rewound
          rd_block[o] = 1;
          for (int k = 0; k < taken; k++) put_disp(o, v, 0);
          if (late) begin
            wait_quiet();
          end else begin
            while (disp_todo[o].size() > 0 || drn_qm_disp_valid[o]) @(negedge clk);
          end
          closing[o]    = 1;
          close_wait[o] = 1;
          for (int guard = 0; guard < 2000 && close_wait[o]; guard++) @(posedge clk);
          `QM_CHECK(!close_wait[o], $sformatf("close of output %0d never acknowledged", o))
          rd_block[o] = 0;
          wait_quiet();
          `QM_CHECK(model_q[v].size() == depth, $sformatf(
                    "restore left VOQ %0d with %0d frames", v, model_q[v].size()))
          // later frames splice behind restored ones in both chains
          if (late) begin
            put_frame(1 % P, v, 0);
            put_frame(2 % P, v, 0);
            wait_quiet();
          end
          drain_voq(v);
          release_outstanding();
        end
      end
    end
  endtask

  // Ten frames of one VOQ leave as fast as the view lets them, with the view of the output
  // held on the VOQ's row, so that every fetch is timed.
  task automatic case_back_to_back();
    for (int k = 0; k < 3; k++) begin
      int v;
      int o;
      v = voq_of(k % HOT_ROWS, 7 - k);
      o = owner_of(v);
      for (int n = 0; n < 10; n++) put_frame(n % P, v, 0);
      wait_quiet();
      view_pin[o] = v / NUM_CLASSES;
      fetch_judge = 1;
      last_disp_cyc[o] = -1;
      disp_gap_max[o] = 0;
      for (int n = 0; n < 10; n++) put_disp(o, v, 0);
      wait_quiet();
      fetch_judge = 0;
      view_pin[o] = -1;
      // The view shows a returning fetch in the next cycle, so the gaps alternate between two
      // and three cycles.
      `QM_CHECK(disp_gap_max[o] <= 3 && (last_disp_cyc[o] - first_disp_cyc[o]) <= 21, $sformatf(
                "back-to-back dispatches of VOQ %0d on output %0d spaced up to %0d cycles, %0d in all",
                v,
                o,
                disp_gap_max[o],
                last_disp_cyc[o] - first_disp_cyc[o]
                ))
      $display("back to back VOQ %0d: 10 dispatches in %0d cycles, widest gap %0d", v,
               last_disp_cyc[o] - first_disp_cyc[o], disp_gap_max[o]);
    end
    `QM_CHECK(fetch_checked >= 3 * 8, $sformatf("only %0d fetches timed", fetch_checked))
    $display("fetch to view: %0d fetches timed, slowest %0d cycles", fetch_checked, fetch_worst);
  endtask

  // Every output serves a VOQ of its own as an uplink would, all starting in one cycle, so that
  // the fetches meet at the frame-link banks. The round trip from the dispatch of frame F to the
  // first cycle in which the output could dispatch F+2 must not exceed ROUND_TRIP_MAX.
  task automatic case_round_trip();
    int rounds;
    int worst;
    int count[int];
    rounds = short_run ? 2 : 16;
    worst = 0;
    for (int r = 0; r < rounds; r++) begin
      int start;
      for (int o = 0; o < O; o++) begin
        rt_voq[o] = voq_of(o + O * (r % 2), (r + o) % NUM_CLASSES);
        for (int n = 0; n < RT_FRAMES; n++) put_frame((o + n) % P, rt_voq[o], 0);
      end
      wait_quiet();
      for (int o = 0; o < O; o++) begin
        view_pin[o] = rt_voq[o] / NUM_CLASSES;
        rt_left[o] = RT_FRAMES;
        rt_last[o] = -RT_CADENCE;
        rt_acc[o].delete();
      end
      // every view shows its row before the first sighting counts
      wait_cycles(4);
      rt_seen.delete();
      rt_judge = 1;
      for (int guard = 0; guard < 2000 && rt_busy(); guard++) @(posedge clk);
      wait_quiet();
      rt_judge = 0;
      for (int o = 0; o < O; o++) begin
        view_pin[o] = -1;
        `QM_CHECK(rt_acc[o].size() == RT_FRAMES, $sformatf(
                  "output %0d dispatched %0d of %0d frames in the round-trip case", o,
                  rt_acc[o].size(), RT_FRAMES))
        start = rt_acc[o][0];
        `QM_CHECK(start == rt_acc[0][0], $sformatf(
                  "output %0d started in cycle %0d, output 0 in %0d", o, start, rt_acc[0][0]))
        for (int n = 0; n + 2 < rt_acc[o].size(); n++) begin
          int trip;
          trip = rt_acc[o][n+2] - rt_acc[o][n];
          count[trip] = count.exists(trip) ? count[trip] + 1 : 1;
          if (trip > worst) worst = trip;
          `QM_CHECK(trip <= ROUND_TRIP_MAX, $sformatf(
                    "output %0d VOQ %0d round trip of %0d cycles from the dispatch in cycle %0d",
                    o, rt_voq[o], trip, rt_acc[o][n]))
        end
      end
      release_outstanding();
    end
    foreach (count[t]) $display("round trip of %0d cycles: %0d times", t, count[t]);
    $display("round trip with %0d outputs at once: longest %0d cycles", O, worst);
  endtask

  // A VOQ of five or more frames leaves service after its owner took one or two, and another
  // output and then the packet path serve it again. Both chain heads stay in the table while no
  // output serves the VOQ, and the checks of every dispatch see order and count.
  task automatic case_reserve();
    for (int depth = 5; depth <= 7; depth++) begin
      for (int taken = 1; taken <= 2; taken++) begin
        int v;
        int first;
        int second;
        int n;
        v = voq_of((depth + taken) % HOT_ROWS, (depth * 3 + taken) % NUM_CLASSES);
        first = owner_of(v);
        second = (first + 1 + taken) % (O - 1);
        if (second == first) second = (second + 1) % (O - 1);
        for (int k = 0; k < depth; k++) put_frame(k % P, v, 0);
        wait_quiet();
        n = model_q[v].size();
        `QM_CHECK(n == depth, $sformatf("VOQ %0d holds %0d frames, %0d enqueued", v, n, depth))
        for (int k = 0; k < taken; k++) put_disp(first, v, 0);
        wait_quiet();
        release_outstanding();
        // out of service for a while, then another uplink
        wait_cycles(20);
        `QM_CHECK(dut.u_table.ent_hv[v] && dut.u_table.ent_nv[v] && dut.u_table.ent_nr[v],
                  $sformatf("VOQ %0d out of service without both chain heads", v))
        for (int k = 0; k < taken; k++) put_disp(second, v, 0);
        wait_quiet();
        release_outstanding();
        wait_cycles(20);
        // the packet path takes the rest
        n = model_q[v].size();
        for (int k = 0; k < n; k++) put_disp(O - 1, v, 0);
        wait_quiet();
        release_outstanding();
        `QM_CHECK(model_q[v].size() == 0 && n == depth - 2 * taken, $sformatf(
                  "VOQ %0d left %0d frames, the packet path took %0d of %0d", v,
                  model_q[v].size(), n, depth - 2 * taken))
        cov_reserve++;
      end
    end
  endtask

  // The dispatch of A starts the read of A's link entry in bank b, and in the same cycle every
  // port of the dispatch's parity splices onto a filler VOQ whose frame ahead of the tail lies
  // in bank b, and a second output dispatches a head that also lies in bank b. The reads must go
  // first and the writes must still land in order, which the model checks when the VOQs drain.
  task automatic case_meet();
    for (int rep = 0; rep < (short_run ? 2 : 4); rep++) begin
      int bank;
      int v;
      int v2;
      int o;
      int o2;
      int t;
      int meets_before;
      int fill_voq[$];
      int fill_port[$];
      int fill_row[$];
      bank = $urandom_range(NUM_BANKS - 1);
      v = voq_of(rep % HOT_ROWS, rep % NUM_CLASSES);
      o = owner_of(v);
      o2 = (o + 2 < O) ? o + 2 : o - 2;
      v2 = voq_of(o2, (rep + 3) % NUM_CLASSES);
      for (int n = 0; n < 3; n++) begin
        enq_todo[0].push_back(new_frame(0, v, MIN_FRAME + 64 * n, (n == 0) ? bank : -1));
        enq_at[0].push_back(0);
        enq_todo[1].push_back(new_frame(1, v2, MIN_FRAME + 64 * n, (n == 0) ? bank : -1));
        enq_at[1].push_back(0);
      end
      for (int p = o % 2; p < P; p += 2) begin
        int w;
        w = -1;
        for (int r = 0; r < HOT_ROWS && w < 0; r++) begin
          int row;
          row = (3 * rep + p + r) % HOT_ROWS;
          if (row % O != o && row % O != o2 && !(row inside {fill_row}))
            w = voq_of(row, (p + 5) % NUM_CLASSES);
        end
        if (w < 0) continue;
        fill_row.push_back(w / NUM_CLASSES);
        fill_voq.push_back(w);
        fill_port.push_back(p);
        enq_todo[p].push_back(new_frame(p, w, MIN_FRAME, bank));
        enq_at[p].push_back(0);
        enq_todo[p].push_back(new_frame(p, w, MIN_FRAME));
        enq_at[p].push_back(0);
      end
      wait_quiet();

      t = slot_at(cyc + 5, o % 2);
      put_disp(o, v, t);
      put_disp(o2, v2, t);
      foreach (fill_voq[k]) begin
        enq_todo[fill_port[k]].push_back(new_frame(fill_port[k], fill_voq[k], MIN_FRAME));
        enq_at[fill_port[k]].push_back(t);
      end
      meets_before = cov_meet;
      wait_quiet();
      $display("meet %0d: bank %0d, %0d splices, %0d cycles of reads meeting writes", rep, bank,
               fill_voq.size(), cov_meet - meets_before);
      `QM_CHECK(cov_meet > meets_before, $sformatf(
                "meet %0d: no read met a write at bank %0d", rep, bank))
      drain_voq(v);
      drain_voq(v2);
      foreach (fill_voq[k]) drain_voq(fill_voq[k]);
      release_outstanding();
    end
  endtask

  // A frame C is spliced behind B in a VOQ holding A and B, and the VOQ's output dequeues A
  // 'gap' cycles later, so the fetch of B's link entry meets the write of C. With a gap of one
  // the write is still queued because the fetch holds the bank port. Longer gaps need older
  // writes ahead of it: ports 0 to 3 splice one-cell frames onto filler VOQs whose tails lie
  // in B's bank in the two cycles before C and beside it, which leaves C's write behind three
  // others without raising the stall. Without the fillers, gaps of two and three read C's
  // link from the RAM instead. The model checks C when it is dispatched.
  task automatic case_forward();
    for (int gap = 1; gap <= 3; gap++) begin
      for (int backlog = 0; backlog < 2; backlog++) begin
        int v;
        int o;
        int bank;
        int par;
        int e;
        int fill_voq[4];
        int forwarded_before;
        v = voq_of((gap + 2 * backlog) % HOT_ROWS, (gap + backlog + 1) % NUM_CLASSES);
        o = owner_of(v);
        bank = $urandom_range(NUM_BANKS - 1);
        for (int k = 0; k < 4; k++) begin
          fill_voq[k] = voq_of((gap + 2 * backlog + 1 + k) % HOT_ROWS, (k + 3) % NUM_CLASSES);
        end

        // A, then B in the chosen bank, and one frame in that bank on every filler VOQ
        enq_todo[0].push_back(new_frame(0, v, MIN_FRAME));
        enq_at[0].push_back(0);
        enq_todo[0].push_back(new_frame(0, v, MIN_FRAME, bank));
        enq_at[0].push_back(0);
        if (backlog) begin
          for (int k = 0; k < 4; k++) begin
            enq_todo[k].push_back(new_frame(k, fill_voq[k], MIN_FRAME, bank));
            enq_at[k].push_back(0);
          end
        end
        wait_quiet();

        par = ((o - gap) % 2 + 2) % 2;
        e   = slot_at(cyc + 6, par);
        if (backlog) begin
          enq_todo[par].push_back(new_frame(par, fill_voq[par], MIN_FRAME, bank));
          enq_at[par].push_back(e - 2);
          enq_todo[par+2].push_back(new_frame(par + 2, fill_voq[par+2], MIN_FRAME, bank));
          enq_at[par+2].push_back(e - 2);
          enq_todo[1-par].push_back(new_frame(1 - par, fill_voq[1-par], MIN_FRAME, bank));
          enq_at[1-par].push_back(e - 1);
          enq_todo[3-par].push_back(new_frame(3 - par, fill_voq[3-par], MIN_FRAME, bank));
          enq_at[3-par].push_back(e - 1);
          enq_todo[par].push_back(new_frame(par, fill_voq[par], MIN_FRAME, bank));
          enq_at[par].push_back(e);
        end
        enq_todo[par+2].push_back(new_frame(par + 2, v, MIN_FRAME));
        enq_at[par+2].push_back(e);
        put_disp(o, v, e + gap);
        forwarded_before = cov_forward;
        wait_quiet();
        $display("forward gap %0d backlog %0d: %0d forwarded", gap, backlog,
                 cov_forward - forwarded_before);
        drain_voq(v);
        if (backlog) for (int k = 0; k < 4; k++) drain_voq(fill_voq[k]);
        release_outstanding();
      end
    end
  endtask

  int random_cycles = RANDOM_CYCLES;

  // Cuts on output 0. A short frame is cut after the walker has loaded the frame behind it, so
  // the queues handed to the tail hold cells of both. Then, with the tail held, a frame is cut
  // and the next window's frame is cut as well, and that second cut must not wait for the tail.
  localparam CUT_TAKE_MAX = 12;  // cut raised to its transfer, with a parked slot free

  task automatic wait_cut_free(string what);
    int guard;
    guard = 0;
    while (guard < 4000 && cut_list[0].size() > 0) begin
      @(posedge clk);
      guard++;
    end
    `QM_CHECK(cut_list[0].size() == 0, $sformatf("%s: cells of a cut frame never freed", what))
  endtask

  task automatic wait_cut_at(int cells);
    int guard;
    guard = 0;
    while (guard < 4000 && !(rd_frame[0] != null && rd_frame[0].cells_seen >= cells)) begin
      @(posedge clk);
      guard++;
    end
    `QM_CHECK(guard < 4000, "cut: frame never started")
    @(negedge clk);
  endtask

  task automatic wait_cut_taken(string what);
    int guard;
    guard = 0;
    while (guard < 4000 && (cut_on[0] || close_wait[0])) begin
      @(posedge clk);
      guard++;
    end
    `QM_CHECK(!cut_on[0] && !close_wait[0], $sformatf("%s: cut or close never taken", what))
  endtask

  task automatic case_cut();
    int v;
    int frees_before;
    int guard;
    int wait_first;
    v = voq_of(0, NUM_CLASSES - 1);

    // cut after the next frame was loaded
    enq_todo[0].push_back(new_frame(0, v, 4 * CELL_BYTES));
    enq_at[0].push_back(0);
    enq_todo[0].push_back(new_frame(0, v, MAX_FRAME));
    enq_at[0].push_back(0);
    wait_quiet();
    req_budget[0] = 1;
    put_disp(0, v, 0);
    put_disp(0, v, 0);
    guard = 0;
    while (guard < 2000 && !(rd_frame[0] != null && outstanding[0].size() == 2 &&
                              dut.u_walk.g_out[0].u_walker.walk_active &&
                              dut.u_walk.g_out[0].u_walker.walk_seq ==
                              outstanding[0][1].seq[SEQ_W-1:0])) begin
      @(posedge clk);
      guard++;
    end
    `QM_CHECK(guard < 2000, "cut: the walker never loaded the frame behind the first")
    @(negedge clk);
    frees_before = cut_frees;
    cut_now(0);
    req_budget[0] = -1;
    wait_cut_taken("next loaded");
    wait_cut_free("next loaded");
    `QM_CHECK(cut_frees > frees_before, "cut: no cell of the short frame freed by the tail")
    $display("cut with the next frame loaded: %0d cells freed by the tail",
             cut_frees - frees_before);
    wait_quiet();

    // a tail freed while the next frame streams and link writes crowd the banks, with the close
    // left out so that both contexts read links
    begin
      int v1;
      v1 = voq_of(1, NUM_CLASSES - 1);
      enq_todo[0].push_back(new_frame(0, v, MAX_FRAME));
      enq_at[0].push_back(0);
      enq_todo[0].push_back(new_frame(0, v, MAX_FRAME));
      enq_at[0].push_back(0);
      wait_quiet();
      put_disp(0, v, 0);
      put_disp(0, v, 0);
      wait_cut_at(8);
      for (int p = 1; p < P && p < 7; p++) begin
        enq_todo[p].push_back(new_frame(p, v1, MAX_FRAME));
        enq_at[p].push_back(0);
      end
      frees_before = cut_frees;
      cut_now(0, 0);
      guard = 0;
      while (guard < 4000 && (cut_list[0].size() > 0 || outstanding[0].size() > 0)) begin
        @(posedge clk);
        guard++;
      end
      `QM_CHECK(guard < 4000, "cut: tail or next frame not done while links were written")
      $display("tail beside the next frame: %0d cells freed by the tail, done in %0d cycles",
               cut_frees - frees_before, guard);
      wait_quiet();
      drain_voq(v1);
      release_outstanding();
    end

    // a second cut while the tail is still held
    enq_todo[0].push_back(new_frame(0, v, MAX_FRAME));
    enq_at[0].push_back(0);
    enq_todo[0].push_back(new_frame(0, v, MAX_FRAME));
    enq_at[0].push_back(0);
    wait_quiet();
    tail_pct[0] = 0;
    put_disp(0, v, 0);
    put_disp(0, v, 0);
    wait_cut_at(8);
    cut_now(0);
    wait_cut_taken("first of two");
    wait_first = cut_taken_wait[0];
    wait_quiet();
    put_disp(0, v, 0);
    put_disp(0, v, 0);
    wait_cut_at(8);
    cut_now(0);
    wait_cut_taken("second of two");
    `QM_CHECK(wait_first <= CUT_TAKE_MAX && cut_taken_wait[0] <= CUT_TAKE_MAX, $sformatf(
              "cut: cuts taken %0d and %0d cycles after they were raised, the tail held",
              wait_first, cut_taken_wait[0]))
    $display("two cuts with the tail held: taken after %0d and %0d cycles", wait_first,
             cut_taken_wait[0]);
    wait_quiet();
    tail_pct[0] = 50;
    wait_cut_free("two cuts");
    tail_pct[0] = 100;
    drain_voq(v);
    release_outstanding();
  endtask

  // Cut with a late close. An earlier cut holds the tail context, so frame B's rest is parked
  // when B is cut, and the dispatch of the next frame C is in flight at the cut. The close waits
  // for that dispatch and comes 'delay' cycles after the cut, as the uplink's close does, so the
  // walker can load C before it. The next cell of B is on the even or the odd chain, and the
  // first request of C must be its first cell either way.
  localparam LATE_CLOSE_MAX = 8;

  frame_t late_next;  // frame whose first request is checked
  bit late_next_seen;
  int late_park_chain = -1;  // emit chain of the walking context at the park
  int late_loads[2] = '{0, 0};  // C loaded before the close, by that chain

  always @(posedge clk) begin
    if (rst_n && late_next != null) begin
      if (dut.u_walk.g_out[0].u_walker.park)
        late_park_chain = dut.u_walk.g_out[0].u_walker.role_q ?
            dut.u_walk.g_out[0].u_walker.g_ctx[1].u_ctx.emit_chain_q :
            dut.u_walk.g_out[0].u_walker.g_ctx[0].u_ctx.emit_chain_q;
      if (late_park_chain >= 0 && late_next.out == 0 && dut.u_walk.g_out[0].u_walker.ctx_load &&
          dut.u_walk.g_out[0].u_walker.frm_head[DESC_W+VOQ_W+:SEQ_W] == late_next.seq[SEQ_W-1:0])
        late_loads[late_park_chain]++;
      if (qm_rd_req_valid[0] && rd_qm_req_ready[0] && late_next.out == 0 && !late_next_seen &&
          qm_rd_req_meta[META_SEQ_LSB+:SEQ_W] == late_next.seq[SEQ_W-1:0]) begin
        late_next_seen = 1;
        `QM_CHECK(qm_rd_req_meta[META_SOP] && qm_rd_req_cell[CELL_W-1:0] == late_next.cells[0],
                  $sformatf("late close: first request of frame %0d is cell %0d, sop %0d",
                            late_next.id, qm_rd_req_cell[CELL_W-1:0], qm_rd_req_meta[META_SOP]))
      end
    end
  end

  task automatic case_late_close();
    int v;
    v = voq_of(0, NUM_CLASSES - 1);
    view_pin[0] = 0;
    for (int chain = 0; chain < 2; chain++) begin
      for (int delay = 1; delay <= LATE_CLOSE_MAX; delay++) begin
        frame_t next;

        // tail context held on a first cut
        tail_pct[0] = 0;
        enq_todo[0].push_back(new_frame(0, v, 16 * CELL_BYTES));
        enq_at[0].push_back(0);
        wait_quiet();
        put_disp(0, v, 0);
        wait_cut_at(8);
        cut_now(0);
        wait_cut_taken("late close, first cut");
        wait_quiet();

        // B stalls after 7 + chain requests, so its next cell is on the chosen chain
        enq_todo[0].push_back(new_frame(0, v, 32 * CELL_BYTES));
        enq_at[0].push_back(0);
        next = new_frame(0, v, 3 * CELL_BYTES);
        enq_todo[0].push_back(next);
        enq_at[0].push_back(0);
        wait_quiet();
        req_budget[0] = 7 + chain;
        put_disp(0, v, 0);
        wait_cut_at(7 + chain);
        wait_cycles(12);
        @(negedge clk);

        late_next = next;
        late_next_seen = 0;
        late_park_chain = -1;
        cut_now(0, 0);
        req_budget[0] = -1;
        put_disp(0, v, 0);
        repeat (delay) @(negedge clk);
        for (int guard = 0; guard < 100 && next.out != 0; guard++) @(negedge clk);
        `QM_CHECK(next.out == 0, "late close: the next frame was never dispatched")
        closing[0] = 1;
        close_wait[0] = 1;
        wait_cut_taken("late close");
        `QM_CHECK(late_park_chain == chain, $sformatf(
                  "late close, delay %0d: rest parked from chain %0d, chain %0d expected", delay,
                  late_park_chain, chain))

        tail_pct[0] = 100;
        wait_cut_free("late close");
        wait_quiet();
        late_next = null;
        drain_voq(v);
        release_outstanding();
      end
    end
    view_pin[0] = -1;
    `QM_CHECK(late_loads[0] > 0 && late_loads[1] > 0, $sformatf(
              "late close: next frame loaded before the close %0d times after even, %0d after odd",
              late_loads[0], late_loads[1]))
    $display("late close: next frame loaded before the close %0d times after even, %0d after odd",
             late_loads[0], late_loads[1]);
  endtask

  task automatic case_random();
    rand_enq = 1;
    rand_disp = 1;
    rand_rewind = 1;
    wait_cycles(random_cycles);
    rand_enq = 0;
    rand_rewind = 0;
    wait_quiet();
    // let the drain empty everything
    begin
      int guard;
      guard = 0;
      while (guard < 20000 && (!all_empty() || rst_todo.size() > 0 || drn_qm_rst_valid)) begin
        @(posedge clk);
        guard++;
      end
    end
    rand_disp = 0;
    wait_quiet();
    release_outstanding();
  endtask

  function automatic bit all_empty();
    for (int v = 0; v < NUM_VOQS; v++) if (model_q[v].size() > 0) return 0;
    return 1;
  endfunction

  // WATCHDOG
  // Every phase has a cycle budget, so a run that hangs ends with a failure of its own.
  string phase_name = "reset";
  int phase_start = 0;
  int phase_limit = 1000;

  task automatic phase(string name, int limit);
    phase_name  = name;
    phase_start = cyc;
    phase_limit = limit;
    $display("cycle %0d: %s", cyc, name);
  endtask

  always @(posedge clk) begin
    if (cyc - phase_start > phase_limit) begin
      fail($sformatf("phase %s ran past its %0d cycles", phase_name, phase_limit));
      $display("%0d passed, %0d failed", n_pass, n_fail);
      $finish;
    end
  end

  // SEQUENCE
  initial begin
    void'($value$plusargs("cycles=%d", random_cycles));
    short_run = $test$plusargs("short");
    round_trip_run = $test$plusargs("round_trip");
    for (int c = 0; c < NUM_CELLS; c++) free_cells.push_back(c);
    for (int o = 0; o < O; o++) begin
      disp_seq[o] = 0;
      last_disp_cyc[o] = -1;
      first_disp_cyc[o] = -1;
      disp_gap_max[o] = 0;
      closing[o] = 0;
      close_wait[o] = 0;
      rd_block[o] = 0;
      disp_fired[o] = 0;
      cut_on[o] = 0;
      tail_pct[o] = 100;
      req_budget[o] = -1;
      view_pin[o] = -1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        next_hidden[o][c] = 0;
        head_hidden[o][c] = 0;
      end
    end
    for (int p = 0; p < P; p++) begin
      enq_fired[p]  = 0;
      link_fired[p] = 0;
    end
    rst_fired = 0;
    for (int v = 0; v < NUM_VOQS; v++) begin
      rst_pending[v] = 0;
      model_stamp[v] = 0;
      view_ready[v] = 0;
      view_next_ready[v] = 0;
      last_change[v] = -1;
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(4);

    if (round_trip_run) begin
      phase("round trip", 60000);
      case_round_trip();
      phase("end checks", 1000);
      `QM_CHECK(all_empty(), "VOQs left non-empty in the model")
      wait_cycles(4);
      `QM_CHECK(free_cells.size() == NUM_CELLS, $sformatf(
                "%0d cells not returned", NUM_CELLS - free_cells.size()))
      $display("%0d passed, %0d failed", n_pass, n_fail);
      $finish;
    end

    phase("only and splice", 4000);
    case_only_and_splice();
    phase("splice in flight", 10000);
    case_splice_in_flight();
    phase("two ports", 6000);
    case_two_ports();
    phase("restore", 40000);
    case_restore();
    phase("back to back", 4000);
    case_back_to_back();
    phase("out of service", 20000);
    case_reserve();
    phase("forwarding", 10000);
    case_forward();
    phase("reads meeting writes", 10000);
    case_meet();
    phase("cut", 30000);
    case_cut();
    phase("late close", 10000);
    case_late_close();
    phase("random", random_cycles + 40000);
    case_random();
    phase("end checks", 1000);

    // END OF TEST
    `QM_CHECK(all_empty(), "VOQs left non-empty in the model")
    `QM_CHECK(qm_nonempty == '0, "qm_nonempty not clear at the end")
    `QM_CHECK(enq_total == retire_total, $sformatf(
              "%0d frames enqueued, %0d retired", enq_total, retire_total))
    `QM_CHECK(cov_only_and_splice > 0, "no dispatch of the only frame met a splice")
    `QM_CHECK(first_announced > 0, "no first cell was announced")
    `QM_CHECK(cov_splice_in_flight > 0, "no splice met a descriptor fetch in flight")
    `QM_CHECK(cov_splice_on_next > 0, "no splice onto the prefetched descriptor")
    `QM_CHECK(cov_two_ports > 0, "no two ports enqueued into one VOQ in one cycle")
    `QM_CHECK(cov_forward > 0, "no fetch was forwarded from a queued link write")
    `QM_CHECK(cov_rst_empty > 0, "no restore into an empty VOQ")
    `QM_CHECK(cov_rst_nonempty > 0, "no restore into a non-empty VOQ")
    `QM_CHECK(cov_rst_link > 0, "no restore in front of two or more frames")
    `QM_CHECK(cov_splice_restored > 0, "no splice wrote the link entry of a restored frame")
    `QM_CHECK(cov_meet > 0, "no refill read met a splice write at a bank")
    `QM_CHECK(cells_checked > 0, "no cell read request checked")
    `QM_CHECK(qm_rd_tail_valid == '0, "a tail free without a cut")
    `QM_CHECK(cov_reserve == 6, $sformatf("%0d of 6 VOQs served again after leaving service",
                                          cov_reserve))
    wait_cycles(4);
    `QM_CHECK(free_cells.size() == NUM_CELLS, $sformatf(
              "%0d cells not returned", NUM_CELLS - free_cells.size()))
    $display(
        "frames %0d enqueued, %0d restored; splice in flight %0d, on next %0d, two ports %0d, forwarded %0d",
        enq_total, restore_total, cov_splice_in_flight, cov_splice_on_next, cov_two_ports,
        cov_forward);
    $display(
        "reads meeting writes %0d, restores writing a link %0d, splices behind restored frames %0d",
        cov_meet, cov_rst_link, cov_splice_restored);
    $display("cells checked %0d, requests dropped in close %0d", cells_checked, dropped_total);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

endmodule
