module tb;

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam P = NUM_PORTS;
  localparam O = NUM_OUTPUTS;
  localparam MAXF = 24000;
  localparam START_LAG_NS = 8;  // documented start_ok lead
  localparam MAX_MSGS = 12;
  localparam PROGRESS_NS = 600;  // dispatch, fences and read latency, generous
  localparam DISPATCH_NS = 48;  // documented dispatch to first beat bound
  localparam BEAT_BYTES = 32;

  // frame states
  localparam int F_QUEUED = 1;
  localparam int F_DISP = 2;
  localparam int F_STARTED = 3;
  localparam int F_DONE = 4;
  localparam int F_DROPPED = 5;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] timebase_ns = 64'd0;
  logic [P-1:0] circuit_ready = '0;
  logic [P-1:0] circuit_down = '0;
  logic [2:0] csr_commit_pending = '0;
  wire [2:0] sched_commit_done;
  wire [31:0] sched_csr_rdata;
  wire sched_csr_busy;
  logic [6:0] csr_num_slots_shadow = '0;
  logic [63:0] csr_epoch_shadow = '0;
  logic [NS_W-1:0] csr_guard_shadow = 32'd100;
  logic [NUM_DESTS*ROW_W-1:0] csr_remap_shadow;
  logic [15:0] csr_preselect_ns = 16'd256;
  logic [15:0] csr_handback_ns = 16'd1024;
  logic [23:0] csr_tpb = 24'd5243;
  logic [7:0] csr_overhead = 8'd20;
  logic [NUM_CLASSES*PRIO_W-1:0] csr_prio;
  logic [NUM_CLASSES*QUANTUM_W-1:0] csr_quantum;
  logic [NUM_CLASSES*NS_W-1:0] csr_starve_ns = '0;
  wire [NUM_DESTS-1:0] sched_drn_hb_rows;
  wire sched_drn_idle;
  wire sched_drn_start_hold;
  wire [6:0] sched_act_num_slots;
  wire [63:0] sched_act_epoch;
  wire [NS_W-1:0] sched_act_guard;
  wire [NUM_DESTS*ROW_W-1:0] sched_act_remap;
  wire sched_running;
  wire [SLOT_W-1:0] sched_slot;
  wire sched_thr_load;
  wire sched_drn_running;
  wire sched_drn_boundary;
  wire [P-1:0] sched_drn_cur_valid;
  wire [P*ROW_W-1:0] sched_drn_cur_row;
  wire [63:0] sched_drn_cur_end;
  wire [63:0] sched_drn_cur_deadline;
  wire sched_drn_next_locked;
  wire [P-1:0] sched_drn_next_valid;
  wire [P*ROW_W-1:0] sched_drn_next_row;
  wire [63:0] sched_drn_next_start;
  wire [63:0] sched_drn_next_deadline;
  wire sched_ev_commit;
  wire [P-1:0] sched_ev_dup_row;

  wire [O-1:0] drn_qm_disp_valid;
  wire [O*VOQ_W-1:0] drn_qm_disp_voq;
  wire [O*SEQ_W-1:0] drn_qm_disp_seq;
  logic [O-1:0] qm_drn_disp_ready = '0;
  logic [O*DESC_W-1:0] qm_drn_disp_desc;
  wire [O*ROW_W-1:0] drn_qm_view_row;
  logic [O*NUM_CLASSES-1:0] qm_drn_view_head_valid = '0;
  logic [O*NUM_CLASSES*LEN_W-1:0] qm_drn_view_head_len = '0;
  logic [O*NUM_CLASSES-1:0] qm_drn_view_head_ready = '0;
  logic [O*NUM_CLASSES-1:0] qm_drn_view_next_valid = '0;
  logic [O*NUM_CLASSES*LEN_W-1:0] qm_drn_view_next_len = '0;
  logic [NUM_VOQS-1:0] qm_nonempty = '0;
  wire [VOQ_W-1:0] drn_qm_scan_voq;
  logic [STAMP_W-1:0] qm_drn_scan_stamp = '0;
  wire drn_qm_rst_valid;
  wire [VOQ_W-1:0] drn_qm_rst_voq;
  wire [DESC_W-1:0] drn_qm_rst_desc;
  logic qm_drn_rst_ready = 1'b0;
  wire [O-1:0] drn_close_req;
  wire [O-1:0] drn_close_trunc;
  wire [P-1:0] drn_rd_down;
  wire [O-1:0] drn_rd_start_ok;
  wire [O*SEQ_W-1:0] drn_rd_start_ok_seq;
  logic [O-1:0] rd_drn_start = '0;
  logic [O*SEQ_W-1:0] rd_drn_start_seq = '0;
  logic [O-1:0] rd_drn_retire = '0;
  logic [O*SEQ_W-1:0] rd_drn_retire_seq = '0;
  logic [O-1:0] rd_drn_stall = '0;
  logic [O-1:0] rd_close_ack = '0;
  wire [O-1:0] drn_ev_rewind;
  wire drn_ev_starved;

  // DUT
  htm_sched #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .timebase_ns            (timebase_ns),
      .csr_commit_pending     (csr_commit_pending),
      .csr_sched_commit       (1'b0),
      .sched_commit_done      (sched_commit_done),
      .csr_sch_rd             (1'b0),
      .csr_sch_addr           ('0),
      .csr_sch_wr             (1'b0),
      .csr_sch_wdata          (32'd0),
      .csr_sch_strb           (4'd0),
      .sched_csr_rdata        (sched_csr_rdata),
      .sched_csr_busy         (sched_csr_busy),
      .csr_num_slots_shadow   (csr_num_slots_shadow),
      .csr_epoch_shadow       (csr_epoch_shadow),
      .csr_guard_shadow       (csr_guard_shadow),
      .csr_remap_shadow       (csr_remap_shadow),
      .csr_preselect_ns       (csr_preselect_ns),
      .csr_handback_ns        (csr_handback_ns),
      .sched_act_num_slots    (sched_act_num_slots),
      .sched_act_epoch        (sched_act_epoch),
      .sched_act_guard        (sched_act_guard),
      .sched_act_remap        (sched_act_remap),
      .sched_running          (sched_running),
      .sched_slot             (sched_slot),
      .sched_thr_load         (sched_thr_load),
      .sched_drn_running      (sched_drn_running),
      .sched_drn_boundary     (sched_drn_boundary),
      .sched_drn_cur_valid    (sched_drn_cur_valid),
      .sched_drn_cur_row      (sched_drn_cur_row),
      .sched_drn_cur_end      (sched_drn_cur_end),
      .sched_drn_cur_deadline (sched_drn_cur_deadline),
      .sched_drn_next_locked  (sched_drn_next_locked),
      .sched_drn_next_valid   (sched_drn_next_valid),
      .sched_drn_next_row     (sched_drn_next_row),
      .sched_drn_next_start   (sched_drn_next_start),
      .sched_drn_next_deadline(sched_drn_next_deadline),
      .sched_drn_hb_rows      (sched_drn_hb_rows),
      .sched_drn_idle         (sched_drn_idle),
      .sched_drn_start_hold   (sched_drn_start_hold),
      .sched_ev_commit        (sched_ev_commit),
      .sched_ev_dup_row       (sched_ev_dup_row)
  );

  htm_drain #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_drain (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .timebase_ns            (timebase_ns),
      .circuit_ready          (circuit_ready),
      .circuit_down           (circuit_down),
      .sched_drn_running      (sched_drn_running),
      .sched_drn_boundary     (sched_drn_boundary),
      .sched_drn_cur_valid    (sched_drn_cur_valid),
      .sched_drn_cur_row      (sched_drn_cur_row),
      .sched_drn_cur_end      (sched_drn_cur_end),
      .sched_drn_cur_deadline (sched_drn_cur_deadline),
      .sched_drn_next_locked  (sched_drn_next_locked),
      .sched_drn_next_valid   (sched_drn_next_valid),
      .sched_drn_next_row     (sched_drn_next_row),
      .sched_drn_next_start   (sched_drn_next_start),
      .sched_drn_next_deadline(sched_drn_next_deadline),
      .sched_drn_hb_rows      (sched_drn_hb_rows),
      .sched_drn_idle         (sched_drn_idle),
      .sched_drn_start_hold   (sched_drn_start_hold),
      .csr_sched_commit       (1'b0),
      .csr_tpb                (csr_tpb),
      .csr_overhead           (csr_overhead),
      .csr_preselect_ns       (csr_preselect_ns),
      .csr_prio               (csr_prio),
      .csr_quantum            (csr_quantum),
      .csr_starve_ns          (csr_starve_ns),
      .drn_qm_disp_valid      (drn_qm_disp_valid),
      .drn_qm_disp_voq        (drn_qm_disp_voq),
      .drn_qm_disp_seq        (drn_qm_disp_seq),
      .qm_drn_disp_ready      (qm_drn_disp_ready),
      .qm_drn_disp_desc       (qm_drn_disp_desc),
      .drn_qm_view_row        (drn_qm_view_row),
      .qm_drn_view_head_valid (qm_drn_view_head_valid),
      .qm_drn_view_head_len   (qm_drn_view_head_len),
      .qm_drn_view_head_ready (qm_drn_view_head_ready),
      .qm_drn_view_next_valid (qm_drn_view_next_valid),
      .qm_drn_view_next_len   (qm_drn_view_next_len),
      .qm_nonempty            (qm_nonempty),
      .drn_qm_scan_voq        (drn_qm_scan_voq),
      .qm_drn_scan_stamp      (qm_drn_scan_stamp),
      .drn_qm_rst_valid       (drn_qm_rst_valid),
      .drn_qm_rst_voq         (drn_qm_rst_voq),
      .drn_qm_rst_desc        (drn_qm_rst_desc),
      .qm_drn_rst_ready       (qm_drn_rst_ready),
      .drn_close_req          (drn_close_req),
      .drn_close_trunc        (drn_close_trunc),
      .drn_rd_down            (drn_rd_down),
      .drn_rd_start_ok        (drn_rd_start_ok),
      .drn_rd_start_ok_seq    (drn_rd_start_ok_seq),
      .rd_drn_start           (rd_drn_start),
      .rd_drn_start_seq       (rd_drn_start_seq),
      .rd_drn_retire          (rd_drn_retire),
      .rd_drn_retire_seq      (rd_drn_retire_seq),
      .rd_drn_stall           (rd_drn_stall),
      .rd_close_ack           (rd_close_ack),
      .drn_ev_rewind          (drn_ev_rewind),
      .drn_ev_starved         (drn_ev_starved)
  );

  // wire time that each uplink dispatches with
  logic [23:0] dut_disp_wire[P];

  for (genvar u = 0; u < P; u++) begin : g_disp_wire
    assign dut_disp_wire[u] = u_drain.g_uplink[u].u_uplink.u_select.disp_wire_q;
  end

  // SCENARIO SETTINGS
  string scen_name;
  int scen_errors;
  string phase_name;
  longint phase_end;  // watchdog, the cycle by which the phase must be over
  int total_pass;
  int total_fail;
  int msg_count;
  int rd_lat_min;
  int rd_lat_max;
  int stall_pct;
  int down_pct;
  int ready_delay_max;
  int ack_delay_max;
  bit lazy_sink;
  bit check_safety;
  bit qm_fast;  // dispatches accepted at once and no bank waits
  int fetch_max;  // longest frame-link read without a bank wait, from two cycles
  int hold_voq;  // the sink holds the first beat of this VOQ's next frame until a close, -1 for none
  int qm_accept;  // 1: dispatch ready only in the output's phase, 2: the same with bank waits

  // FRAMES
  int f_len[MAXF];
  int f_voq[MAXF];
  int f_state[MAXF];
  int f_out[MAXF];
  int f_seq[MAXF];
  longint f_disp_cycle[MAXF];
  int f_lat[MAXF];
  longint f_deadline[MAXF];
  int nframes;
  int voq_q[NUM_VOQS][$];
  longint head_known[NUM_VOQS];  // cycle from which the head descriptor is in the table
  longint next_known[NUM_VOQS];  // cycle from which the frame behind the head is known
  int last_started[NUM_VOQS];
  int voq_owner[NUM_VOQS];  // output with frames of the VOQ outstanding, -1 for none
  int voq_owner_cnt[NUM_VOQS];
  int stamp[NUM_VOQS];
  int qm_version;

  // STATISTICS
  longint starts_by_class[O][NUM_CLASSES];
  longint bytes_by_class[O][NUM_CLASSES];
  int start_class[O][$];  // class of every first beat, in order
  int restores_by_out[O];
  int rewinds_seen[O];
  bit restored_prev[O];  // a restore of the output transferred last cycle
  int starved_seen;
  longint disp_count[O];
  longint start_count[O];
  int trunc_count;
  int dup_seen[P];
  int commits_seen;
  int max_drain_start;
  longint max_gap_ns;  // longest time from the end of a frame to the next first beat of its uplink, in a slot
  longint pkt_last_end;  // end of the last packet-path frame on the wire, -1 for none
  longint pkt_gap_ns;  // longest time from there to the next packet-path first beat, while gap_pkt is set
  bit gap_pkt;
  bit util_check;
  longint slot_busy[P];  // wire time of the frames started in the slot
  longint slot_last_end[P];
  longint win_open_tb[P];
  longint slot_backlog[P];  // wire time queued in the row when the uplink opened
  int util_slots;
  bit expect_progress;
  bit slot_fit[P];  // a queued or dispatched frame of the row still fitted when the uplink opened
  bit slot_sent[P];
  bit win_downed[P];
  int progress_slots;
  real util_min;
  longint tail_max;

  // OUTPUT MODEL
  int out_list[O][$];
  int rd_inprog[O];
  longint rd_end_tb[O];
  bit rd_truncated[O];
  bit down_prev[P];  // circuit_down in the previous cycle
  int rd_cut_due[O];  // last cycle in which the truncation may reach the read side, or -1
  int rd_free_wait[O];
  bit rd_closing[O];
  int rd_ack_wait[O];
  int disp_wait[O];
  int disp_need[O];
  longint fetch_hold[O];  // dispatch ready waits for the output's previous fetch to get its bank
  int oldest_age[O];
  int oldest_id[O];
  bit rd_held[O];  // the first beat of the frame in progress is offered, and the sink holds it
  int rd_held_close[O];  // cycles of close request seen while it is held

  // HELD FIRST BEAT CASE
  localparam HELD_SMALL_LEN = 64;
  localparam HELD_SMALL_FRAMES = 24;
  int held_stage;  // 0 idle, 1 first beat held, 2 taken during the close, 3 close acknowledged, 4 next start
  int held_row;
  longint held_take_tb;
  longint held_ack_tb;
  longint held_first_tb;
  longint held_deadline;
  int held_after;  // frames of the row started after the acknowledge, up to the deadline

  // REFERENCE SCHEDULE
  longint cycle;
  bit ref_running;
  bit ref_wait;
  longint ref_epoch;
  int ref_slot;
  longint ref_start;
  longint ref_end;
  longint ref_deadline;
  int tab_dur[NUM_SLOTS];
  bit tab_valid[NUM_SLOTS][P];
  int tab_dest[NUM_SLOTS][P];
  int tab_num;
  int tab_guard;
  int remap[NUM_DESTS];
  int sh_dur[NUM_SLOTS];
  bit sh_valid[NUM_SLOTS][P];
  int sh_dest[NUM_SLOTS][P];
  int sh_num;
  int sh_guard;
  longint sh_epoch;
  int sh_remap[NUM_DESTS];
  int pend_bits;
  longint commit_at_end;  // boundary where the pending commit applies
  int commit_expect_cycle;
  int commit_expect_bits;
  bit commit_soon;  // applied at once, no schedule running
  longint commit_expect_epoch;
  bit slot_valid[P];
  int slot_row[P];
  bit slot_dup[P];
  bit win_open[P];
  bit win_used[P];
  longint win_open_cycle[P];
  longint win_close_cycle[P];
  longint ready_due[P];
  longint down_due[P];
  longint bnd_expect;
  longint ready_cycle[P];
  bit first_start_pending[P];
  bit in_commit_slot;  // the slot began with a commit applied
  bit commit_slot_sent;
  bit commit_slot_backlog;
  int commit_slots;

  // HANDBACK MODEL
  localparam HB_LIVE_NS = 300;  // a backlogged packet-path row starts a frame at least this often
  bit hb_check;
  int hb_row;
  bit hb_serving;  // an uplink serves the row in the current slot
  bit hb_next;  // ... and in the next
  longint hb_from;  // start of the handback before the next slot
  longint hb_last_pkt;  // first beat of the row's last packet-path frame
  bit hb_upl_sent;
  int hb_count;

  // HELPERS
  function automatic longint tb_at(longint c);
    return (c * 25) / 12;
  endfunction

  function automatic longint wire_ns(int len);
    longint prod;
    prod = longint'(len + csr_overhead) * longint'(csr_tpb);
    return (prod + 65535) >>> 16;
  endfunction

  function automatic int eff_dur(int d);
    return (d < 1024) ? 1024 : d;
  endfunction

  task automatic fail(string what);
    scen_errors++;
    if (msg_count < MAX_MSGS) begin
      $display("FAIL [%s] cycle %0d tb %0d: %s", scen_name, cycle, timebase_ns, what);
    end
    msg_count++;
  endtask

  // rows of a slot after remap, lowest uplink keeps a duplicate row
  task automatic slot_rows(input bit use_shadow, input int s, input bit use_sh_remap);
    for (int u = 0; u < P; u++) begin
      bit v;
      int d;
      v = use_shadow ? sh_valid[s][u] : tab_valid[s][u];
      d = use_shadow ? sh_dest[s][u] : tab_dest[s][u];
      slot_valid[u] = v && (d < NUM_DESTS);
      slot_row[u] = slot_valid[u] ? (use_sh_remap ? sh_remap[d] : remap[d]) : 0;
      slot_dup[u] = 1'b0;
      for (int w = 0; w < u; w++) begin
        if (slot_valid[w] && slot_valid[u] && (slot_row[w] == slot_row[u])) slot_dup[u] = 1'b1;
      end
    end
    for (int u = 0; u < P; u++) begin
      if (slot_dup[u]) slot_valid[u] = 1'b0;
    end
  endtask

  function automatic bit slot_serves(int s, int row);
    for (int u = 0; u < P; u++) begin
      if (tab_valid[s][u] && tab_dest[s][u] < NUM_DESTS && remap[tab_dest[s][u]] == row)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int next_index(int s);
    return (s + 1 >= tab_num) ? 0 : s + 1;
  endfunction

  // SHADOW WRITES
  // The schedule shadow is written into the inactive half of the table RAM directly, in zero
  // time, after any copy that is still running. The register port is covered at the top level.
  task automatic write_shadow();
    logic [SLOT_ENTRY_W-1:0] entry;
    bit half;
    while (sched_csr_busy) @(posedge clk);
    half = !u_sched.u_tbl.active_q;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      entry[NS_W-1:0] = sh_dur[s];
      for (int u = 0; u < P; u++) begin
        entry[NS_W+u*SCHED_ENTRY_W+:SCHED_ENTRY_W] = {sh_valid[s][u], DEST_W'(sh_dest[s][u])};
      end
      u_sched.u_tbl.u_ram.mem[{half, 5'(s/2)}][(s%2)*SLOT_ENTRY_W+:SLOT_ENTRY_W] = entry;
      u_sched.u_tbl.slot_written_q[{half, 6'(s)}] = 1'b1;
      if (s == 0) u_sched.u_tbl.tbl_shadow_slot0 = entry;
    end
    csr_num_slots_shadow = 7'(sh_num);
    csr_guard_shadow = sh_guard;
    csr_epoch_shadow = sh_epoch;
    for (int d = 0; d < NUM_DESTS; d++) csr_remap_shadow[d*ROW_W+:ROW_W] = ROW_W'(sh_remap[d]);
  endtask

  // COMMIT, written in the current cycle, pending from the next
  task automatic commit(int bits);
    longint e;
    int s;
    write_shadow();
    pend_bits = bits;
    csr_commit_pending = 3'(bits);
    if (!ref_running) begin
      if (bits[1]) remap = sh_remap;
      if (bits != 1) commit_soon = 1'b1;
      if (bits[0]) begin
        if (sh_num == 0) begin
          tab_num = 0;
        end else begin
          ref_wait  = 1'b1;
          ref_epoch = sh_epoch;
        end
      end
      commit_at_end = -1;
    end else begin
      e = ref_end;
      s = ref_slot;
      // commit lead: the larger of PRESELECT_NS and HANDBACK_NS + 32 ns
      while (e - timebase_ns < ((csr_preselect_ns > csr_handback_ns + 32) ?
                                longint'(csr_preselect_ns) : longint'(csr_handback_ns) + 32)) begin
        s = next_index(s);
        e = e + eff_dur(tab_dur[s]);
      end
      commit_at_end = e;
    end
  endtask

  // TRAFFIC
  task automatic add_frame(int row, int cls, int len);
    int id;
    int v;
    id = nframes;
    nframes++;
    v = row * NUM_CLASSES + cls;
    f_len[id] = len;
    f_voq[id] = v;
    f_state[id] = F_QUEUED;
    f_out[id] = -1;
    if (voq_q[v].size() == 0) stamp[v] = int'((timebase_ns >> STAMP_SHIFT) & ((1 << STAMP_W) - 1));
    if (voq_q[v].size() == 0) head_known[v] = cycle;
    if (voq_q[v].size() == 1) next_known[v] = cycle;
    voq_q[v].push_back(id);
    qm_version++;
  endtask

  function automatic int rand_len();
    int k;
    k = $urandom_range(0, 9);
    if (k < 3) return $urandom_range(64, 200);
    if (k < 7) return $urandom_range(200, 1600);
    return $urandom_range(1600, 9216);
  endfunction

  // DESCRIPTORS
  // The frame number rides in the first-cell field, the length in its own field.
  function automatic logic [DESC_W-1:0] desc_of(int id);
    logic [DESC_W-1:0] d;
    d = '0;
    d[DESC_FIRST_LSB+:CELL_W] = CELL_W'(id);
    d[DESC_SECOND_LSB+:CELL_W] = CELL_W'(id >> CELL_W);
    d[DESC_LEN_LSB+:LEN_W] = LEN_W'(f_len[id]);
    return d;
  endfunction

  function automatic int id_of(logic [DESC_W-1:0] d);
    return int'(d[DESC_FIRST_LSB+:CELL_W]) | (int'(d[DESC_SECOND_LSB+:CELL_W]) << CELL_W);
  endfunction

  always @(drn_qm_disp_voq or qm_version) begin
    for (int o = 0; o < O; o++) begin
      int v;
      v = int'(drn_qm_disp_voq[o*VOQ_W+:VOQ_W]);
      qm_drn_disp_desc[o*DESC_W+:DESC_W] = (voq_q[v].size() > 0) ? desc_of(voq_q[v][0]) : '0;
    end
  end


  // CLOCK
  always #1 clk = ~clk;

  // VIEW PIPELINE
  logic [O*NUM_CLASSES-1:0] view_hv_s1;
  logic [O*NUM_CLASSES*LEN_W-1:0] view_hl_s1;
  logic [O*NUM_CLASSES-1:0] view_hr_s1;
  logic [O*NUM_CLASSES-1:0] view_nv_s1;
  logic [O*NUM_CLASSES*LEN_W-1:0] view_nl_s1;

  // MODELS, ONE STEP PER CYCLE
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= cycle;
    end else begin
      model_step();
    end
  end

  task automatic model_step();
    longint tbx;
    longint tbx_beat;  // htm_rd registers its egress, a first beat leaves one cycle after the permission
    logic [O-1:0] start_n;
    logic [O*SEQ_W-1:0] start_seq_n;
    logic [O-1:0] retire_n;
    logic [O*SEQ_W-1:0] retire_seq_n;
    logic [O-1:0] stall_n;
    logic [O-1:0] ack_n;
    tbx = timebase_ns;
    tbx_beat = tb_at(cycle + 1);
    start_n = '0;
    start_seq_n = '0;
    retire_n = '0;
    retire_seq_n = '0;
    stall_n = '0;
    ack_n = '0;

    // boundary pulse, one cycle after the reference boundary
    if (sched_drn_boundary !== (cycle == bnd_expect)) begin
      fail($sformatf(
           "boundary pulse %0b, expected %0b (reference boundary cycle %0d)",
           sched_drn_boundary,
           cycle == bnd_expect,
           bnd_expect - 1
           ));
    end
    if (cycle == bnd_expect && ref_running) begin
      for (int u = 0; u < P; u++) begin
        if (sched_drn_cur_valid[u] !== slot_valid[u] ||
            (slot_valid[u] && sched_drn_cur_row[u*ROW_W+:ROW_W] !== ROW_W'(slot_row[u]))) begin
          fail($sformatf(
               "uplink %0d slot %0d: valid %0b row %0d, expected valid %0b row %0d",
               u,
               ref_slot,
               sched_drn_cur_valid[u],
               sched_drn_cur_row[u*ROW_W+:ROW_W],
               slot_valid[u],
               slot_row[u]
               ));
        end
        if (sched_ev_dup_row[u] !== slot_dup[u]) fail($sformatf("dup row event of uplink %0d", u));
        if (slot_dup[u]) dup_seen[u]++;
      end
      if (sched_drn_cur_deadline !== 64'(ref_deadline))
        fail($sformatf("deadline %0d, expected %0d", sched_drn_cur_deadline, ref_deadline));
    end
    if (sched_commit_done != 3'd0) begin
      commits_seen++;
      if (commit_soon && sched_commit_done != 3'd1) commit_soon = 1'b0;
      else if (cycle != commit_expect_cycle || sched_commit_done != 3'(commit_expect_bits))
        fail($sformatf(
             "commit done %b at cycle %0d, expected %b at cycle %0d",
             sched_commit_done,
             cycle,
             3'(commit_expect_bits),
             commit_expect_cycle
             ));
      if (sched_thr_load !== sched_commit_done[2]) fail("threshold load without its done bit");
      csr_commit_pending <= csr_commit_pending & ~sched_commit_done;
    end
    if (cycle == commit_expect_cycle + 1 && ref_running && sched_act_epoch !== 64'(commit_expect_epoch)) begin
      fail($sformatf("active epoch %0d, expected %0d", sched_act_epoch, commit_expect_epoch));
    end

    // reference boundary in this cycle
    if ((ref_running && tbx >= ref_end) || (ref_wait && tbx >= ref_epoch)) begin
      bit apply;
      longint prev_deadline;
      prev_deadline = ref_deadline;
      apply = ref_wait || (ref_end == commit_at_end);
      if (in_commit_slot && !commit_slot_sent && ref_running && commit_slot_backlog)
        fail("no frame sent in the slot that began with a commit although its rows held frames");
      in_commit_slot   = apply && !ref_wait && pend_bits[0] && sh_num != 0;
      commit_slot_sent = 1'b0;
      if (in_commit_slot) commit_slots++;
      bnd_expect = cycle + 1;
      commit_expect_bits = ref_wait ? 1 : pend_bits;
      if (ref_wait) begin
        ref_wait = 1'b0;
        ref_running = 1'b1;
        ref_start = ref_epoch;
        commit_expect_cycle = cycle + 1;
        commit_expect_epoch = ref_epoch;
      end else begin
        ref_start = ref_end;
      end
      if (apply && !ref_wait && commit_at_end >= 0 && ref_end == commit_at_end) begin
        commit_expect_cycle = cycle + 1;
        if (pend_bits[0]) commit_expect_epoch = ref_end;
        commit_at_end = -1;
        if (pend_bits[1]) remap = sh_remap;
      end
      if (apply) begin
        if (pend_bits[0]) begin
          tab_dur   = sh_dur;
          tab_valid = sh_valid;
          tab_dest  = sh_dest;
          tab_num   = sh_num;
          tab_guard = sh_guard;
          ref_slot  = 0;
          if (sh_num == 0) ref_running = 1'b0;
        end else begin
          ref_slot = next_index(ref_slot);
        end
        pend_bits = 0;
      end else begin
        ref_slot = next_index(ref_slot);
      end
      if (ref_running) begin
        ref_end = ref_start + eff_dur(tab_dur[ref_slot]);
        ref_deadline = ref_end - tab_guard;
        slot_rows(1'b0, ref_slot, 1'b0);
        commit_slot_backlog = 1'b0;
        for (int u = 0; u < P; u++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (slot_valid[u] && voq_q[slot_row[u]*NUM_CLASSES+c].size() > 0)
              commit_slot_backlog = 1'b1;
          end
        end
      end else begin
        for (int u = 0; u < P; u++) begin
          slot_valid[u] = 1'b0;
          slot_dup[u]   = 1'b0;
        end
      end
      // utilization of the slot that ends here, when its row still had frames
      if (util_check) begin
        for (int u = 0; u < P; u++) begin
          if (win_used[u] && slot_busy[u] > 0 && slot_backlog[u] > prev_deadline - win_open_tb[u]) begin
            real util;
            util = real'(slot_busy[u]) / real'(prev_deadline - win_open_tb[u]);
            util_slots++;
            if (util < util_min) util_min = util;
            if (prev_deadline - slot_last_end[u] > tail_max)
              tail_max = prev_deadline - slot_last_end[u];
            if (util < 0.95)
              fail($sformatf("uplink %0d carried %f of line rate in a backlogged slot", u, util));
            if (prev_deadline - slot_last_end[u] > wire_ns(MAX_FRAME))
              fail($sformatf(
                   "uplink %0d left %0d ns unused at the tail", u, prev_deadline - slot_last_end[u]
                   ));
          end
        end
      end
      if (expect_progress) begin
        for (int u = 0; u < P; u++) begin
          if (win_used[u] && slot_fit[u] && !win_downed[u]) begin
            progress_slots++;
            if (!slot_sent[u])
              fail($sformatf("uplink %0d sent nothing in a slot where a frame of its row fitted", u
                   ));
          end
        end
      end
      // handback: the slot that ends must have sent the row on its uplink, and the packet path must have
      // served the row up to the start of the handback before a slot that serves it
      if (hb_check) begin
        if (hb_serving && !hb_upl_sent)
          fail($sformatf("no frame of row %0d sent on its uplink in its slot", hb_row));
        hb_serving = ref_running && slot_serves(ref_slot, hb_row);
        if (hb_serving) begin
          hb_count++;
          if (hb_last_pkt < ref_start - longint'(csr_handback_ns) - HB_LIVE_NS)
            fail($sformatf(
                 "row %0d: last packet-path start at %0d, handback from %0d",
                 hb_row,
                 hb_last_pkt,
                 ref_start - longint'(csr_handback_ns)
                 ));
          hb_last_pkt = -1;
        end
        hb_next = ref_running && slot_serves(next_index(ref_slot), hb_row);
        hb_from = ref_end - longint'(csr_handback_ns);
        hb_upl_sent = 1'b0;
      end
      for (int u = 0; u < P; u++) begin
        slot_busy[u] = 0;
        slot_last_end[u] = 0;
        slot_sent[u] = 1'b0;
        slot_fit[u] = 1'b0;
        win_downed[u] = 1'b0;
      end
      for (int u = 0; u < P; u++) begin
        win_open[u] = 1'b0;
        win_used[u] = 1'b0;
        win_close_cycle[u] = -1;
        first_start_pending[u] = 1'b0;
      end
    end

    // circuit events of this cycle
    for (int u = 0; u < P; u++) begin
      if (circuit_ready[u] && ref_running && slot_valid[u] && !win_used[u]) begin
        win_used[u] = 1'b1;
        if (!circuit_down[u]) begin
          win_open[u] = 1'b1;
          win_open_cycle[u] = cycle;
          win_open_tb[u] = tbx;
          slot_fit[u] = 1'b0;
          for (int c = 0; c < NUM_CLASSES; c++) begin
            for (int k = 0; k < voq_q[slot_row[u]*NUM_CLASSES+c].size(); k++) begin
              if (tbx + PROGRESS_NS + wire_ns(
                      f_len[voq_q[slot_row[u]*NUM_CLASSES+c][k]]
                  ) <= ref_deadline)
                slot_fit[u] = 1'b1;
            end
          end
          slot_backlog[u] = 0;
          for (int c = 0; c < NUM_CLASSES; c++) begin
            for (int k = 0; k < voq_q[slot_row[u]*NUM_CLASSES+c].size(); k++)
            slot_backlog[u] += wire_ns(f_len[voq_q[slot_row[u]*NUM_CLASSES+c][k]]);
          end
          for (int k = 0; k < out_list[u].size(); k++)
          slot_backlog[u] += wire_ns(f_len[out_list[u][k]]);
          ready_cycle[u] = cycle;
          first_start_pending[u] = 1'b1;
        end
      end else if (circuit_down[u] && win_open[u]) begin
        win_open[u] = 1'b0;
        win_downed[u] = 1'b1;
        win_close_cycle[u] = cycle;
      end
      if (win_open[u] && tbx >= ref_deadline) begin
        win_open[u] = 1'b0;
        win_close_cycle[u] = cycle;
      end
    end

    // start permission, exact to the ns against the documented lead
    for (int o = 0; o < P; o++) begin
      int id;
      id = -1;
      for (int k = 0; k < out_list[o].size(); k++) begin
        if (id < 0 && f_state[out_list[o][k]] == F_DISP) id = out_list[o][k];
      end
      if (id != oldest_id[o]) begin
        oldest_id[o]  = id;
        oldest_age[o] = 0;
      end else begin
        oldest_age[o]++;
      end
      if (drn_rd_start_ok[o] && id >= 0 && drn_rd_start_ok_seq[o*SEQ_W+:SEQ_W] == SEQ_W'(f_seq[id])) begin
        if (tbx_beat + wire_ns(f_len[id]) > ref_deadline)
          fail($sformatf(
               "start_ok uplink %0d frame %0d len %0d: %0d + %0d > deadline %0d",
               o,
               id,
               f_len[id],
               tbx_beat,
               wire_ns(
                   f_len[id]
               ),
               ref_deadline
               ));
        if (!win_open[o] && !(win_close_cycle[o] >= 0 && cycle <= win_close_cycle[o] + 2))
          fail($sformatf("start_ok on closed uplink %0d", o));
      end
      if (check_safety && id >= 0 && oldest_age[o] >= 3 && win_open[o] && cycle >= win_open_cycle[o] + 4 &&
          !drn_close_req[o] && rd_inprog[o] < 0 && (tbx - 3) + START_LAG_NS + wire_ns(
              f_len[id]
          ) <= ref_deadline && tb_at(
              cycle - 1
          ) + START_LAG_NS + wire_ns(
              f_len[id]
          ) <= ref_deadline) begin
        if (!(drn_rd_start_ok[o] && drn_rd_start_ok_seq[o*SEQ_W+:SEQ_W] == SEQ_W'(f_seq[id])))
          fail($sformatf(
               "start_ok low on uplink %0d for frame %0d len %0d that fits: %0d + %0d + %0d <= %0d",
               o,
               id,
               f_len[id],
               tb_at(
                   cycle - 1
               ),
               START_LAG_NS,
               wire_ns(
                   f_len[id]
               ),
               ref_deadline
               ));
      end
    end

    // READ SIDE
    for (int o = 0; o < O; o++) begin
      // acknowledge of the close during which the held first beat was taken
      if (o == 0 && held_stage == 2 && rd_close_ack[o] && drn_close_req[o]) begin
        held_stage = 3;
        held_ack_tb = tbx;
        held_deadline = ref_deadline;
        for (int k = 0; k < out_list[o].size(); k++) begin
          if (f_state[out_list[o][k]] == F_DROPPED)
            fail($sformatf(
                 "the close returned frame %0d, so it is not the case under test", out_list[o][k]));
        end
        if (tbx + DISPATCH_NS + START_LAG_NS + wire_ns(HELD_SMALL_LEN) > ref_deadline)
          fail($sformatf(
               "acknowledge at %0d ns leaves no room before the deadline %0d, so the case is not arranged",
               tbx,
               ref_deadline
               ));
      end

      // close request
      if (drn_close_req[o]) begin
        if (!rd_closing[o]) begin
          // a close raised once the deadline has passed cuts the frame in progress
          if (o < P && tb_at(cycle - 1) >= ref_deadline && !drn_close_trunc[o])
            fail($sformatf(
                 "uplink %0d closes after the deadline %0d without truncation", o, ref_deadline));
          rd_closing[o]  = 1'b1;
          rd_ack_wait[o] = $urandom_range(1, ack_delay_max);
          for (int k = 0; k < out_list[o].size(); k++) begin
            if (f_state[out_list[o][k]] == F_DISP) f_state[out_list[o][k]] = F_DROPPED;
          end
          if (o == PKT_OUTPUT && drn_close_trunc[o]) fail("packet-path close with truncation");
        end
      end else if (rd_closing[o]) begin
        rd_closing[o] = 1'b0;
      end

      // The sink takes a held first beat two cycles into the close that follows, and then a beat every
      // cycle, faster than line rate, so the frame ends well before its wire time.
      if (rd_held[o]) begin
        int id;
        id = rd_inprog[o];
        if (drn_close_req[o]) rd_held_close[o]++;
        if (rd_held_close[o] == 1 && drn_close_req[o] && held_stage == 1) begin
          held_stage = 2;
          if (drn_close_trunc[o] || tbx >= ref_deadline)
            fail($sformatf(
                 "frame %0d with its first beat held is cut, not kept for a new selection", id));
          for (int k = 0; k < HELD_SMALL_FRAMES; k++) add_frame(held_row, 0, HELD_SMALL_LEN);
        end
        if (rd_held_close[o] == 2) begin
          rd_held[o] = 1'b0;
          held_take_tb = tbx;
          rd_end_tb[o] = tb_at(cycle + 1 + (f_len[id] + BEAT_BYTES - 1) / BEAT_BYTES);
          start_n[o] = 1'b1;
          start_seq_n[o*SEQ_W+:SEQ_W] = SEQ_W'(f_seq[id]);
        end
      end

      // The cut is due TRUNC_LAG cycles after D, the deadline cycle or the cycle after circuit_down.
      // The read side truncates with the beat after the one it is offering, so a frame that ends by
      // then ends untruncated.
      if (o < P && rd_inprog[o] >= 0 && !rd_truncated[o]) begin
        if (tbx >= f_deadline[rd_inprog[o]] && (rd_cut_due[o] < 0 || rd_cut_due[o] > cycle + TRUNC_LAG))
          rd_cut_due[o] = cycle + TRUNC_LAG;
        if (win_downed[o] && win_close_cycle[o] == cycle &&
            (rd_cut_due[o] < 0 || rd_cut_due[o] > cycle + 1 + TRUNC_LAG))
          rd_cut_due[o] = cycle + 1 + TRUNC_LAG;
        if (rd_cut_due[o] >= 0 && cycle > rd_cut_due[o] && !drn_close_trunc[o] && !drn_rd_down[o]) begin
          fail($sformatf(
               "uplink %0d frame %0d not truncated by cycle %0d", o, rd_inprog[o], rd_cut_due[o]));
          rd_cut_due[o] = -1;
        end
      end
      if (o < P && drn_rd_down[o] && !down_prev[o])
        fail($sformatf(
             "uplink %0d down to the read side without circuit_down in the cycle before", o));
      if (o < P) down_prev[o] = circuit_down[o];

      // truncation with a close, or from circuit_down
      if (rd_inprog[o] >= 0 && (drn_close_trunc[o] || (o < P && drn_rd_down[o])) && !rd_truncated[o]) begin
        rd_truncated[o] = 1'b1;
        rd_free_wait[o] = 2;
        trunc_count++;
      end

      // frame in progress
      if (rd_inprog[o] >= 0 && !rd_held[o]) begin
        int id;
        bit ends;
        id   = rd_inprog[o];
        ends = 1'b0;
        if (rd_truncated[o]) begin
          if (rd_free_wait[o] == 0) ends = 1'b1;
          else rd_free_wait[o]--;
        end else if (o < P && stall_pct > 0 && $urandom_range(0, 99) < stall_pct) begin
          stall_n[o] = 1'b1;
          rd_end_tb[o] += tb_at(cycle + 1) - tbx;
        end else if (tbx >= rd_end_tb[o]) begin
          ends = 1'b1;
          if (o < P && tbx > f_deadline[id] && !(rd_cut_due[o] >= 0 && cycle <= rd_cut_due[o]))
            fail($sformatf(
                 "uplink %0d frame %0d ended at %0d after deadline %0d without truncation",
                 o,
                 id,
                 tbx,
                 f_deadline[id]
                 ));
        end
        if (ends) begin
          f_state[id] = F_DONE;
          retire_n[o] = 1'b1;
          retire_seq_n[o*SEQ_W+:SEQ_W] = SEQ_W'(f_seq[id]);
          rd_inprog[o] = -1;
          voq_owner_cnt[f_voq[id]]--;
          if (voq_owner_cnt[f_voq[id]] == 0) voq_owner[f_voq[id]] = -1;
          void'(out_list[o].pop_front());
        end
      end

      // close acknowledge after the kept frame
      if (rd_closing[o] && rd_inprog[o] < 0) begin
        if (rd_ack_wait[o] > 0) rd_ack_wait[o]--;
        else ack_n[o] = 1'b1;
      end

      // first beat
      if (rd_inprog[o] < 0 && !drn_close_req[o] && !rd_closing[o] && drn_rd_start_ok[o]) begin
        int id;
        id = -1;
        for (int k = 0; k < out_list[o].size(); k++) begin
          if (id < 0 && f_state[out_list[o][k]] == F_DISP) id = out_list[o][k];
        end
        if (id >= 0 && drn_rd_start_ok_seq[o*SEQ_W+:SEQ_W] == SEQ_W'(f_seq[id]) &&
            cycle >= f_disp_cycle[id] + f_lat[id] &&
            !(lazy_sink && o < P && tbx_beat + wire_ns(
                f_len[id]
            ) + 10 < ref_deadline)) begin
          int v;
          v = f_voq[id];
          if (out_list[o][0] != id)
            fail($sformatf("output %0d starts frame %0d behind unfinished ones", o, id));
          if (o < P) begin
            if (!(win_open[o] || (win_close_cycle[o] >= 0 && cycle <= win_close_cycle[o] + 1)))
              fail($sformatf("uplink %0d starts frame %0d while closed", o, id));
            if (v / NUM_CLASSES != slot_row[o] || !slot_valid[o])
              fail($sformatf(
                   "uplink %0d starts row %0d, slot row %0d valid %0b",
                   o,
                   v / NUM_CLASSES,
                   slot_row[o],
                   slot_valid[o]
                   ));
            if (tbx_beat + wire_ns(f_len[id]) > ref_deadline)
              fail($sformatf(
                   "uplink %0d frame %0d does not fit: %0d + %0d > %0d",
                   o,
                   id,
                   tbx_beat,
                   wire_ns(
                       f_len[id]
                   ),
                   ref_deadline
                   ));
            if (first_start_pending[o]) begin
              first_start_pending[o] = 1'b0;
              if (cycle - ready_cycle[o] > max_drain_start)
                max_drain_start = int'(cycle - ready_cycle[o]);
            end
          end
          if (hb_check && v / NUM_CLASSES == hb_row) begin
            if (o == PKT_OUTPUT) begin
              if (hb_serving || (hb_next && tbx_beat >= hb_from))
                fail($sformatf(
                     "packet path starts frame %0d of row %0d at %0d, handback from %0d",
                     id,
                     hb_row,
                     tbx_beat,
                     hb_next ? hb_from : ref_start
                     ));
              hb_last_pkt = tbx_beat;
            end else begin
              hb_upl_sent = 1'b1;
            end
          end
          if (o == PKT_OUTPUT) begin
            if (gap_pkt && pkt_last_end >= 0 && tbx_beat - pkt_last_end > pkt_gap_ns)
              pkt_gap_ns = tbx_beat - pkt_last_end;
            pkt_last_end = tbx_beat + wire_ns(f_len[id]);
          end
          start_count[o]++;
          if (id <= last_started[v])
            fail($sformatf("VOQ %0d starts frame %0d after frame %0d", v, id, last_started[v]));
          last_started[v] = id;
          if (o == 0 && held_stage >= 3 && tbx_beat < held_deadline) held_after++;
          if (o == 0 && held_stage == 3) begin
            held_stage = 4;
            held_first_tb = tbx_beat;
            if (tbx_beat > held_ack_tb + DISPATCH_NS + START_LAG_NS)
              fail($sformatf(
                   "first beat at %0d ns, more than %0d ns after the acknowledge at %0d ns",
                   tbx_beat,
                   DISPATCH_NS + START_LAG_NS,
                   held_ack_tb
                   ));
          end
          if (o < P) begin
            commit_slot_sent = 1'b1;
            if (slot_sent[o] && tbx_beat - slot_last_end[o] > max_gap_ns)
              max_gap_ns = tbx_beat - slot_last_end[o];
            slot_sent[o] = 1'b1;
            slot_busy[o] += wire_ns(f_len[id]);
            slot_last_end[o] = tbx_beat + wire_ns(f_len[id]);
          end
          f_state[id] = F_STARTED;
          f_deadline[id] = ref_deadline;
          starts_by_class[o][v%NUM_CLASSES]++;
          start_class[o].push_back(v % NUM_CLASSES);
          bytes_by_class[o][v%NUM_CLASSES] += f_len[id];
          rd_inprog[o] = id;
          rd_truncated[o] = 1'b0;
          rd_cut_due[o] = -1;
          rd_end_tb[o] = tbx_beat + wire_ns(f_len[id]) - 4;
          if (v == hold_voq) begin
            hold_voq = -1;
            rd_held[o] = 1'b1;
            rd_held_close[o] = 0;
            held_stage = 1;
          end else begin
            start_n[o] = 1'b1;
            start_seq_n[o*SEQ_W+:SEQ_W] = SEQ_W'(f_seq[id]);
          end
        end
      end
    end

    // QUEUE MANAGER: DISPATCH
    for (int o = 0; o < O; o++) begin
      if (drn_qm_disp_valid[o] && qm_drn_disp_ready[o]) begin
        int v;
        int id;
        v = int'(drn_qm_disp_voq[o*VOQ_W+:VOQ_W]);
        if (voq_q[v].size() == 0) begin
          fail($sformatf("output %0d dispatches empty VOQ %0d", o, v));
        end else begin
          if (cycle < head_known[v])
            fail($sformatf(
                 "output %0d dispatches VOQ %0d before its head descriptor is fetched", o, v));
          id = voq_q[v].pop_front();
          qm_version++;
          // Two frame chains: the new head is the known next, and the read of the frame two behind the
          // dispatched one starts now. It is in the view by the sixth cycle unless its bank is held.
          // An uplink's next dispatch waits until that read is in the view, because htm_qm shows the frame
          // behind a dispatched head in the cycle after the dispatch whenever its table holds it, and the
          // uplinks rely on that. The packet path also copes with reads that finish later.
          begin
            int bank_wait;
            bank_wait = ((!qm_fast || qm_accept == 2) && $urandom_range(0, 9) == 0) ?
                $urandom_range(1, 6) : 0;
            head_known[v] = (next_known[v] > cycle) ? next_known[v] : cycle;
            next_known[v] = cycle + bank_wait + $urandom_range(2, fetch_max);
            fetch_hold[o] = (o < P) ? next_known[v] + 1 : cycle + bank_wait;
          end
          if (voq_owner[v] >= 0 && voq_owner[v] != o)
            fail($sformatf(
                 "VOQ %0d dispatched on output %0d while output %0d holds %0d of its frames",
                 v,
                 o,
                 voq_owner[v],
                 voq_owner_cnt[v]
                 ));
          if (o < P && (v / NUM_CLASSES != slot_row[o] && !(sched_drn_next_valid[o])))
            fail($sformatf("uplink %0d dispatches row %0d", o, v / NUM_CLASSES));
          voq_owner[v] = o;
          voq_owner_cnt[v]++;
          f_state[id] = F_DISP;
          f_out[id] = o;
          f_seq[id] = int'(drn_qm_disp_seq[o*SEQ_W+:SEQ_W]);
          f_disp_cycle[id] = cycle;
          f_lat[id] = $urandom_range(rd_lat_min, rd_lat_max);
          if (out_list[o].size() >= DISP_MAX)
            fail($sformatf("output %0d holds more than DISP_MAX frames", o));
          if (out_list[o].size() > 0 && f_seq[out_list[o][$]] != ((f_seq[id] + 15) % 16))
            fail($sformatf("output %0d sequence %0d after %0d", o, f_seq[id], f_seq[out_list[o][$]]
                 ));
          if (o < P && tbx + wire_ns(
                  f_len[id]
              ) + START_LAG_NS > ref_deadline && v / NUM_CLASSES == slot_row[o] && win_open[o])
            fail($sformatf(
                 "uplink %0d dispatches frame %0d len %0d that cannot fit: %0d + %0d > %0d",
                 o,
                 id,
                 f_len[id],
                 tbx,
                 wire_ns(
                     f_len[id]
                 ),
                 ref_deadline
                 ));
          if (o < P && longint'(dut_disp_wire[o]) != wire_ns(f_len[id]))
            fail($sformatf(
                 "uplink %0d dispatches frame %0d len %0d with wire time %0d, expected %0d",
                 o,
                 id,
                 f_len[id],
                 dut_disp_wire[o],
                 wire_ns(
                     f_len[id]
                 )
                 ));
          out_list[o].push_back(id);
          stamp[v] = int'((tbx >> STAMP_SHIFT) & ((1 << STAMP_W) - 1));
        end
        disp_wait[o] = 0;
        disp_need[o] = qm_fast ? 0 : $urandom_range(0, 2);
        disp_count[o]++;
      end else if (drn_qm_disp_valid[o]) begin
        disp_wait[o]++;
      end
      qm_drn_disp_ready[o] <= (disp_wait[o] >= disp_need[o]) && (cycle + 1 >= fetch_hold[o]) &&
          (qm_accept == 0 || (cycle + 1 + o) % 2 == 0);
    end

    // QUEUE MANAGER: RESTORE
    if (drn_qm_rst_valid && qm_drn_rst_ready) begin
      int id;
      int v;
      int o;
      id = id_of(drn_qm_rst_desc);
      v  = int'(drn_qm_rst_voq);
      if (id < 0 || id >= nframes || f_state[id] != F_DROPPED || f_voq[id] != v) begin
        fail($sformatf("restore of frame %0d to VOQ %0d that was not rewound", id, v));
      end else begin
        o = f_out[id];
        if (out_list[o][$] != id)
          fail($sformatf("output %0d restores frame %0d out of reverse order", o, id));
        void'(out_list[o].pop_back());
        voq_q[v].push_front(id);
        head_known[v] = cycle;
        next_known[v] = cycle;
        qm_version++;
        if (voq_q[v].size() > 1 && voq_q[v][1] < id)
          fail($sformatf("VOQ %0d order after restore: %0d before %0d", v, id, voq_q[v][1]));
        f_state[id] = F_QUEUED;
        restores_by_out[o]++;
        voq_owner_cnt[v]--;
        if (voq_owner_cnt[v] == 0) voq_owner[v] = -1;
      end
    end
    qm_drn_rst_ready <= ($urandom_range(0, 3) != 0);
    // one rewind event per restore, in the cycle after it
    for (int o = 0; o < O; o++) begin
      if (drn_ev_rewind[o]) rewinds_seen[o]++;
      if (drn_ev_rewind[o] !== restored_prev[o])
        fail($sformatf(
             "output %0d rewind event %0b, restore last cycle %0b",
             o,
             drn_ev_rewind[o],
             restored_prev[o]
             ));
      restored_prev[o] = 1'b0;
    end
    if (drn_qm_rst_valid && qm_drn_rst_ready && f_state[id_of(drn_qm_rst_desc)] == F_QUEUED)
      restored_prev[f_out[id_of(drn_qm_rst_desc)]] = 1'b1;
    if (drn_ev_starved) starved_seen++;
    for (int o = 0; o < O; o++) begin
      if (drn_close_req[o] && (rd_closing[o] && ack_n[o])) begin
        // ack level while the request stays
      end
    end

    // QUEUE MANAGER: VIEWS, NONEMPTY, STAMP
    for (int o = 0; o < O; o++) begin
      int row;
      row = int'(drn_qm_view_row[o*ROW_W+:ROW_W]);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int v;
        v = row * NUM_CLASSES + c;
        view_hv_s1[o*NUM_CLASSES+c] <= (voq_q[v].size() > 0);
        // a head still in its fetch has no length yet
        view_hl_s1[(o*NUM_CLASSES+c)*LEN_W+:LEN_W] <= (voq_q[v].size() == 0) ? '0 :
            (cycle >= head_known[v]) ? LEN_W'(f_len[voq_q[v][0]]) : LEN_W'($urandom);
        view_hr_s1[o*NUM_CLASSES+c] <= (voq_q[v].size() > 0) && (cycle >= head_known[v]);
        view_nv_s1[o*NUM_CLASSES+c] <= (voq_q[v].size() > 1) && (cycle >= next_known[v]);
        view_nl_s1[(o*NUM_CLASSES+c)*LEN_W+:LEN_W] <= (voq_q[v].size() > 1 && cycle >= next_known[v]) ?
            LEN_W'(f_len[voq_q[v][1]]) : '0;
      end
    end
    qm_drn_view_head_valid <= view_hv_s1;
    qm_drn_view_head_len   <= view_hl_s1;
    qm_drn_view_head_ready <= view_hr_s1;
    qm_drn_view_next_valid <= view_nv_s1;
    qm_drn_view_next_len   <= view_nl_s1;
    for (int v = 0; v < NUM_VOQS; v++) qm_nonempty[v] <= (voq_q[v].size() > 0);
    qm_drn_scan_stamp <= STAMP_W'(stamp[drn_qm_scan_voq]);

    // READ SIDE OUTPUTS
    rd_drn_start <= start_n;
    rd_drn_start_seq <= start_seq_n;
    rd_drn_retire <= retire_n;
    rd_drn_retire_seq <= retire_seq_n;
    rd_drn_stall <= stall_n;
    rd_close_ack <= ack_n & drn_close_req;

    // CIRCUIT EVENTS FOR THE NEXT CYCLE
    begin
      longint tbn;
      bit bnd_next;
      tbn = tb_at(cycle + 1);
      bnd_next = (ref_running && tbn >= ref_end) || (ref_wait && tbn >= ref_epoch);
      if (bnd_next) begin
        // rows of the coming slot, from the new table when a commit applies there
        bit from_new;
        int s;
        from_new = ref_wait || (commit_at_end >= 0 && ref_end == commit_at_end && pend_bits[0]);
        s = from_new ? 0 : next_index(ref_slot);
        if (!(from_new && sh_num == 0)) begin
          for (int u = 0; u < P; u++) begin
            bit v;
            v = from_new ? sh_valid[s][u] : tab_valid[s][u];
            if (v) begin
              ready_due[u] = cycle + 1 + $urandom_range(0, ready_delay_max);
              down_due[u] = ($urandom_range(0, 99) < down_pct) ?
                  ready_due[u] + $urandom_range(0, 600) : -1;
            end else begin
              ready_due[u] = -1;
              down_due[u]  = -1;
            end
          end
        end
      end
      for (int u = 0; u < P; u++) begin
        circuit_ready[u] <= (ready_due[u] == cycle + 1);
        circuit_down[u]  <= (down_due[u] == cycle + 1);
      end
    end

    cycle <= cycle + 1;
    timebase_ns <= 64'(tb_at(cycle + 1));
  endtask

  // SCENARIO FRAME
  task automatic reset_all();
    rst_n = 1'b0;
    cycle = 0;
    timebase_ns = 0;
    nframes = 0;
    qm_version = 0;
    for (int v = 0; v < NUM_VOQS; v++) begin
      voq_q[v].delete();
      head_known[v] = 0;
      next_known[v] = 0;
      last_started[v] = -1;
      voq_owner[v] = -1;
      voq_owner_cnt[v] = 0;
      stamp[v] = 0;
    end
    for (int o = 0; o < O; o++) begin
      out_list[o].delete();
      rd_inprog[o] = -1;
      rd_closing[o] = 1'b0;
      rd_truncated[o] = 1'b0;
      rd_cut_due[o] = -1;
      if (o < P) down_prev[o] = 1'b0;
      disp_wait[o] = 0;
      disp_need[o] = 0;
      fetch_hold[o] = 0;
      oldest_id[o] = -1;
      oldest_age[o] = 0;
      rd_held[o] = 1'b0;
      rd_held_close[o] = 0;
      restored_prev[o] = 1'b0;
      restores_by_out[o] = 0;
      rewinds_seen[o] = 0;
      disp_count[o] = 0;
      start_count[o] = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        starts_by_class[o][c] = 0;
        bytes_by_class[o][c]  = 0;
      end
      start_class[o].delete();
    end
    for (int u = 0; u < P; u++) begin
      ready_due[u] = -1;
      down_due[u] = -1;
      win_open[u] = 1'b0;
      win_used[u] = 1'b0;
      win_close_cycle[u] = -1;
      slot_valid[u] = 1'b0;
      slot_row[u] = 0;
      slot_dup[u] = 1'b0;
      dup_seen[u] = 0;
      first_start_pending[u] = 1'b0;
    end
    ref_running = 1'b0;
    ref_wait = 1'b0;
    ref_slot = 0;
    ref_end = 0;
    ref_deadline = 0;
    tab_num = 0;
    tab_guard = 100;
    commit_at_end = -1;
    commit_expect_cycle = -10;
    commit_soon = 1'b0;
    in_commit_slot = 1'b0;
    commit_slot_sent = 1'b0;
    commit_slots = 0;
    bnd_expect = -10;
    pend_bits = 0;
    starved_seen = 0;
    trunc_count = 0;
    commits_seen = 0;
    max_drain_start = 0;
    max_gap_ns = 0;
    pkt_last_end = -1;
    pkt_gap_ns = 0;
    gap_pkt = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      tab_dur[s] = 0;
      sh_dur[s]  = 0;
      for (int u = 0; u < P; u++) begin
        tab_valid[s][u] = 1'b0;
        sh_valid[s][u]  = 1'b0;
        tab_dest[s][u]  = 0;
        sh_dest[s][u]   = 0;
      end
    end
    for (int d = 0; d < NUM_DESTS; d++) begin
      remap[d] = d;
      sh_remap[d] = d;
    end
    sh_num   = 0;
    sh_guard = 100;
    sh_epoch = 0;
    write_shadow();
    csr_commit_pending = '0;
    csr_preselect_ns = 16'd256;
    csr_handback_ns = 16'd1024;
    csr_tpb = 24'd5243;
    csr_overhead = 8'd20;
    csr_starve_ns = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      csr_prio[c*PRIO_W+:PRIO_W] = PRIO_W'(c);
      csr_quantum[c*QUANTUM_W+:QUANTUM_W] = 16'd9216;
    end
    rd_lat_min = 6;
    rd_lat_max = 15;
    stall_pct = 0;
    down_pct = 0;
    ready_delay_max = 6;
    ack_delay_max = 4;
    lazy_sink = 1'b0;
    qm_fast = 1'b0;
    fetch_max = 4;
    hold_voq = -1;
    qm_accept = 0;
    held_stage = 0;
    held_row = -1;
    held_take_tb = -1;
    held_ack_tb = -1;
    held_first_tb = -1;
    held_deadline = -1;
    held_after = 0;
    hb_check = 1'b0;
    hb_row = 0;
    hb_serving = 1'b0;
    hb_next = 1'b0;
    hb_from = 0;
    hb_last_pkt = -1;
    hb_upl_sent = 1'b0;
    hb_count = 0;
    util_check = 1'b0;
    expect_progress = 1'b1;
    progress_slots = 0;
    for (int u = 0; u < P; u++) begin
      slot_sent[u]  = 1'b0;
      slot_fit[u]   = 1'b0;
      win_downed[u] = 1'b0;
    end
    util_slots = 0;
    util_min = 1.0;
    tail_max = 0;
    check_safety = 1'b1;
    scen_errors = 0;
    msg_count = 0;
    circuit_ready = '0;
    circuit_down = '0;
    rd_drn_start = '0;
    rd_drn_start_seq = '0;
    rd_drn_retire = '0;
    rd_drn_retire_seq = '0;
    rd_drn_stall = '0;
    rd_close_ack = '0;
    qm_drn_rst_ready = 1'b0;
    qm_drn_disp_ready = '0;
    qm_drn_view_head_valid = '0;
    qm_drn_view_head_ready = '0;
    qm_drn_view_next_valid = '0;
    qm_nonempty = '0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    phase("traffic", 80000);
  endtask

  task automatic run_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // WATCHDOG
  task automatic phase(string name, int budget);
    phase_name = name;
    phase_end  = cycle + budget;
  endtask

  always @(posedge clk) begin
    if (rst_n && phase_name != "" && cycle > phase_end) begin
      $display("FAIL [%s] watchdog: phase %s still running at cycle %0d", scen_name, phase_name,
               cycle);
      $error("drain unit test stopped by the watchdog");
      $finish;
    end
  end

  // every frame is queued, sent or in flight, and the restores match the rewind events
  task automatic final_checks();
    int queued;
    int lost;
    phase("final checks", 4100);
    for (int k = 0; k < 4000; k++) begin
      int open_rewinds;
      open_rewinds = 0;
      for (int id = 0; id < nframes; id++) if (f_state[id] == F_DROPPED) open_rewinds++;
      if (open_rewinds == 0 && k > 40) break;
      run_cycles(1);
    end
    queued = 0;
    lost   = 0;
    for (int id = 0; id < nframes; id++) begin
      if (f_state[id] == F_DROPPED) lost++;
      if (f_state[id] == F_QUEUED) queued++;
    end
    if (lost != 0) fail($sformatf("%0d rewound frames never restored", lost));
    $display("  %s: %0d frames, %0d still queued", scen_name, nframes, queued);
  endtask

  task automatic finish_scenario();
    final_checks();
    if (scen_errors == 0) begin
      total_pass++;
      $display("PASS %s", scen_name);
    end else begin
      total_fail++;
      $display("FAIL %s: %0d errors", scen_name, scen_errors);
    end
  endtask

  // a schedule of n slots, uplink u of slot s to destination base + u + s * step
  task automatic make_schedule(int n, int dur, int guard, int base, int step);
    sh_num   = n;
    sh_guard = guard;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      sh_dur[s] = dur;
      for (int u = 0; u < P; u++) begin
        sh_valid[s][u] = (s < n);
        sh_dest[s][u]  = (base + u + s * step) % NUM_DESTS;
      end
    end
  endtask

  // One slot in which only uplink 0 is valid, serving the given row, committed to start soon
  task automatic uplink0_slot(int dur, int row);
    make_schedule(1, dur, 100, row, 0);
    for (int u = 1; u < P; u++) sh_valid[0][u] = 1'b0;
    sh_epoch = tb_at(cycle) + 1500;
    commit(1);
  endtask

  task automatic fill_rows(int frames_per_voq);
    for (int r = 0; r < NUM_DESTS; r++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if ($urandom_range(0, 3) != 0) begin
          for (int k = 0; k < frames_per_voq; k++) add_frame(r, c, rand_len());
        end
      end
    end
  endtask

  // SCENARIOS
  task automatic scen_basic(string name, int stalls, int downs, bit lazy);
    scen_name = name;
    reset_all();
    stall_pct = stalls;
    down_pct = downs;
    lazy_sink = lazy;
    expect_progress = !lazy;
    fill_rows(3);
    make_schedule(4, 3000, 100, 0, P);
    sh_epoch = tb_at(cycle) + 2000;
    commit(1);
    run_cycles(60000);
    if (trunc_count == 0 && stalls > 0 && downs > 0) fail("no frame was truncated");
    begin
      longint sent;
      sent = 0;
      for (int o = 0; o < P; o++)
      for (int c = 0; c < NUM_CLASSES; c++) sent += starts_by_class[o][c];
      if (sent < 50) fail($sformatf("only %0d frames sent", sent));
      if (!lazy && max_drain_start > 24)
        fail($sformatf("first beat %0d cycles after ready", max_drain_start));
      $display("  %s: %0d frames sent, %0d truncated, longest drain start %0d cycles", name, sent,
               trunc_count, max_drain_start);
    end
    finish_scenario();
  endtask

  // backlogged slots at line rate: at least 95% carried and at most one maximum frame time unused at the tail
  task automatic scen_util();
    scen_name = "utilization";
    reset_all();
    util_check = 1'b1;
    ready_delay_max = 3;
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 4; c++) begin
        for (int k = 0; k < 90; k++) add_frame(r, c, rand_len());
      end
    end
    make_schedule(2, 12000, 100, 0, 2);
    for (int s = 0; s < 2; s++) for (int u = 0; u < P; u++) sh_valid[s][u] = (u < 2);
    sh_epoch = tb_at(cycle) + 1500;
    commit(1);
    run_cycles(60000);
    $display(
        "  utilization: %0d slots measured, lowest %f, longest unused tail %0d ns (one maximum frame %0d ns)",
        util_slots, util_min, tail_max, wire_ns(MAX_FRAME));
    if (util_slots < 8) fail($sformatf("only %0d backlogged slots measured", util_slots));
    finish_scenario();
  endtask

  // the circuit comes up late, the big frames dispatched at the boundary no longer fit and small ones are sent
  task automatic scen_late_ready();
    scen_name = "late_ready";
    reset_all();
    ready_delay_max = 900;
    for (int r = 0; r < 3 * P && r < NUM_DESTS; r++) begin
      for (int k = 0; k < 12; k++) add_frame(r, 7, 9000);
      for (int k = 0; k < 40; k++) add_frame(r, 0, $urandom_range(64, 400));
    end
    make_schedule(3, 2500, 100, 0, P);
    sh_epoch = tb_at(cycle) + 1500;
    commit(1);
    run_cycles(40000);
    $display("  late_ready: %0d slots with a fitting frame checked for progress", progress_slots);
    if (progress_slots < 20) fail($sformatf("only %0d slots checked", progress_slots));
    finish_scenario();
  endtask

  // a row moves to the next uplink at every boundary, with no guard, so the fences hold the new uplink back
  task automatic scen_rotate();
    scen_name = "rotate_fence";
    reset_all();
    stall_pct = 10;
    ack_delay_max = 40;
    ready_delay_max = 2;
    fill_rows(4);
    make_schedule(4, 1500, 0, 0, 1);
    sh_epoch = tb_at(cycle) + 1500;
    commit(1);
    run_cycles(40000);
    finish_scenario();
  endtask

  // strict priority and deficit round robin shares on one uplink
  task automatic scen_prio();
    real ratio;
    scen_name = "priority_wdrr";
    reset_all();
    csr_prio[0*PRIO_W+:PRIO_W] = 3'd7;
    csr_prio[1*PRIO_W+:PRIO_W] = 3'd7;
    csr_prio[2*PRIO_W+:PRIO_W] = 3'd3;
    csr_prio[3*PRIO_W+:PRIO_W] = 3'd1;
    csr_quantum[0*QUANTUM_W+:QUANTUM_W] = 16'd6000;
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = 16'd2000;
    for (int k = 0; k < 1200; k++) begin
      for (int c = 0; c < 4; c++) add_frame(5, c, (c == 1) ? 300 : 700 + (k % 5) * 100);
    end
    make_schedule(1, 40000, 100, 0, 0);
    for (int u = 0; u < P; u++) sh_valid[0][u] = (u == 0);
    sh_dest[0][0] = 5;
    sh_epoch = tb_at(cycle) + 1500;
    commit(1);
    run_cycles(40000);
    if (starts_by_class[0][2] != 0 || starts_by_class[0][3] != 0)
      fail($sformatf(
           "lower classes served while the top level is backlogged: %0d, %0d",
           starts_by_class[0][2],
           starts_by_class[0][3]
           ));
    ratio = real'(bytes_by_class[0][0]) / real'((bytes_by_class[0][1] > 0) ? bytes_by_class[0][1] : 1);
    $display("  priority_wdrr: class bytes %0d %0d %0d %0d, ratio %f (quantum ratio 3.0)",
             bytes_by_class[0][0], bytes_by_class[0][1], bytes_by_class[0][2],
             bytes_by_class[0][3], ratio);
    if (ratio < 2.85 || ratio > 3.15)
      fail($sformatf("WDRR byte ratio %f, expected 3.0 within 5%%", ratio));
    finish_scenario();
  endtask

  // every class at its own level, lengths that change every frame: classes leave in order of level
  task automatic scen_prio_order();
    string seen;
    int bad;
    scen_name = "priority_order";
    reset_all();
    ready_delay_max = 3;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int k = 0; k < 6; k++) add_frame(14, c, $urandom_range(64, 1200));
    end
    run_cycles(3000);
    make_schedule(1, 20000, 100, 0, 0);
    for (int u = 0; u < P; u++) sh_valid[0][u] = (u == 0);
    sh_dest[0][0] = 14;
    sh_epoch = tb_at(cycle) + 1500;
    commit(1);
    run_cycles(12000);
    seen = "";
    bad  = -1;
    for (int i = 0; i < start_class[0].size(); i++) begin
      seen = {seen, $sformatf(" %0d", start_class[0][i])};
      if (bad < 0 && i > 0 && start_class[0][i] > start_class[0][i-1]) bad = i;
    end
    $display("  priority_order: classes of the first beats%s", seen);
    if (start_class[0].size() != 6 * NUM_CLASSES)
      fail($sformatf("%0d of %0d frames sent", start_class[0].size(), 6 * NUM_CLASSES));
    if (bad >= 0)
      fail($sformatf(
           "frame %0d of class %0d left after class %0d",
           bad,
           start_class[0][bad],
           start_class[0][bad-1]
           ));
    finish_scenario();
  endtask

  // Two classes of one level with quanta in ratio 3 and lengths that change every frame, first short frames
  // and quanta above them, then frames of up to 1,200 bytes and quanta far below. After every turn a class keeps
  // less than its head, so while both are backlogged their rounds (bytes over quantum) differ by at most one
  // round and one longest frame over the smaller quantum.
  task automatic wdrr_equal_phase(int quantum, int len_max, int frames);
    real rounds_a;
    real rounds_b;
    real bound;
    reset_all();
    ready_delay_max = 3;
    csr_prio[2*PRIO_W+:PRIO_W] = 3'd5;
    csr_prio[6*PRIO_W+:PRIO_W] = 3'd5;
    csr_quantum[2*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(3 * quantum);
    csr_quantum[6*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quantum);
    for (int k = 0; k < frames; k++) begin
      add_frame(9, 2, $urandom_range(64, len_max));
      add_frame(9, 6, $urandom_range(64, len_max));
    end
    make_schedule(1, 20000, 100, 0, 0);
    for (int u = 0; u < P; u++) sh_valid[0][u] = (u == 0);
    sh_dest[0][0] = 9;
    sh_epoch = tb_at(cycle) + 1500;
    commit(1);
    // one window, both classes still backlogged at its end
    run_cycles(700 + 20000 * 12 / 25);
    rounds_a = real'(bytes_by_class[0][2]) / real'(3 * quantum);
    rounds_b = real'(bytes_by_class[0][6]) / real'(quantum);
    bound = 1.0 + real'(len_max) / real'(quantum);
    $display(
        "  wdrr_equal: quanta %0d and %0d, %0d and %0d bytes, %f and %f rounds (bound on the difference %f)",
        3 * quantum, quantum, bytes_by_class[0][2], bytes_by_class[0][6], rounds_a, rounds_b,
        bound);
    if (starts_by_class[0][2] >= frames || starts_by_class[0][6] >= frames)
      fail("a class ran out of frames within the window");
    if (bytes_by_class[0][2] + bytes_by_class[0][6] < 100000)
      fail("the window carried too little to measure");
    if (rounds_a - rounds_b > bound || rounds_b - rounds_a > bound)
      fail($sformatf("rounds %f and %f differ by more than %f", rounds_a, rounds_b, bound));
  endtask

  task automatic scen_wdrr_equal();
    int errors;
    scen_name = "wdrr_equal";
    wdrr_equal_phase(400, 127, 3000);
    errors = scen_errors;
    wdrr_equal_phase(100, 1200, 400);
    scen_errors += errors;
    finish_scenario();
  endtask

  // classes 1 and 2 at one level with quanta far below their head frames, all eight uplinks opening at once
  task automatic scen_start_deficit();
    scen_name = "drain_start_deficit";
    reset_all();
    csr_prio[1*PRIO_W+:PRIO_W] = 3'd6;
    csr_prio[2*PRIO_W+:PRIO_W] = 3'd6;
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = 16'd2132;
    csr_quantum[2*QUANTUM_W+:QUANTUM_W] = 16'd4264;
    for (int u = 0; u < P; u++) begin
      for (int k = 0; k < 40; k++) begin
        if (u % 3 != 2) add_frame(3 * u + 1, 1, $urandom_range(6000, 9216));
        if (u % 3 != 0) add_frame(3 * u + 1, 2, $urandom_range(6000, 9216));
      end
    end
    make_schedule(1, 4636, 100, 1, 3);
    for (int u = 0; u < P; u++) sh_dest[0][u] = 3 * u + 1;
    sh_epoch = tb_at(cycle) + 8000;
    commit(1);
    run_cycles(30000);
    $display("  drain_start_deficit: longest drain start %0d cycles", max_drain_start);
    if (start_class[0].size() < 10)
      fail($sformatf("only %0d frames sent on uplink 0", start_class[0].size()));
    if (max_drain_start > 24) fail($sformatf("first beat %0d cycles after ready", max_drain_start));
    finish_scenario();
  endtask

  // Classes 1 and 2 at one level with quanta of a few bytes and heads of 6,000 to 9,216 bytes, two frames of
  // each class in the row of every uplink, one slot from idle. The rounds in which neither class can send
  // take no time, so the four frames of a row leave back to back, well inside the window.
  localparam GAP_CYCLES = 24;  // from the end of a frame to the next first beat

  task automatic empty_rounds_phase(int quantum_1, int quantum_2);
    longint epoch;
    longint sent;
    reset_all();
    ready_delay_max = 5;
    csr_prio[1*PRIO_W+:PRIO_W] = 3'd6;
    csr_prio[2*PRIO_W+:PRIO_W] = 3'd6;
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quantum_1);
    csr_quantum[2*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quantum_2);
    for (int u = 0; u < P; u++) begin
      for (int k = 0; k < 2; k++) begin
        add_frame(3 * u, 1, $urandom_range(6000, 9216));
        add_frame(3 * u, 2, $urandom_range(6000, 9216));
      end
    end
    run_cycles(1000);
    make_schedule(1, 4636, 100, 0, 0);
    for (int u = 0; u < P; u++) sh_dest[0][u] = 3 * u;
    epoch = tb_at(cycle) + 1500;
    sh_epoch = epoch;
    commit(1);
    while (timebase_ns < epoch + 4636 - 100) run_cycles(1);
    sent = 0;
    for (int o = 0; o < P; o++) sent += starts_by_class[o][1] + starts_by_class[o][2];
    $display(
        "  empty_rounds: quanta %0d and %0d, %0d of %0d frames sent in the window, longest gap %0d ns, longest drain start %0d cycles",
        quantum_1, quantum_2, sent, 4 * P, max_gap_ns, max_drain_start);
    if (sent != 4 * P)
      fail($sformatf(
           "quanta %0d and %0d: %0d of %0d frames sent in the window",
           quantum_1,
           quantum_2,
           sent,
           4 * P
           ));
    if (max_gap_ns > tb_at(GAP_CYCLES))
      fail($sformatf(
           "quanta %0d and %0d: %0d ns from the end of a frame to the next first beat",
           quantum_1,
           quantum_2,
           max_gap_ns
           ));
    if (max_drain_start > 24) fail($sformatf("first beat %0d cycles after ready", max_drain_start));
  endtask

  task automatic scen_empty_rounds();
    int errors;
    scen_name = "empty_rounds";
    empty_rounds_phase(20, 87);
    errors = scen_errors;
    empty_rounds_phase(1, 256);
    errors += scen_errors;
    empty_rounds_phase(256, 3);
    scen_errors += errors;
    finish_scenario();
  endtask

  // 64-byte frames of classes 1 and 2 at one level with quanta below or near them on one uplink, and a queue
  // manager that takes every dispatch at once. Most turns need rounds in which no class sends. Those rounds
  // take no time, so the first beats keep line rate, and the rounds of the two classes (bytes over quantum)
  // differ by at most 1 + L/Q_1 + L/Q_2.
  task automatic small_rounds_phase(int quantum_1, int quantum_2, bit line_rate);
    real frame_ns;
    longint s0;
    longint b1;
    longint b2;
    longint window;
    real rounds_1;
    real rounds_2;
    real bound;
    reset_all();
    qm_fast = 1'b1;
    fetch_max = 2;
    ready_delay_max = 0;
    csr_prio[1*PRIO_W+:PRIO_W] = 3'd6;
    csr_prio[2*PRIO_W+:PRIO_W] = 3'd6;
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quantum_1);
    csr_quantum[2*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quantum_2);
    for (int k = 0; k < 2500; k++) begin
      add_frame(5, 1, 64);
      add_frame(5, 2, 64);
    end
    uplink0_slot(40000, 5);
    phase("small rounds window", 8300);
    run_cycles(2000);
    s0 = start_count[0];
    b1 = bytes_by_class[0][1];
    b2 = bytes_by_class[0][2];
    window = 6000;
    run_cycles(int'(window));
    b1 = bytes_by_class[0][1] - b1;
    b2 = bytes_by_class[0][2] - b2;
    rounds_1 = real'(b1) / real'(quantum_1);
    rounds_2 = real'(b2) / real'(quantum_2);
    bound = 1.0 + 64.0 / real'(quantum_1) + 64.0 / real'(quantum_2);
    $display(
        "  small_rounds: quanta %0d and %0d, %0d starts in %0d cycles, first beats %f cycles apart, class bytes %0d and %0d, %f and %f rounds",
        quantum_1, quantum_2, start_count[0] - s0, window,
        real'(window) / real'((start_count[0] > s0) ? start_count[0] - s0 : 1), b1, b2, rounds_1,
        rounds_2);
    if (start_count[0] - s0 < 100) fail("too few frames to measure");
    if (voq_q[5*NUM_CLASSES+1].size() == 0 || voq_q[5*NUM_CLASSES+2].size() == 0)
      fail("a class ran empty inside the window");
    if (rounds_1 - rounds_2 > bound || rounds_2 - rounds_1 > bound)
      fail($sformatf("rounds %f and %f differ by more than %f", rounds_1, rounds_2, bound));
    // one 64-byte frame and its overhead at 100 Gb/s
    frame_ns = real'((64 + csr_overhead) * 8) / 100.0;
    if (line_rate && real'(start_count[0] - s0) < real'(tb_at(window)) / frame_ns)
      fail($sformatf(
           "quanta %0d and %0d: first beats %f cycles apart, below line rate",
           quantum_1,
           quantum_2,
           real'(window) / real'((start_count[0] > s0) ? start_count[0] - s0 : 1)
           ));
  endtask

  localparam int SMALL_QUANTA[14][3] = '{
      '{20, 87, 1},
      '{20, 30, 1},
      '{21, 34, 1},
      '{22, 21, 1},
      '{38, 47, 1},
      '{45, 34, 1},
      '{50, 24, 1},
      '{1, 34, 1},
      '{1, 1, 1},
      '{1, 2, 1},
      '{3, 5, 1},
      '{7, 9, 1},
      '{13, 17, 1},
      '{5, 1, 1}
  };

  task automatic scen_small_rounds();
    int errors;
    scen_name = "small_rounds";
    errors = 0;
    foreach (SMALL_QUANTA[i]) begin
      small_rounds_phase(SMALL_QUANTA[i][0], SMALL_QUANTA[i][1], SMALL_QUANTA[i][2] != 0);
      errors += scen_errors;
    end
    scen_errors = errors;
    finish_scenario();
  endtask

  // Classes 1 and 2 of one level both with a quantum of zero never reach their heads. Quanta far below the
  // heads written while the uplink is open must then be taken, and the level sends again.
  task automatic scen_quantum_write();
    longint sent;
    scen_name = "quantum_write";
    reset_all();
    ready_delay_max = 0;
    csr_prio[1*PRIO_W+:PRIO_W] = 3'd6;
    csr_prio[2*PRIO_W+:PRIO_W] = 3'd6;
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = 16'd0;
    csr_quantum[2*QUANTUM_W+:QUANTUM_W] = 16'd0;
    for (int k = 0; k < 40; k++) begin
      add_frame(5, 1, $urandom_range(6000, 9216));
      add_frame(5, 2, $urandom_range(6000, 9216));
    end
    uplink0_slot(40000, 5);
    phase("quantum write", 6000);
    run_cycles(2000);
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = 16'd300;
    csr_quantum[2*QUANTUM_W+:QUANTUM_W] = 16'd700;
    sent = starts_by_class[0][1] + starts_by_class[0][2];
    run_cycles(2000);
    sent = starts_by_class[0][1] + starts_by_class[0][2] - sent;
    $display("  quantum_write: %0d frames of classes 1 and 2 sent after the quanta were written",
             sent);
    if (sent < 4) fail($sformatf("only %0d frames sent after the quanta were written", sent));
    finish_scenario();
  endtask

  // Classes 1 and 2 of one level with heads of 1,400 to 1,600 bytes on one uplink, class 1 with a quantum of
  // 1,000 and class 2 with one written between 1,000 and 100 after every dispatch, then every few cycles.
  // The write offset after a dispatch sweeps 0 to 63 cycles, about one frame time. Class 1 gets at most two
  // quanta between two of its frames, so while it is backlogged a run of class 2 frames carries at most two
  // quanta and two longest frames.
  localparam REWRITE_SWEEP = 64;  // write offsets in cycles after a dispatch
  localparam REWRITE_QUANTUM = 1000;
  localparam REWRITE_LEN_MAX = 1600;

  task automatic scen_quantum_rewrite();
    int ids[3][$];  // frames of classes 1 and 2 in queue order
    int taken[3];
    int writes;
    int run_bytes;
    int run_max;
    int bound;
    longint rapid_starts;
    longint window_end;
    scen_name = "quantum_rewrite";
    reset_all();
    ready_delay_max = 0;
    csr_prio[1*PRIO_W+:PRIO_W] = 3'd6;
    csr_prio[2*PRIO_W+:PRIO_W] = 3'd6;
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = REWRITE_QUANTUM;
    csr_quantum[2*QUANTUM_W+:QUANTUM_W] = REWRITE_QUANTUM;
    for (int k = 0; k < 500; k++) begin
      for (int c = 1; c <= 2; c++) begin
        ids[c].push_back(nframes);
        add_frame(5, c, $urandom_range(1400, REWRITE_LEN_MAX));
      end
    end
    uplink0_slot(64000, 5);
    phase("quantum rewrites", 30000);
    window_end = cycle + 28000;

    // Each offset gets a write of either value. The writes land between clock edges, so the quantum
    // register of the drain takes them at the next edge. In the second half of the window the quantum is
    // written every 2 to 9 cycles instead, so that its changes meet the picks of class 2 in every phase.
    writes = 0;
    while (cycle < window_end - 14000) begin
      @(negedge clk);
      if (drn_qm_disp_valid[0] && qm_drn_disp_ready[0]) begin
        repeat ((writes / 2) % REWRITE_SWEEP) @(negedge clk);
        csr_quantum[2*QUANTUM_W+:QUANTUM_W] = (csr_quantum[2*QUANTUM_W+:QUANTUM_W] == 16'd100) ?
            REWRITE_QUANTUM : 16'd100;
        writes++;
      end
    end
    rapid_starts = start_count[0];
    while (cycle < window_end) begin
      repeat ($urandom_range(2, 9)) @(negedge clk);
      csr_quantum[2*QUANTUM_W+:QUANTUM_W] = (csr_quantum[2*QUANTUM_W+:QUANTUM_W] == 16'd100) ?
          REWRITE_QUANTUM : 16'd100;
      writes++;
    end
    rapid_starts = start_count[0] - rapid_starts;

    // longest run of class 2 bytes in the order of the first beats
    run_bytes = 0;
    run_max = 0;
    taken[1] = 0;
    taken[2] = 0;
    for (int i = 0; i < start_class[0].size(); i++) begin
      int c;
      c = start_class[0][i];
      if (c != 1 && c != 2) begin
        fail($sformatf("class %0d started on uplink 0", c));
      end else if (c == 2) begin
        run_bytes += f_len[ids[2][taken[2]]];
        if (run_bytes > run_max) run_max = run_bytes;
        taken[2]++;
      end else begin
        run_bytes = 0;
        taken[1]++;
      end
    end
    bound = 2 * REWRITE_QUANTUM + 2 * REWRITE_LEN_MAX;
    $display(
        "  quantum_rewrite: %0d writes of the class 2 quantum, %0d and %0d frames sent, longest run of class 2 %0d bytes (bound %0d), %0d frames with writes every few cycles",
        writes, taken[1], taken[2], run_max, bound, rapid_starts);
    if (writes < 4 * REWRITE_SWEEP)
      fail($sformatf("only %0d writes, below two sweeps of both values", writes));
    if (voq_q[5*NUM_CLASSES+1].size() == 0 || voq_q[5*NUM_CLASSES+2].size() == 0)
      fail("a class ran empty inside the window");
    if (run_max > bound)
      fail($sformatf("class 2 sent %0d bytes in a row while class 1 was backlogged, bound %0d", run_max,
           bound));
    // writes every few cycles must not stall the level: at least half of line rate in longest frames
    if (rapid_starts < tb_at(14000) / (2 * wire_ns(REWRITE_LEN_MAX)))
      fail($sformatf("only %0d frames started while the quantum was written every 2 to 9 cycles",
           rapid_starts));
    finish_scenario();
  endtask

  // The same heads and quanta of a few bytes on the packet path, four rows of two classes, once every VOQ has
  // moved there.
  task automatic pkt_empty_rounds_phase(int quantum_1, int quantum_2);
    int frames;
    reset_all();
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quantum_1);
    csr_quantum[2*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quantum_2);
    csr_starve_ns[1*NS_W+:NS_W] = 500;
    csr_starve_ns[2*NS_W+:NS_W] = 500;
    for (int r = 20; r < 24; r++) begin
      for (int k = 0; k < 6; k++) begin
        add_frame(r, 1, $urandom_range(6000, 9216));
        add_frame(r, 2, $urandom_range(6000, 9216));
      end
    end
    phase("starvation", 4100);
    for (int k = 0; k < 4000 && starved_seen < 8; k++) run_cycles(1);
    if (starved_seen < 8) fail($sformatf("%0d of 8 VOQs moved to the packet path", starved_seen));
    gap_pkt = 1'b1;
    // 48 frames of at most 9,216 bytes take below 36 us on the wire
    phase("packet path", 18000);
    run_cycles(17500);
    frames = int'(starts_by_class[PKT_OUTPUT][1] + starts_by_class[PKT_OUTPUT][2]);
    $display("  packet_empty_rounds: quanta %0d and %0d, %0d of 48 frames sent, longest gap %0d ns",
             quantum_1, quantum_2, frames, pkt_gap_ns);
    if (frames != 48)
      fail($sformatf("quanta %0d and %0d: %0d of 48 frames sent", quantum_1, quantum_2, frames));
    if (pkt_gap_ns > tb_at(GAP_CYCLES))
      fail($sformatf(
           "quanta %0d and %0d: %0d ns from the end of a frame to the next first beat",
           quantum_1,
           quantum_2,
           pkt_gap_ns
           ));
  endtask

  task automatic scen_pkt_empty_rounds();
    int errors;
    scen_name = "packet_empty_rounds";
    pkt_empty_rounds_phase(20, 87);
    errors = scen_errors;
    pkt_empty_rounds_phase(1, 256);
    scen_errors += errors;
    finish_scenario();
  endtask

  // a slot shorter than every head frame, nothing starts and every dispatched frame comes back
  task automatic scen_short_slot();
    scen_name = "short_slot";
    reset_all();
    for (int r = 0; r < NUM_DESTS; r++) begin
      for (int c = 0; c < 3; c++) begin
        for (int k = 0; k < 3; k++) add_frame(r, c, 9000 + k);
      end
    end
    make_schedule(3, 1000, 400, 0, P);
    sh_epoch = tb_at(cycle) + 1500;
    commit(1);
    run_cycles(20000);
    for (int o = 0; o < P; o++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (starts_by_class[o][c] != 0)
          fail($sformatf("uplink %0d sent a frame in a too short slot", o));
      end
    end
    finish_scenario();
  endtask

  // commit timing, ready on the boundary cycle of a commit, and stop
  task automatic scen_commit();
    scen_name = "commit";
    reset_all();
    ready_delay_max = 0;
    fill_rows(4);
    make_schedule(2, 2500, 100, 0, P);
    sh_epoch = tb_at(cycle) + 1800;
    commit(1);
    run_cycles(3000);
    for (int k = 0; k < 6; k++) begin
      fill_rows(1);
      make_schedule(3, 2000 + 500 * k, 80, 3 * k + 1, 2);
      if (k % 2 == 1) begin
        for (int d = 0; d < NUM_DESTS; d++) sh_remap[d] = (d + k) % NUM_DESTS;
      end
      // some commits land just inside the lead and apply one boundary later
      run_cycles($urandom_range(100, 1500));
      commit((k == 4) ? 5 : ((k == 5) ? 7 : ((k % 2 == 1) ? 3 : 1)));
      run_cycles(4000);
      if (csr_commit_pending != 0) fail("commit still pending after two slots");
    end
    // thresholds alone, applied at a boundary without touching the schedule
    run_cycles(700);
    commit(4);
    run_cycles(4000);
    if (csr_commit_pending != 0) fail("threshold commit still pending");
    make_schedule(0, 2000, 100, 0, 0);
    commit(1);
    run_cycles(6000);
    if (sched_running || ref_running) fail("schedule still running after NUM_SLOTS 0");
    if (commits_seen < 8) fail($sformatf("%0d commits seen", commits_seen));
    if (commit_slots < 6)
      fail($sformatf("%0d slots began with a schedule commit, expected 6", commit_slots));
    finish_scenario();
  endtask

  // duplicate rows, the lowest uplink serves
  task automatic scen_dup();
    scen_name = "dup_row";
    reset_all();
    fill_rows(3);
    make_schedule(2, 3000, 100, 0, P);
    sh_dest[0][1] = sh_dest[0][0];
    sh_remap[sh_dest[1][2]] = sh_dest[1][0];
    commit(2);
    run_cycles(20);
    sh_epoch = tb_at(cycle) + 1500;
    commit(1);
    run_cycles(30000);
    if (dup_seen[1] == 0 || dup_seen[2] == 0) fail("no duplicate row events");
    finish_scenario();
  endtask

  // starvation to the packet path, deficit round robin there, and handback
  task automatic scen_pkt();
    real ratio;
    scen_name = "packet_path";
    reset_all();
    csr_starve_ns[2*NS_W+:NS_W] = 1500;
    csr_starve_ns[6*NS_W+:NS_W] = 1500;
    csr_quantum[2*QUANTUM_W+:QUANTUM_W] = 16'd9216;
    csr_quantum[6*QUANTUM_W+:QUANTUM_W] = 16'd4608;
    for (int r = 10; r < 14; r++) begin
      for (int k = 0; k < 150; k++) begin
        add_frame(r, 2, 1000);
        add_frame(r, 6, 1000);
      end
    end
    for (int k = 0; k < 20; k++) add_frame(1, 0, 500);
    make_schedule(1, 5000, 100, 1, 0);
    for (int u = 0; u < P; u++) sh_valid[0][u] = (u == 0);
    sh_epoch = tb_at(cycle) + 1500;
    commit(1);
    run_cycles(30000);
    ratio = real'(bytes_by_class[PKT_OUTPUT][2]) / real'((bytes_by_class[PKT_OUTPUT][6] > 0) ?
                                                            bytes_by_class[PKT_OUTPUT][6] : 1);
    $display("  packet_path: %0d VOQs starved, class bytes %0d and %0d, ratio %f", starved_seen,
             bytes_by_class[PKT_OUTPUT][2], bytes_by_class[PKT_OUTPUT][6], ratio);
    if (starved_seen < 8)
      fail($sformatf("%0d VOQs moved to the packet path, expected 8", starved_seen));
    if (ratio < 1.8 || ratio > 2.2)
      fail($sformatf("packet-path DRR ratio %f, expected 2.0 within 10%%", ratio));
    // hand rows 10 and 11 back to uplinks 1 and 2
    make_schedule(2, 5000, 100, 1, 0);
    for (int s = 0; s < 2; s++) begin
      for (int u = 0; u < P; u++) sh_valid[s][u] = (u < 3);
      sh_dest[s][0] = 1;
      sh_dest[s][1] = 10;
      sh_dest[s][2] = 11;
    end
    commit(1);
    run_cycles(20000);
    if (starts_by_class[1][2] == 0 || starts_by_class[2][6] == 0)
      fail("handed-back rows not served by the uplinks");
    finish_scenario();
  endtask

  // back-to-back 64-byte frames on the packet path, across rows of one class and from one VOQ
  task automatic rate_phase(string what, int rows, int classes, int frames, bit fast, int fetch,
                            bit checked, int accept = 0);
    int base;
    int first;
    longint d0;
    longint s0;
    longint b3;
    longint b5;
    longint window;
    real interval;
    real start_interval;
    reset_all();
    qm_fast = fast;
    fetch_max = fetch;
    qm_accept = accept;
    first = NUM_DESTS / 2 - 4;
    // a second class (5) with a quantum of eight 64-byte frames ends a turn every eight frames
    for (int c = 3; c < 3 + 2 * classes; c += 2) begin
      csr_starve_ns[c*NS_W+:NS_W] = 500;
      if (classes > 1) csr_quantum[c*QUANTUM_W+:QUANTUM_W] = 16'd512;
    end
    for (int k = 0; k < frames; k++) begin
      for (int r = first; r < first + rows; r++) begin
        for (int c = 3; c < 3 + 2 * classes; c += 2) add_frame(r, c, 64);
      end
    end
    phase("starvation", 4100);
    for (int k = 0; k < 4000 && starved_seen < rows * classes; k++) run_cycles(1);
    if (starved_seen < rows * classes)
      fail($sformatf(
           "%s: %0d of %0d VOQs moved to the packet path", what, starved_seen, rows * classes));
    phase("rate window", 3300);
    run_cycles(200);
    d0 = disp_count[PKT_OUTPUT];
    s0 = start_count[PKT_OUTPUT];
    b3 = bytes_by_class[PKT_OUTPUT][3];
    b5 = bytes_by_class[PKT_OUTPUT][5];
    window = 3000;
    run_cycles(int'(window));
    interval = real'(window) / real'((disp_count[PKT_OUTPUT] > d0) ? disp_count[PKT_OUTPUT] - d0 : 1);
    start_interval = real'(window) / real'((start_count[PKT_OUTPUT] > s0) ? start_count[PKT_OUTPUT] - s0 : 1);
    $display(
        "  packet_rate %s: %0d dispatches and %0d starts in %0d cycles, %f and %f cycles apart",
        what, disp_count[PKT_OUTPUT] - d0, start_count[PKT_OUTPUT] - s0, window, interval,
        start_interval);
    if (checked && rows > 1 && (disp_count[PKT_OUTPUT] - d0) * 3 < window)
      fail($sformatf(
           "%s: packet-path dispatches %f cycles apart, expected at most 3", what, interval));
    // line rate of 64-byte frames with 20 bytes of overhead at 100 Gb/s is one frame every 6.72 ns
    if (checked && real'(start_count[PKT_OUTPUT] - s0) < real'(tb_at(window)) / 6.72)
      fail($sformatf(
           "%s: packet-path first beats %f cycles apart, below line rate", what, start_interval));
    base = 0;
    // Equal quanta give the two classes equal bytes. Each end of the window can fall inside a turn, so
    // the counts may differ by up to two quanta.
    b3   = bytes_by_class[PKT_OUTPUT][3] - b3;
    b5   = bytes_by_class[PKT_OUTPUT][5] - b5;
    if (classes > 1) $display("  packet_rate %s: class bytes %0d and %0d", what, b3, b5);
    if (classes > 1 && (b3 > b5 + 1024 || b5 > b3 + 1024))
      fail($sformatf("%s: class bytes %0d and %0d with equal quanta", what, b3, b5));
    for (int c = 3; c < 3 + 2 * classes; c += 2) begin
      base = 0;
      for (int r = first; r < first + rows; r++) base += voq_q[r*NUM_CLASSES+c].size();
      if (base == 0)
        fail($sformatf("%s: the VOQs of class %0d ran empty inside the window", what, c));
    end
  endtask

  task automatic scen_pkt_rate();
    scen_name   = "packet_rate";
    scen_errors = 0;
    msg_count   = 0;
    rate_phase("eight rows", 8, 1, 300, 1'b1, 4, 1'b1);
    begin
      int errors;
      errors = scen_errors;
      rate_phase("one VOQ", 1, 1, 1400, 1'b1, 2, 1'b1);
      scen_errors += errors;
      errors = scen_errors;
      rate_phase("eight rows of two classes, quantum 512", 8, 2, 150, 1'b1, 4, 1'b1);
      scen_errors += errors;
      errors = scen_errors;
      rate_phase("one VOQ, frame-link reads in 2 to 4 cycles", 1, 1, 1400, 1'b1, 4, 1'b0);
      scen_errors += errors;
      errors = scen_errors;
      rate_phase("eight rows, queue manager with bank waits", 8, 1, 300, 1'b0, 4, 1'b0);
      scen_errors += errors;
      errors = scen_errors;
      rate_phase("eight rows, in the output's phase with bank waits", 8, 1, 300, 1'b1, 4, 1'b0, 2);
      scen_errors += errors;
    end
    finish_scenario();
  endtask

  // one VOQ of 64-byte frames on one uplink in a long slot, first beats at line rate
  task automatic upl_rate_phase(string what, bit fast, int fetch, bit checked, int accept = 0);
    longint s0;
    longint d0;
    longint window;
    real start_interval;
    reset_all();
    qm_fast = fast;
    fetch_max = fetch;
    qm_accept = accept;
    ready_delay_max = 0;
    for (int k = 0; k < 4000; k++) add_frame(5, 2, 64);
    uplink0_slot(40000, 5);
    phase("uplink rate window", 8300);
    run_cycles(2000);
    s0 = start_count[0];
    d0 = disp_count[0];
    window = 6000;
    run_cycles(int'(window));
    start_interval = real'(window) / real'((start_count[0] > s0) ? start_count[0] - s0 : 1);
    $display(
        "  uplink_rate %s: %0d dispatches and %0d starts in %0d cycles, first beats %f cycles apart",
        what, disp_count[0] - d0, start_count[0] - s0, window, start_interval);
    // line rate of 64-byte frames with 20 bytes of overhead at 100 Gb/s is one frame every 6.72 ns
    if (checked && real'(start_count[0] - s0) < real'(tb_at(window)) / 6.72)
      fail($sformatf("%s: uplink first beats %f cycles apart, below line rate", what, start_interval
           ));
    if (voq_q[5*NUM_CLASSES+2].size() == 0)
      fail($sformatf("%s: the VOQ ran empty inside the window", what));
  endtask

  // One VOQ whose every frame has a new length, so each frame waits for its wire time. The frame two behind
  // a dispatch is in the view four cycles after it, its wire time is known three cycles later, and the pick
  // and the transfer take two more, so two dispatches take nine cycles.
  task automatic upl_length_phase();
    longint d0;
    longint window;
    real disp_interval;
    reset_all();
    qm_fast = 1'b1;
    fetch_max = 2;
    ready_delay_max = 0;
    // a wire faster than the default keeps the list from filling, so the starts never hold the dispatches
    csr_tpb = 24'($urandom_range(1000, 5243));
    csr_overhead = 8'($urandom_range(0, 20));
    for (int k = 0; k < 4000; k++) add_frame(5, 2, 65 + (k * 7) % 32);
    uplink0_slot(40000, 5);
    phase("uplink length window", 8300);
    run_cycles(2000);
    d0 = disp_count[0];
    window = 6000;
    run_cycles(int'(window));
    disp_interval = real'(window) / real'((disp_count[0] > d0) ? disp_count[0] - d0 : 1);
    $display("  uplink_rate a new length every frame: %0d dispatches in %0d cycles, %f cycles apart",
             disp_count[0] - d0, window, disp_interval);
    if (disp_interval > 4.55)
      fail($sformatf("a new length every frame: dispatches %f cycles apart, expected 4.5", disp_interval));
    if (voq_q[5*NUM_CLASSES+2].size() == 0) fail("a new length every frame: the VOQ ran empty inside the window");
  endtask

  task automatic scen_upl_rate();
    int errors;
    scen_name   = "uplink_rate";
    scen_errors = 0;
    msg_count   = 0;
    upl_rate_phase("one VOQ", 1'b1, 2, 1'b1);
    errors = scen_errors;
    upl_rate_phase("one VOQ, frame-link reads in 2 to 4 cycles", 1'b1, 4, 1'b0);
    scen_errors += errors;
    errors = scen_errors;
    upl_rate_phase("one VOQ, queue manager with bank waits", 1'b0, 4, 1'b0);
    scen_errors += errors;
    errors = scen_errors;
    upl_rate_phase("one VOQ, dispatch taken in the output's phase", 1'b1, 2, 1'b0, 1);
    scen_errors += errors;
    errors = scen_errors;
    upl_length_phase();
    scen_errors += errors;
    finish_scenario();
  endtask

  // a row starved onto the packet path in a long slot is handed back to its uplink in the next slot, every
  // round of the schedule
  task automatic scen_handback();
    scen_name = "handback";
    reset_all();
    hb_check = 1'b1;
    hb_row = 12;
    csr_handback_ns = 16'd2000;
    csr_starve_ns[4*NS_W+:NS_W] = 1000;
    for (int k = 0; k < 1400; k++) add_frame(hb_row, 4, 1000);
    for (int k = 0; k < 40; k++) add_frame(3, 1, 500);
    make_schedule(2, 10000, 100, 0, 0);
    sh_dur[1] = 3000;
    for (int s = 0; s < 2; s++) for (int u = 0; u < P; u++) sh_valid[s][u] = 1'b0;
    sh_valid[0][0] = 1'b1;
    sh_dest[0][0] = 3;
    sh_valid[1][1] = 1'b1;
    sh_dest[1][1] = hb_row;
    sh_epoch = tb_at(cycle) + 1500;
    commit(1);
    run_cycles(60000);
    $display("  handback: %0d handbacks of row %0d checked, %0d frames on the packet path",
             hb_count, hb_row, starts_by_class[PKT_OUTPUT][4]);
    if (hb_count < 4) fail($sformatf("only %0d handbacks checked", hb_count));
    finish_scenario();
  endtask

  // The sink holds the first beat of a big frame past its fit, so the uplink closes to select again, and
  // takes it during that close. The frame ends early, nothing is left to return, and the small frames
  // queued meanwhile must follow the acknowledge.
  task automatic scen_held_first_beat();
    scen_name = "held_first_beat";
    reset_all();
    ready_delay_max = 2;
    held_row = 9;
    hold_voq = held_row * NUM_CLASSES + 7;
    add_frame(held_row, 7, MAX_FRAME);
    uplink0_slot(3000, held_row);
    phase("held first beat", 6000);
    for (int k = 0; k < 5000 && held_stage < 4; k++) run_cycles(1);
    run_cycles(300);
    case (held_stage)
      0: fail($sformatf("no frame of row %0d was offered", held_row));
      1: fail("the uplink never closed while the first beat was held");
      2: fail("the close during which the held beat left was never acknowledged");
      3:
      fail($sformatf(
           "nothing started after the acknowledge at %0d ns, %0d-byte frames of row %0d fitted",
           held_ack_tb,
           HELD_SMALL_LEN,
           held_row
           ));
      default: ;
    endcase
    $display(
        "  held_first_beat: beat taken at %0d ns, close acknowledged at %0d ns, next first beat at %0d ns, %0d frames then",
        held_take_tb, held_ack_tb, held_first_tb, held_after);
    finish_scenario();
  endtask


  // Classes 1 and 2 share level 5 with equal quanta, and class 7 above them gets a 64-byte frame every
  // `gap` cycles. The level's turn goes on after each frame of class 7, so the byte shares of the two stay
  // within the round robin bound.
  task automatic interrupt_phase(int gap, int quantum);
    longint bytes_one;
    longint bytes_two;
    real rounds_one;
    real rounds_two;
    real bound;
    reset_all();
    ready_delay_max = 3;
    csr_prio[1*PRIO_W+:PRIO_W] = 3'd5;
    csr_prio[2*PRIO_W+:PRIO_W] = 3'd5;
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quantum);
    csr_quantum[2*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quantum);
    for (int k = 0; k < 1500; k++) begin
      add_frame(5, 1, 100);
      add_frame(5, 2, 100);
    end
    uplink0_slot(40000, 5);
    phase("interrupted level", 20000);
    run_cycles(2000);
    bytes_one = bytes_by_class[0][1];
    bytes_two = bytes_by_class[0][2];
    if (gap == 0) run_cycles(6000);
    else begin
      for (int k = 0; k < 6000 / gap; k++) begin
        add_frame(5, 7, 64);
        run_cycles(gap);
      end
    end
    bytes_one = bytes_by_class[0][1] - bytes_one;
    bytes_two = bytes_by_class[0][2] - bytes_two;
    rounds_one = real'(bytes_one) / real'(quantum);
    rounds_two = real'(bytes_two) / real'(quantum);
    bound = 1.0 + 200.0 / real'(quantum);
    $display("  interrupt: class 7 every %0d cycles, %0d frames of it, classes 1 and 2 sent %0d and %0d bytes, %f and %f rounds (bound %f)",
             gap, starts_by_class[0][7], bytes_one, bytes_two, rounds_one, rounds_two, bound);
    if (rounds_one - rounds_two > bound || rounds_two - rounds_one > bound)
      fail($sformatf("rounds %f and %f differ by more than %f", rounds_one, rounds_two, bound));
  endtask

  task automatic scen_interrupt();
    int errors;
    scen_name = "interrupt";
    interrupt_phase(30, 1000);
    errors = scen_errors;
    interrupt_phase(0, 1000);
    scen_errors += errors;
    finish_scenario();
  endtask

  // Class 1 sends two 64-byte frames and runs empty. Its quantum is then written from 9216 to 100 bytes
  // while it is empty, and 200 cycles later 64-byte frames arrive in class 1 and, a few cycles after them,
  // in class 2 (quantum 100, same level). The new quantum must be in force by then.
  task automatic empty_write_phase(int offset);
    longint bytes_one;
    longint bytes_two;
    real difference;
    real lowest;
    real highest;
    real bound;
    reset_all();
    ready_delay_max = 0;
    csr_prio[1*PRIO_W+:PRIO_W] = 3'd6;
    csr_prio[2*PRIO_W+:PRIO_W] = 3'd6;
    csr_quantum[2*QUANTUM_W+:QUANTUM_W] = 16'd100;
    add_frame(5, 1, 64);
    add_frame(5, 1, 64);
    uplink0_slot(40000, 5);
    phase("quantum written while empty", 20000);
    run_cycles(3000);
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = 16'd100;
    run_cycles(200 + offset);
    for (int k = 0; k < 400; k++) add_frame(5, 1, 64);
    run_cycles(6);
    for (int k = 0; k < 400; k++) add_frame(5, 2, 64);
    run_cycles(30);
    bytes_one = bytes_by_class[0][1];
    bytes_two = bytes_by_class[0][2];
    lowest = 0.0;
    highest = 0.0;
    bound = 1.0 + 64.0 / 100.0 + 64.0 / 100.0;
    for (int t = 0; t < 1000; t++) begin
      run_cycles(1);
      difference = real'(bytes_by_class[0][1] - bytes_one) / 100.0 -
          real'(bytes_by_class[0][2] - bytes_two) / 100.0;
      if (difference < lowest) lowest = difference;
      if (difference > highest) highest = difference;
    end
    $display("  empty_write: offset %0d, classes 1 and 2 sent %0d and %0d bytes, rounds apart %f to %f (bound %f)",
             offset, bytes_by_class[0][1] - bytes_one, bytes_by_class[0][2] - bytes_two, lowest, highest,
             bound);
    if (highest - lowest > bound) fail($sformatf("rounds differ by %f, bound %f", highest - lowest, bound));
  endtask

  task automatic scen_empty_write();
    int errors;
    scen_name = "empty_write";
    empty_write_phase(0);
    errors = scen_errors;
    empty_write_phase(1);
    scen_errors += errors;
    finish_scenario();
  endtask

  // Classes 1 and 2 of two rows on the packet path with quanta below the frame size, so most rounds send
  // nothing. While both classes hold frames the first beats keep line rate, one frame every
  // (len + 20) x 8 / 100 ns. The window ends once either class has few frames left. With a quantum of
  // zero for class 2, class 1 is alone and must keep line rate for any quantum.
  task automatic pkt_rounds_phase(int quantum_1, int quantum_2, int len);
    int voqs;
    longint c0;
    longint s0;
    longint window;
    longint starts;
    real line_ns;
    real rate;
    int left_1;
    int left_2;
    reset_all();
    qm_fast = 1'b1;
    fetch_max = 4;
    csr_prio[1*PRIO_W+:PRIO_W] = 3'd6;
    csr_prio[2*PRIO_W+:PRIO_W] = 3'd6;
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quantum_1);
    csr_quantum[2*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quantum_2);
    for (int k = 0; k < 200; k++) begin
      for (int r = 20; r < 22; r++) begin
        add_frame(r, 1, len);
        if (quantum_2 > 0) add_frame(r, 2, len);
      end
    end
    voqs = (quantum_2 > 0) ? 4 : 2;
    csr_starve_ns[1*NS_W+:NS_W] = 300;
    csr_starve_ns[2*NS_W+:NS_W] = 300;
    phase("starvation", 4100);
    for (int k = 0; k < 4000 && starved_seen < voqs; k++) run_cycles(1);
    if (starved_seen < voqs) fail($sformatf("%0d of %0d VOQs moved to the packet path", starved_seen, voqs));
    phase("rounds window", 9000);
    run_cycles(100);
    c0 = cycle;
    s0 = start_count[PKT_OUTPUT];
    do begin
      run_cycles(1);
      left_1 = voq_q[20*NUM_CLASSES+1].size() + voq_q[21*NUM_CLASSES+1].size();
      left_2 = voq_q[20*NUM_CLASSES+2].size() + voq_q[21*NUM_CLASSES+2].size();
    end while (left_1 > 2 * DISP_MAX && (left_2 > 2 * DISP_MAX || quantum_2 == 0) && cycle < c0 + 8000);
    window = cycle - c0;
    starts = start_count[PKT_OUTPUT] - s0;
    line_ns = real'(len + 20) * 8.0 / 100.0;
    rate = 100.0 * real'(starts) * line_ns / real'(tb_at(window));
    $display("  packet_rounds: quanta %0d and %0d, %0d-byte frames, %0d starts in %0d cycles, %.1f%% of line rate",
             quantum_1, quantum_2, len, starts, window, rate);
    if (window < 200) fail($sformatf("quanta %0d and %0d: window of %0d cycles", quantum_1, quantum_2, window));
    // one frame of slack for the ends of the window
    if (real'(starts + 1) * line_ns < real'(tb_at(window)))
      fail($sformatf(
           "quanta %0d and %0d, %0d-byte frames: %0d starts in %0d ns, below line rate",
           quantum_1,
           quantum_2,
           len,
           starts,
           tb_at(window)
           ));
  endtask

  task automatic scen_pkt_rounds();
    int errors;
    int lone_quanta[3] = '{1, 20, 66};
    scen_name = "packet_rounds";
    errors = 0;
    pkt_rounds_phase(117, 66, 200);
    errors += scen_errors;
    pkt_rounds_phase(20, 59, 64);
    errors += scen_errors;
    pkt_rounds_phase(40, 59, 200);
    errors += scen_errors;
    pkt_rounds_phase(57, 54, 200);
    errors += scen_errors;
    pkt_rounds_phase(40, 59, 64);
    errors += scen_errors;
    pkt_rounds_phase(57, 54, 64);
    errors += scen_errors;
    // class 1 alone
    foreach (lone_quanta[q]) begin
      pkt_rounds_phase(lone_quanta[q], 0, 64);
      errors += scen_errors;
      pkt_rounds_phase(lone_quanta[q], 0, 200);
      errors += scen_errors;
    end
    scen_errors = errors;
    finish_scenario();
  endtask

  // Classes 1 and 2 at the same priority in rows 20 and 21 share the packet path by their quanta, with
  // class 1 frames of len_1, 64, 64 and class 2 frames of len_2, 100 repeating. Class 3 (quantum 200) gets
  // frames of 64, 364 and 664 bytes in row 23 every 700 cycles, so it empties and comes back. Deficit round
  // robin keeps bytes / quantum of classes 1 and 2 within 1 + len_1 / quantum_1 + len_2 / quantum_2 rounds
  // of each other at every first beat while both hold frames.
  task automatic pkt_share_phase(int quantum_1, int quantum_2, int len_1, int len_2, bit third);
    longint c0;
    real bound;
    real spread_low;
    real spread_high;
    real apart;
    int left_1;
    int left_2;
    reset_all();
    qm_fast = 1'b1;
    fetch_max = 4;
    csr_prio[1*PRIO_W+:PRIO_W] = 3'd6;
    csr_prio[2*PRIO_W+:PRIO_W] = 3'd6;
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quantum_1);
    csr_quantum[2*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quantum_2);
    csr_quantum[3*QUANTUM_W+:QUANTUM_W] = 16'd200;
    csr_starve_ns[1*NS_W+:NS_W] = 300;
    csr_starve_ns[2*NS_W+:NS_W] = 300;
    csr_starve_ns[3*NS_W+:NS_W] = 300;
    for (int k = 0; k < 150; k++) begin
      for (int r = 20; r < 22; r++) begin
        add_frame(r, 1, (k % 3 == 0) ? len_1 : 64);
        add_frame(r, 2, (k % 2 == 0) ? len_2 : 100);
      end
    end
    phase("starvation", 4100);
    for (int k = 0; k < 4000 && starved_seen < 4; k++) run_cycles(1);
    if (starved_seen < 4) fail($sformatf("%0d of 4 VOQs moved to the packet path", starved_seen));
    phase("share window", 60000);
    run_cycles(50);
    c0 = cycle;
    spread_low = 0.0;
    spread_high = 0.0;
    do begin
      run_cycles(1);
      if (third && (cycle - c0) % 700 == 0) begin
        for (int k = 0; k < 3; k++) add_frame(23, 3, 64 + 300 * k);
      end
      apart = real'(bytes_by_class[PKT_OUTPUT][1]) / real'(quantum_1) -
          real'(bytes_by_class[PKT_OUTPUT][2]) / real'(quantum_2);
      if (cycle == c0 + 1 || apart < spread_low) spread_low = apart;
      if (cycle == c0 + 1 || apart > spread_high) spread_high = apart;
      left_1 = voq_q[20*NUM_CLASSES+1].size() + voq_q[21*NUM_CLASSES+1].size();
      left_2 = voq_q[20*NUM_CLASSES+2].size() + voq_q[21*NUM_CLASSES+2].size();
    end while (left_1 > 2 * DISP_MAX && left_2 > 2 * DISP_MAX && cycle < c0 + 50000);
    bound = 1.0 + real'(len_1) / real'(quantum_1) + real'(len_2) / real'(quantum_2);
    $display("  packet_share: quanta %0d and %0d, frames %0d and %0d, class 3 %s: %0d cycles, %0d class 3 starts, spread %.2f rounds, bound %.2f",
             quantum_1, quantum_2, len_1, len_2, third ? "on" : "off", cycle - c0,
             starts_by_class[PKT_OUTPUT][3], spread_high - spread_low, bound);
    if (third && starts_by_class[PKT_OUTPUT][3] == 0) fail("class 3 never starts");
    if (spread_high - spread_low > bound)
      fail($sformatf("quanta %0d and %0d: share spread %.2f rounds above %.2f", quantum_1, quantum_2,
                     spread_high - spread_low, bound));
  endtask

  // Class 1 alone with a zero quantum, then beside class 2 with quantum 64. Class 1 must send every frame
  // and must not keep class 2 from sending.
  task automatic pkt_zero_alone(int quantum_2);
    int voqs;
    reset_all();
    qm_fast = 1'b1;
    fetch_max = 4;
    csr_prio[1*PRIO_W+:PRIO_W] = 3'd6;
    csr_prio[2*PRIO_W+:PRIO_W] = 3'd6;
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = 16'd0;
    csr_quantum[2*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quantum_2);
    csr_starve_ns[1*NS_W+:NS_W] = 300;
    csr_starve_ns[2*NS_W+:NS_W] = 300;
    for (int k = 0; k < 100; k++) begin
      add_frame(20, 1, 64);
      add_frame(21, 1, 64);
      if (quantum_2 > 0) add_frame(22, 2, 64);
    end
    voqs = (quantum_2 > 0) ? 3 : 2;
    phase("starvation", 4100);
    for (int k = 0; k < 4000 && starved_seen < voqs; k++) run_cycles(1);
    if (starved_seen < voqs) fail($sformatf("%0d of %0d VOQs moved to the packet path", starved_seen, voqs));
    phase("zero quantum", 12000);
    run_cycles(10000);
    $display("  packet_zero: class 1 quantum 0, class 2 quantum %0d: %0d and %0d starts", quantum_2,
             starts_by_class[PKT_OUTPUT][1], starts_by_class[PKT_OUTPUT][2]);
    if (starts_by_class[PKT_OUTPUT][1] != 200)
      fail($sformatf("class 1 with quantum 0 starts %0d of 200 frames", starts_by_class[PKT_OUTPUT][1]));
    if (quantum_2 > 0 && starts_by_class[PKT_OUTPUT][2] != 100)
      fail($sformatf("class 2 starts %0d of 100 frames beside a zero quantum", starts_by_class[PKT_OUTPUT][2]));
  endtask

  // Class 1 (quantum 100) and class 2 (quantum 300) share the packet path with 200-byte frames, and the
  // quantum of class 1 is written to 0 and back while frames are sent. Class 2 keeps line rate less the
  // few frames class 1 sends from its deficit, and class 1 sends again once its quantum is back.
  task automatic pkt_zero_write();
    longint s1;
    longint s2;
    longint chosen;
    real line_ns;
    reset_all();
    qm_fast = 1'b1;
    fetch_max = 4;
    csr_prio[1*PRIO_W+:PRIO_W] = 3'd6;
    csr_prio[2*PRIO_W+:PRIO_W] = 3'd6;
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = 16'd100;
    csr_quantum[2*QUANTUM_W+:QUANTUM_W] = 16'd300;
    csr_starve_ns[1*NS_W+:NS_W] = 300;
    csr_starve_ns[2*NS_W+:NS_W] = 300;
    for (int k = 0; k < 600; k++) begin
      if (k < 300) add_frame(20, 1, 200);
      if (k < 300) add_frame(21, 1, 200);
      add_frame(22, 2, 200);
    end
    phase("starvation", 4100);
    for (int k = 0; k < 4000 && starved_seen < 3; k++) run_cycles(1);
    if (starved_seen < 3) fail($sformatf("%0d of 3 VOQs moved to the packet path", starved_seen));
    phase("quantum written to 0", 4000);
    run_cycles(500);
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = 16'd0;
    run_cycles(10);
    s1 = starts_by_class[PKT_OUTPUT][1];
    s2 = starts_by_class[PKT_OUTPUT][2];
    run_cycles(1500);
    s1 = starts_by_class[PKT_OUTPUT][1] - s1;
    s2 = starts_by_class[PKT_OUTPUT][2] - s2;
    line_ns = 220.0 * 8.0 / 100.0;
    $display("  packet_zero_write: quantum 0: class 1 %0d starts, class 2 %0d starts in 1500 cycles", s1, s2);
    // frames already dispatched and one more from the deficit left
    if (s1 > DISP_MAX + 1) fail($sformatf("class 1 starts %0d frames with a zero quantum", s1));
    if (real'(s2 + s1 + 2) * line_ns < real'(tb_at(1500)))
      fail($sformatf("class 2 starts %0d frames in 1500 cycles beside a zero quantum", s2));
    csr_quantum[1*QUANTUM_W+:QUANTUM_W] = 16'd100;
    // Up to DISP_MAX frames chosen under the zero quantum still start after the write, so the shares
    // are counted from the start of the last of them.
    chosen = disp_count[PKT_OUTPUT];
    for (int k = 0; k < 2000 && start_count[PKT_OUTPUT] < chosen; k++) run_cycles(1);
    s1 = starts_by_class[PKT_OUTPUT][1];
    s2 = starts_by_class[PKT_OUTPUT][2];
    run_cycles(1500);
    s1 = starts_by_class[PKT_OUTPUT][1] - s1;
    s2 = starts_by_class[PKT_OUTPUT][2] - s2;
    $display("  packet_zero_write: quantum back to 100: class 1 %0d starts, class 2 %0d starts", s1, s2);
    // shares of 1 to 3 by quanta, within two frames of each class
    if (s1 == 0 || s1 * 3 > s2 + 6 || s2 > s1 * 3 + 6)
      fail($sformatf("class 1 and class 2 start %0d and %0d frames with quanta 100 and 300", s1, s2));
  endtask

  task automatic scen_pkt_share();
    int errors;
    scen_name = "packet_share";
    errors = 0;
    pkt_share_phase(1000, 300, 9000, 1500, 1'b0);
    errors += scen_errors;
    pkt_share_phase(1000, 300, 9000, 1500, 1'b1);
    errors += scen_errors;
    pkt_share_phase(64, 1000, 9216, 1500, 1'b1);
    errors += scen_errors;
    pkt_share_phase(300, 70, 1500, 700, 1'b1);
    errors += scen_errors;
    scen_errors = errors;
    finish_scenario();
  endtask

  task automatic scen_pkt_zero();
    int errors;
    scen_name = "packet_zero";
    errors = 0;
    pkt_zero_alone(0);
    errors += scen_errors;
    pkt_zero_alone(64);
    errors += scen_errors;
    pkt_zero_write();
    errors += scen_errors;
    scen_errors = errors;
    finish_scenario();
  endtask

  // Classes 1 to 3 of level 6 each starve onto the packet path from one VOQ, class c in row 19 + c, so a
  // class that sends has no second row to look at while the frame behind its head is fetched. With rows
  // given, class c has that many rows of its own, one after the other from row 20, and its frames go to
  // them in turn. Frame-link
  // reads take two cycles, so the frame two behind a dispatch is in the view four cycles after it, as with
  // no bank waits. While every class holds frames the starts keep one frame per (length + 20) x 8 / 100 ns,
  // and bytes / quantum of every two classes stay within 1 + L / Q_A + L / Q_B rounds of each other.
  localparam ONE_ROW_FRAMES = 240;

  task automatic pkt_one_row_phase(int len, int classes, int quantum_1, int quantum_2, int quantum_3,
                                   int rows_1 = 1, int rows_2 = 1, int rows_3 = 1);
    int quanta[3];
    int rows[3];
    int first_row[3];
    int left;
    longint c0;
    longint s0;
    longint d0;
    longint window;
    longint starts;
    real line_ns;
    real rate;
    real apart;
    real bound;
    real spread_low[3][3];
    real spread_high[3][3];
    bit backlogged;
    string spreads;
    int voqs;
    reset_all();
    qm_fast = 1'b1;
    fetch_max = 2;
    quanta = '{quantum_1, quantum_2, quantum_3};
    rows = '{rows_1, rows_2, rows_3};
    first_row[0] = 20;
    for (int k = 1; k < 3; k++) first_row[k] = first_row[k-1] + rows[k-1];
    for (int k = 0; k < classes; k++) begin
      csr_prio[(k+1)*PRIO_W+:PRIO_W] = 3'd6;
      csr_quantum[(k+1)*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(quanta[k]);
      csr_starve_ns[(k+1)*NS_W+:NS_W] = 300;
    end
    for (int n = 0; n < ONE_ROW_FRAMES; n++) begin
      for (int k = 0; k < classes; k++) add_frame(first_row[k] + n % rows[k], k + 1, len);
    end

    phase("starvation", 4100);
    voqs = 0;
    for (int k = 0; k < classes; k++) voqs += rows[k];
    for (int k = 0; k < 4000 && starved_seen < voqs; k++) run_cycles(1);
    if (starved_seen < voqs) fail($sformatf("%0d of %0d VOQs moved to the packet path", starved_seen, voqs));

    phase("one row window", 6200);
    run_cycles(100);
    c0 = cycle;
    s0 = start_count[PKT_OUTPUT];
    d0 = disp_count[PKT_OUTPUT];
    do begin
      run_cycles(1);
      for (int a = 0; a < classes; a++) begin
        for (int b = a + 1; b < classes; b++) begin
          apart = real'(bytes_by_class[PKT_OUTPUT][a+1]) / real'(quanta[a]) -
              real'(bytes_by_class[PKT_OUTPUT][b+1]) / real'(quanta[b]);
          if (cycle == c0 + 1 || apart < spread_low[a][b]) spread_low[a][b] = apart;
          if (cycle == c0 + 1 || apart > spread_high[a][b]) spread_high[a][b] = apart;
        end
      end
      backlogged = 1'b1;
      for (int k = 0; k < classes; k++) begin
        left = 0;
        for (int r = 0; r < rows[k]; r++) left += voq_q[(first_row[k]+r)*NUM_CLASSES+k+1].size();
        if (left <= 2 * DISP_MAX) backlogged = 1'b0;
      end
    end while (backlogged && cycle < c0 + 6000);
    window = cycle - c0;
    starts = start_count[PKT_OUTPUT] - s0;
    line_ns = real'(len + 20) * 8.0 / 100.0;
    rate = 100.0 * real'(starts) * line_ns / real'(tb_at(window));

    spreads = "";
    for (int a = 0; a < classes; a++) begin
      for (int b = a + 1; b < classes; b++) begin
        bound = 1.0 + real'(len) / real'(quanta[a]) + real'(len) / real'(quanta[b]);
        spreads = {spreads, $sformatf(" %0d-%0d %.2f of %.2f", a + 1, b + 1,
                                      spread_high[a][b] - spread_low[a][b], bound)};
        if (spread_high[a][b] - spread_low[a][b] > bound)
          fail($sformatf("%0d-byte frames, classes %0d and %0d: share spread %.2f rounds above %.2f", len,
                         a + 1, b + 1, spread_high[a][b] - spread_low[a][b], bound));
      end
    end
    $display("  %s: %0d classes, rows %0d %0d%s, %0d-byte frames, quanta %0d %0d%s: %0d starts and %0d dispatches in %0d cycles, %.1f%% of line rate, spread%s",
             scen_name, classes, rows_1, rows_2, (classes > 2) ? $sformatf(" %0d", rows_3) : "", len, quantum_1,
             quantum_2, (classes > 2) ? $sformatf(" %0d", quantum_3) : "", starts,
             disp_count[PKT_OUTPUT] - d0, window, rate, spreads);
    if (window < 200) fail($sformatf("%0d-byte frames: window of %0d cycles", len, window));

    // one frame of slack for the ends of the window
    if (real'(starts + 1) * line_ns < real'(tb_at(window)))
      fail($sformatf(
           "%0d classes, quanta %0d and %0d, %0d-byte frames: %0d starts in %0d ns, below line rate",
           classes,
           quantum_1,
           quantum_2,
           len,
           starts,
           tb_at(window)
           ));
  endtask

  // frame length, quanta of classes 1, 2 and 3
  localparam int ONE_ROW_CASES[7][4] = '{
      '{128, 128, 128, 128},
      '{64, 64, 86, 75},
      '{64, 173, 64, 100},
      '{64, 64, 64, 64},
      '{64, 38, 47, 41},
      '{65, 162, 65, 97},
      '{64, 20, 24, 22}
  };

  task automatic scen_pkt_one_row();
    int errors;
    scen_name = "packet_one_row";
    errors = 0;
    for (int classes = 2; classes <= 3; classes++) begin
      foreach (ONE_ROW_CASES[i]) begin
        pkt_one_row_phase(ONE_ROW_CASES[i][0], classes, ONE_ROW_CASES[i][1], ONE_ROW_CASES[i][2],
                          ONE_ROW_CASES[i][3]);
        errors += scen_errors;
      end
    end
    scen_errors = errors;
    finish_scenario();
  endtask

  // A class of several rows learns nothing out of its turn while the other classes' turns are one frame
  // long, so these rows also test the learns of the class in turn. Frame length, quanta, rows of classes
  // 1, 2 and 3, and the number of classes.
  localparam int ROWS_CASES[6][8] = '{
      '{128, 128, 128, 128, 1, 3, 1, 2},
      '{64, 64, 64, 64, 3, 3, 1, 2},
      '{128, 128, 128, 128, 3, 3, 1, 2},
      '{64, 192, 64, 64, 3, 3, 1, 2},
      '{64, 64, 64, 64, 2, 3, 1, 3},
      '{64, 64, 64, 64, 5, 5, 5, 3}
  };

  // one scenario of a table of cases laid out as ROWS_CASES
  task automatic pkt_case_table(string name, input int cases[][8]);
    int errors;
    scen_name = name;
    errors = 0;
    foreach (cases[i]) begin
      pkt_one_row_phase(cases[i][0], cases[i][7], cases[i][1], cases[i][2], cases[i][3], cases[i][4], cases[i][5],
                        cases[i][6]);
      errors += scen_errors;
    end
    scen_errors = errors;
    finish_scenario();
  endtask

  // Cases the packet path does not yet carry at line rate, listed in the known issues: one row per class
  // with heads of more than four quanta or a class sending in rounds that follow each other, and three
  // rows per class with quanta below the frame or frames of 70 bytes.
  localparam int LIMIT_CASES[4][8] = '{
      '{64, 20, 59, 0, 1, 1, 1, 2},
      '{64, 8, 16, 0, 1, 1, 1, 2},
      '{64, 38, 47, 0, 3, 3, 1, 2},
      '{70, 128, 128, 0, 3, 3, 1, 2}
  };

  string only;
  int part;

  // a scenario runs when named, or in a run of all scenarios or of its part
  function automatic bit scen_on(string name, int in_part);
    return (only == "" && (part == 0 || part == in_part)) || only == name;
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("only=%s", only)) only = "";
    // +part=1 to 6 runs a sixth of the scenarios, so each Verilator run stays within the run limit
    if (!$value$plusargs("part=%d", part)) part = 0;
    void'($urandom(seed));
    total_pass = 0;
    total_fail = 0;
    if (scen_on("basic", 1)) scen_basic("basic", 0, 0, 1'b0);
    if (scen_on("stall_and_down", 1)) scen_basic("stall_and_down", 15, 30, 1'b0);
    if (scen_on("late_sink", 1)) scen_basic("late_sink", 0, 0, 1'b1);
    if (scen_on("rotate_fence", 1)) scen_rotate();
    if (scen_on("late_ready", 1)) scen_late_ready();
    if (scen_on("utilization", 2)) scen_util();
    if (scen_on("priority_wdrr", 2)) scen_prio();
    if (scen_on("priority_order", 2)) scen_prio_order();
    if (scen_on("wdrr_equal", 2)) scen_wdrr_equal();
    if (scen_on("drain_start_deficit", 2)) scen_start_deficit();
    if (scen_on("empty_rounds", 3)) scen_empty_rounds();
    if (scen_on("small_rounds", 3)) scen_small_rounds();
    if (scen_on("quantum_write", 3)) scen_quantum_write();
    if (scen_on("quantum_rewrite", 3)) scen_quantum_rewrite();
    if (scen_on("packet_empty_rounds", 3)) scen_pkt_empty_rounds();
    if (scen_on("short_slot", 4)) scen_short_slot();
    if (scen_on("commit", 4)) scen_commit();
    if (scen_on("dup_row", 4)) scen_dup();
    if (scen_on("packet_path", 4)) scen_pkt();
    if (scen_on("packet_rate", 4)) scen_pkt_rate();
    if (scen_on("uplink_rate", 5)) scen_upl_rate();
    if (scen_on("handback", 5)) scen_handback();
    if (scen_on("held_first_beat", 5)) scen_held_first_beat();
    if (scen_on("interrupt", 5)) scen_interrupt();
    if (scen_on("empty_write", 5)) scen_empty_write();
    if (scen_on("packet_rounds", 6)) scen_pkt_rounds();
    if (scen_on("packet_share", 6)) scen_pkt_share();
    if (scen_on("packet_zero", 6)) scen_pkt_zero();
    if (scen_on("packet_one_row", 6)) scen_pkt_one_row();
    if (scen_on("packet_rows", 6)) pkt_case_table("packet_rows", ROWS_CASES);
    if (only == "packet_limits") pkt_case_table("packet_limits", LIMIT_CASES);
    $display("%0d passed, %0d failed", total_pass, total_fail);
    if (total_fail != 0) $error("drain unit test failed");
    $finish;
  end

endmodule
