// VOQ table driven by a legal drain and ingress on two VOQs, with two tracked frames of one.
module htm_formal_qm_order (
    clk,
    rst_n,
    env_enq_start,
    env_enq_pick,
    env_enq_cell,
    env_disp_start,
    env_disp_pick,
    env_rst_start,
    env_rst_pick,
    env_retire,
    env_retire_pick,
    owner_map,
    track_pick,
    track_a_cell,
    track_b_cell
);

  parameter NUM_PORTS = 2;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 4;

  `include "htm_defs.vh"

  localparam P = NUM_PORTS;
  localparam O = NUM_OUTPUTS;
  localparam USED_W = 1;
  localparam NUM_USED = 2;  // VOQ 0 and the VOQ of row 1, class 1
  localparam [VOQ_W-1:0] VOQ_SECOND = NUM_CLASSES + 1;
  localparam FRESH_W = INDEX_W + 1;
  localparam OUT_DEPTH = 2;  // frames of a VOQ dispatched and not yet retired or restored
  localparam OCNT_W = 2;
  localparam QCNT_W = CELL_W + 1;
  localparam [OCNT_W-1:0] OUT_FULL = OUT_DEPTH;

  // tracked frame states
  localparam [1:0] TRK_NONE = 2'd0;
  localparam [1:0] TRK_QUEUED = 2'd1;
  localparam [1:0] TRK_OUT = 2'd2;
  localparam [1:0] TRK_DONE = 2'd3;

  input wire clk;
  // The checks are gated by the reset level in a clocked block.
  /* verilator lint_off SYNCASYNCNET */
  input wire rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input wire [P-1:0] env_enq_start;
  input wire [P*USED_W-1:0] env_enq_pick;
  input wire [P*CELL_W-1:0] env_enq_cell;  // bank, and index when one already used
  input wire [O-1:0] env_disp_start;
  input wire [O*USED_W-1:0] env_disp_pick;
  input wire env_rst_start;
  input wire [USED_W-1:0] env_rst_pick;
  input wire env_retire;
  input wire [USED_W-1:0] env_retire_pick;
  input wire [NUM_USED*OUT_W-1:0] owner_map;  // output serving each used VOQ, constant
  input wire [USED_W-1:0] track_pick;  // the tracked VOQ, constant
  input wire [CELL_W-1:0] track_a_cell;  // first cells of the tracked frames, constant
  input wire [CELL_W-1:0] track_b_cell;

  // USED VOQS
  function [VOQ_W-1:0] voq_of;
    input [USED_W-1:0] used;
    begin
      voq_of = used[0] ? VOQ_SECOND : {VOQ_W{1'b0}};
    end
  endfunction

  // The other descriptor fields follow from the first cell, so that a field
  // taken from the wrong frame shows as a mismatch.
  function [DESC_W-1:0] desc_of;
    input [CELL_W-1:0] first;
    begin
      desc_of = {DESC_W{1'b0}};
      desc_of[DESC_FIRST_LSB+:CELL_W] = first;
      desc_of[DESC_SECOND_LSB+:CELL_W] = ~first;
      desc_of[DESC_LEN_LSB+:LEN_W] = {{(LEN_W - CELL_W - 6) {1'b0}}, first, 6'b100000};
      desc_of[DESC_PORT_LSB+:PORT_W] = first[PORT_W-1:0];
    end
  endfunction

  // DESIGN
  wire [P-1:0] ing_qm_enq_valid;
  wire [P*VOQ_W-1:0] ing_qm_enq_voq;
  wire [P*DESC_W-1:0] ing_qm_enq_desc;
  wire [P-1:0] qm_ing_enq_ready;
  wire [O-1:0] drn_qm_disp_valid;
  wire [O*VOQ_W-1:0] drn_qm_disp_voq;
  wire [O-1:0] qm_drn_disp_ready;
  wire [O*DESC_W-1:0] qm_drn_disp_desc;
  wire [O*ROW_W-1:0] drn_qm_view_row;
  wire [O*NUM_CLASSES-1:0] qm_drn_view_head_valid;
  wire [O*NUM_CLASSES*LEN_W-1:0] qm_drn_view_head_len;
  wire [O*NUM_CLASSES-1:0] qm_drn_view_next_valid;
  wire [O*NUM_CLASSES*LEN_W-1:0] qm_drn_view_next_len;
  wire [NUM_VOQS-1:0] qm_nonempty;
  wire drn_qm_rst_valid;
  wire [VOQ_W-1:0] drn_qm_rst_voq;
  wire [DESC_W-1:0] drn_qm_rst_desc;
  wire qm_drn_rst_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  // scan and walker hand-off are not checked here
  htm_qm_table #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_table (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .timebase_ns           ({TIME_W{1'b0}}),
      .ing_qm_enq_valid      (ing_qm_enq_valid),
      .ing_qm_enq_voq        (ing_qm_enq_voq),
      .ing_qm_enq_desc       (ing_qm_enq_desc),
      .qm_ing_enq_ready      (qm_ing_enq_ready),
      .drn_qm_disp_valid     (drn_qm_disp_valid),
      .drn_qm_disp_voq       (drn_qm_disp_voq),
      .drn_qm_disp_seq       ({(O * SEQ_W) {1'b0}}),
      .qm_drn_disp_ready     (qm_drn_disp_ready),
      .qm_drn_disp_desc      (qm_drn_disp_desc),
      .drn_qm_view_row       (drn_qm_view_row),
      .qm_drn_view_head_valid(qm_drn_view_head_valid),
      .qm_drn_view_head_len  (qm_drn_view_head_len),
      .qm_drn_view_head_ready(),
      .qm_drn_view_next_valid(qm_drn_view_next_valid),
      .qm_drn_view_next_len  (qm_drn_view_next_len),
      .qm_nonempty           (qm_nonempty),
      .drn_qm_scan_voq       ({VOQ_W{1'b0}}),
      .qm_drn_scan_stamp     (),
      .drn_qm_rst_valid      (drn_qm_rst_valid),
      .drn_qm_rst_voq        (drn_qm_rst_voq),
      .drn_qm_rst_desc       (drn_qm_rst_desc),
      .qm_drn_rst_ready      (qm_drn_rst_ready),
      .tbl_walk_valid        (),
      .tbl_walk_desc         (),
      .tbl_walk_voq          (),
      .tbl_walk_seq          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // MODEL STATE
  reg [NUM_CELLS-1:0] cell_used_q;  // first cell of a frame that is queued, waiting or out
  reg [FRESH_W-1:0] fresh_q[0:NUM_BANKS-1];  // indices of the bank used so far
  reg [QCNT_W-1:0] queued_q[0:NUM_USED-1];  // frames in the VOQ
  reg [OCNT_W-1:0] out_q[0:NUM_USED-1];  // frames of the VOQ dispatched, newest on top
  reg [CELL_W-1:0] out_first_q[0:NUM_USED-1][0:OUT_DEPTH-1];

  reg [P-1:0] enq_valid_q;
  reg [P*USED_W-1:0] enq_used_q;
  reg [P*CELL_W-1:0] enq_first_q;
  reg [O-1:0] disp_valid_q;
  reg [O*USED_W-1:0] disp_used_q;
  reg rst_valid_q;
  reg [USED_W-1:0] rst_used_q;
  reg [CELL_W-1:0] rst_first_q;

  // A request is offered in the cycle it starts and held until it transfers.
  reg [P-1:0] enq_start;
  reg [P*CELL_W-1:0] env_first;
  reg [O-1:0] disp_start;
  reg rst_start;
  wire out_top;
  wire [P-1:0] enq_valid = enq_valid_q | enq_start;
  wire [O-1:0] disp_valid = disp_valid_q | disp_start;
  wire rst_valid = rst_valid_q || rst_start;
  wire [P*USED_W-1:0] enq_used;
  wire [P*CELL_W-1:0] enq_first;
  wire [O*USED_W-1:0] disp_used;
  wire [USED_W-1:0] rst_used = rst_valid_q ? rst_used_q : env_rst_pick;
  wire [CELL_W-1:0] rst_first = rst_valid_q ? rst_first_q : out_first_q[env_rst_pick][out_top];
  wire [P-1:0] enq_fire = enq_valid & qm_ing_enq_ready;
  wire [O-1:0] disp_fire = disp_valid & qm_drn_disp_ready;
  wire rst_fire = rst_valid && qm_drn_rst_ready;

  genvar g;
  generate
    for (g = 0; g < P; g = g + 1) begin : g_enq_port
      assign enq_used[g*USED_W+:USED_W] = enq_valid_q[g] ? enq_used_q[g*USED_W+:USED_W] :
          env_enq_pick[g*USED_W+:USED_W];
      assign enq_first[g*CELL_W+:CELL_W] = enq_valid_q[g] ? enq_first_q[g*CELL_W+:CELL_W] :
          env_first[g*CELL_W+:CELL_W];
      assign ing_qm_enq_valid[g] = enq_valid[g];
      assign ing_qm_enq_voq[g*VOQ_W+:VOQ_W] = voq_of(enq_used[g*USED_W+:USED_W]);
      assign ing_qm_enq_desc[g*DESC_W+:DESC_W] = desc_of(enq_first[g*CELL_W+:CELL_W]);
    end
    for (g = 0; g < O; g = g + 1) begin : g_disp_port
      assign disp_used[g*USED_W+:USED_W] = disp_valid_q[g] ? disp_used_q[g*USED_W+:USED_W] :
          env_disp_pick[g*USED_W+:USED_W];
      assign drn_qm_disp_valid[g] = disp_valid[g];
      assign drn_qm_disp_voq[g*VOQ_W+:VOQ_W] = voq_of(disp_used[g*USED_W+:USED_W]);
    end
  endgenerate

  assign drn_qm_rst_valid = rst_valid;
  assign drn_qm_rst_voq   = voq_of(rst_used);
  assign drn_qm_rst_desc  = desc_of(rst_first);

  // FIRST CELLS
  // The table only compares first cells and uses them as link addresses, so a
  // renaming of the indices within a bank maps every trace onto another. The
  // harness therefore hands out the indices of each bank in order: a new frame
  // takes an index already used in its bank, or the next unused one.
  reg [FRESH_W-1:0] fresh[0:NUM_BANKS-1];
  reg [NUM_CELLS-1:0] claim;
  reg [BANK_W-1:0] env_bank;
  reg [INDEX_W-1:0] env_index;
  integer i;
  integer k;

  always @* begin
    claim = cell_used_q;
    for (k = 0; k < NUM_BANKS; k = k + 1) begin
      fresh[k] = fresh_q[k];
    end
    for (i = 0; i < P; i = i + 1) begin
      env_bank  = env_enq_cell[i*CELL_W+INDEX_W+:BANK_W];
      env_index = env_enq_cell[i*CELL_W+:INDEX_W];
      if ({1'b0, env_index} >= fresh[env_bank]) begin
        env_index = fresh[env_bank][INDEX_W-1:0];
      end
      env_first[i*CELL_W+:CELL_W] = {env_bank, env_index};
      enq_start[i] = !enq_valid_q[i] && env_enq_start[i] && !claim[{env_bank, env_index}];
      if (enq_start[i]) begin
        claim[{env_bank, env_index}] = 1'b1;
        if ({1'b0, env_index} == fresh[env_bank]) begin
          fresh[env_bank] = fresh[env_bank] + 1'b1;
        end
      end
    end
  end

  // DRAIN RULES
  // A VOQ is dispatched only by its owner, only while it holds a frame and has
  // room for one more dispatched frame, and never while a restore or a retire
  // of it is under way. Restores take the newest dispatched frame first and
  // retires the oldest.
  reg retire_go;
  reg [NUM_USED-1:0] disp_busy;  // a dispatch of the VOQ waits or starts

  always @* begin
    disp_busy = {NUM_USED{1'b0}};
    for (i = 0; i < O; i = i + 1) begin
      if (disp_valid_q[i]) begin
        disp_busy[disp_used_q[i*USED_W+:USED_W]] = 1'b1;
      end
    end

    rst_start = !rst_valid_q && env_rst_start && (out_q[env_rst_pick] != {OCNT_W{1'b0}}) &&
        !disp_busy[env_rst_pick];

    for (i = 0; i < O; i = i + 1) begin
      disp_start[i] = !disp_valid_q[i] && env_disp_start[i] &&
          (owner_map[env_disp_pick[i*USED_W+:USED_W]*OUT_W+:OUT_W] == i[OUT_W-1:0]) &&
          (queued_q[env_disp_pick[i*USED_W+:USED_W]] != {QCNT_W{1'b0}}) &&
          (out_q[env_disp_pick[i*USED_W+:USED_W]] != OUT_FULL) &&
          !(rst_valid_q && (rst_used_q == env_disp_pick[i*USED_W+:USED_W])) &&
          !(rst_start && (env_rst_pick == env_disp_pick[i*USED_W+:USED_W]));
      if (disp_start[i]) begin
        disp_busy[env_disp_pick[i*USED_W+:USED_W]] = 1'b1;
      end
    end

    retire_go = env_retire && (out_q[env_retire_pick] != {OCNT_W{1'b0}}) &&
        !disp_busy[env_retire_pick] && !(rst_valid_q && (rst_used_q == env_retire_pick)) &&
        !(rst_start && (env_rst_pick == env_retire_pick));
  end

  // TRACKED FRAMES
  // A is the frame of the tracked VOQ with first cell track_a_cell, B a later
  // frame of that VOQ with first cell track_b_cell. pos is the number of
  // frames ahead in the VOQ, idx the place among its dispatched frames.
  reg [1:0] a_state_q;
  reg [1:0] b_state_q;
  reg [QCNT_W-1:0] a_pos_q;
  reg [QCNT_W-1:0] b_pos_q;
  reg [OCNT_W-1:0] a_idx_q;
  reg [OCNT_W-1:0] b_idx_q;
  wire [DESC_W-1:0] a_desc = desc_of(track_a_cell);
  wire [DESC_W-1:0] b_desc = desc_of(track_b_cell);

  // what happens to the tracked VOQ this cycle
  reg v_disp;
  reg [DESC_W-1:0] v_disp_desc;
  reg v_rst;
  reg v_retire;
  reg [QCNT_W-1:0] v_count_mid;  // after the dequeue and the restore
  always @* begin
    v_disp = 1'b0;
    v_disp_desc = {DESC_W{1'b0}};
    for (i = 0; i < O; i = i + 1) begin
      if (disp_fire[i] && (disp_used[i*USED_W+:USED_W] == track_pick)) begin
        v_disp = 1'b1;
        v_disp_desc = qm_drn_disp_desc[i*DESC_W+:DESC_W];
      end
    end
    v_rst = rst_fire && (rst_used == track_pick);
    v_retire = retire_go && (env_retire_pick == track_pick);
    v_count_mid = queued_q[track_pick] - {{(QCNT_W - 1) {1'b0}}, v_disp} +
        {{(QCNT_W - 1) {1'b0}}, v_rst};
  end

  // MODEL UPDATE
  reg [QCNT_W-1:0] queued_d[0:NUM_USED-1];
  reg [OCNT_W-1:0] out_d[0:NUM_USED-1];
  reg [CELL_W-1:0] out_first_d[0:NUM_USED-1][0:OUT_DEPTH-1];
  reg [NUM_CELLS-1:0] used_d;
  reg [USED_W-1:0] w;

  always @* begin
    w = {USED_W{1'b0}};
    used_d = claim;
    for (k = 0; k < NUM_USED; k = k + 1) begin
      queued_d[k] = queued_q[k];
      out_d[k] = out_q[k];
      for (i = 0; i < OUT_DEPTH; i = i + 1) begin
        out_first_d[k][i] = out_first_q[k][i];
      end
    end

    // retire: the oldest dispatched frame leaves
    if (retire_go) begin
      w = env_retire_pick;
      used_d[out_first_q[w][0]] = 1'b0;
      out_first_d[w][0] = out_first_q[w][1];
      out_d[w] = out_q[w] - 1'b1;
    end

    // dispatch: the returned first cell goes on top
    for (i = 0; i < O; i = i + 1) begin
      if (disp_fire[i]) begin
        w = disp_used[i*USED_W+:USED_W];
        queued_d[w] = queued_d[w] - 1'b1;
        out_first_d[w][out_q[w][0]] = qm_drn_disp_desc[i*DESC_W+DESC_FIRST_LSB+:CELL_W];
        out_d[w] = out_q[w] + 1'b1;
      end
    end

    // restore: the top frame goes back in front
    if (rst_fire) begin
      queued_d[rst_used] = queued_d[rst_used] + 1'b1;
      out_d[rst_used] = out_q[rst_used] - 1'b1;
    end

    for (i = 0; i < P; i = i + 1) begin
      if (enq_fire[i]) begin
        queued_d[enq_used[i*USED_W+:USED_W]] = queued_d[enq_used[i*USED_W+:USED_W]] + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_used_q  <= {NUM_CELLS{1'b0}};
      enq_valid_q  <= {P{1'b0}};
      disp_valid_q <= {O{1'b0}};
      rst_valid_q  <= 1'b0;
      for (k = 0; k < NUM_BANKS; k = k + 1) begin
        fresh_q[k] <= {FRESH_W{1'b0}};
      end
      for (k = 0; k < NUM_USED; k = k + 1) begin
        queued_q[k] <= {QCNT_W{1'b0}};
        out_q[k]    <= {OCNT_W{1'b0}};
      end
    end else begin
      cell_used_q  <= used_d;
      enq_valid_q  <= enq_valid & ~enq_fire;
      disp_valid_q <= disp_valid & ~disp_fire;
      rst_valid_q  <= rst_valid && !rst_fire;
      for (k = 0; k < NUM_BANKS; k = k + 1) begin
        fresh_q[k] <= fresh[k];
      end
      for (k = 0; k < NUM_USED; k = k + 1) begin
        queued_q[k] <= queued_d[k];
        out_q[k]    <= out_d[k];
      end
    end
  end

  // the newest dispatched frame of the VOQ picked for a restore
  assign out_top = (out_q[env_rst_pick] == OUT_FULL);

  always @(posedge clk) begin
    for (k = 0; k < NUM_USED; k = k + 1) begin
      for (i = 0; i < OUT_DEPTH; i = i + 1) begin
        out_first_q[k][i] <= out_first_d[k][i];
      end
    end
    for (i = 0; i < P; i = i + 1) begin
      if (enq_start[i]) begin
        enq_used_q[i*USED_W+:USED_W]  <= env_enq_pick[i*USED_W+:USED_W];
        enq_first_q[i*CELL_W+:CELL_W] <= env_first[i*CELL_W+:CELL_W];
      end
    end
    for (i = 0; i < O; i = i + 1) begin
      if (disp_start[i]) begin
        disp_used_q[i*USED_W+:USED_W] <= env_disp_pick[i*USED_W+:USED_W];
      end
    end
    if (rst_start) begin
      rst_used_q  <= env_rst_pick;
      rst_first_q <= rst_first;
    end
  end

  // TRACKING
  reg a_enq;
  reg b_enq;

  always @* begin
    a_enq = 1'b0;
    b_enq = 1'b0;
    for (i = 0; i < P; i = i + 1) begin
      if (enq_fire[i] && (enq_used[i*USED_W+:USED_W] == track_pick)) begin
        if ((a_state_q == TRK_NONE) && (enq_first[i*CELL_W+:CELL_W] == track_a_cell)) begin
          a_enq = 1'b1;
        end
        if ((a_state_q != TRK_NONE) && (b_state_q == TRK_NONE) &&
            (enq_first[i*CELL_W+:CELL_W] == track_b_cell)) begin
          b_enq = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_state_q <= TRK_NONE;
      b_state_q <= TRK_NONE;
      a_pos_q   <= {QCNT_W{1'b0}};
      b_pos_q   <= {QCNT_W{1'b0}};
      a_idx_q   <= {OCNT_W{1'b0}};
      b_idx_q   <= {OCNT_W{1'b0}};
    end else begin
      // frame A
      if (a_state_q == TRK_QUEUED) begin
        if (v_disp && (a_pos_q == {QCNT_W{1'b0}})) begin
          a_state_q <= TRK_OUT;
          a_idx_q   <= out_q[track_pick];
        end else begin
          a_pos_q <= a_pos_q - {{(QCNT_W - 1) {1'b0}}, v_disp} + {{(QCNT_W - 1) {1'b0}}, v_rst};
        end
      end else if (a_state_q == TRK_OUT) begin
        if (v_rst && (a_idx_q == out_q[track_pick] - 1'b1)) begin
          a_state_q <= TRK_QUEUED;
          a_pos_q   <= {QCNT_W{1'b0}};
        end else if (v_retire) begin
          if (a_idx_q == {OCNT_W{1'b0}}) begin
            a_state_q <= TRK_DONE;
          end else begin
            a_idx_q <= a_idx_q - 1'b1;
          end
        end
      end else if (a_enq) begin
        a_state_q <= TRK_QUEUED;
        a_pos_q   <= v_count_mid;
      end

      // frame B
      if (b_state_q == TRK_QUEUED) begin
        if (v_disp && (b_pos_q == {QCNT_W{1'b0}})) begin
          b_state_q <= TRK_OUT;
          b_idx_q   <= out_q[track_pick];
        end else begin
          b_pos_q <= b_pos_q - {{(QCNT_W - 1) {1'b0}}, v_disp} + {{(QCNT_W - 1) {1'b0}}, v_rst};
        end
      end else if (b_state_q == TRK_OUT) begin
        if (v_rst && (b_idx_q == out_q[track_pick] - 1'b1)) begin
          b_state_q <= TRK_QUEUED;
          b_pos_q   <= {QCNT_W{1'b0}};
        end else if (v_retire) begin
          if (b_idx_q == {OCNT_W{1'b0}}) begin
            b_state_q <= TRK_DONE;
          end else begin
            b_idx_q <= b_idx_q - 1'b1;
          end
        end
      end else if (b_enq) begin
        b_state_q <= TRK_QUEUED;
        b_pos_q   <= v_count_mid;
      end
    end
  end


  // VIEWS
  // Output 0 views the row of the tracked VOQ and the others row 0. A view
  // shows the table as it was one cycle before, so it is compared with the
  // model of that cycle.
  wire [VOQ_W-1:0] track_voq = voq_of(track_pick);
  wire [CLASS_W-1:0] track_class = track_voq[CLASS_W-1:0];
  wire view_head_valid = qm_drn_view_head_valid[track_class];
  wire [LEN_W-1:0] view_head_len = qm_drn_view_head_len[track_class*LEN_W+:LEN_W];
  wire view_next_valid = qm_drn_view_next_valid[track_class];
  wire [LEN_W-1:0] view_next_len = qm_drn_view_next_len[track_class*LEN_W+:LEN_W];
  reg view_a_head_q;  // A was at the head in the cycle before
  reg view_a_next_q;  // A stood behind the head
  reg view_b_head_q;
  reg view_b_next_q;
  reg view_a_shift_q;  // A stood behind a head that was dispatched
  reg view_b_shift_q;

  assign drn_qm_view_row = {{((O - 1) * ROW_W) {1'b0}}, track_voq[VOQ_W-1:CLASS_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_a_head_q <= 1'b0;
      view_a_next_q <= 1'b0;
      view_b_head_q <= 1'b0;
      view_b_next_q <= 1'b0;
      view_a_shift_q <= 1'b0;
      view_b_shift_q <= 1'b0;
    end else begin
      view_a_head_q <= (a_state_q == TRK_QUEUED) && (a_pos_q == {QCNT_W{1'b0}});
      view_a_next_q <= (a_state_q == TRK_QUEUED) && (a_pos_q == {{(QCNT_W - 1) {1'b0}}, 1'b1});
      view_b_head_q <= (b_state_q == TRK_QUEUED) && (b_pos_q == {QCNT_W{1'b0}});
      view_b_next_q <= (b_state_q == TRK_QUEUED) && (b_pos_q == {{(QCNT_W - 1) {1'b0}}, 1'b1});
      view_a_shift_q <= v_disp && (a_state_q == TRK_QUEUED) && (a_pos_q == {{(QCNT_W - 1) {1'b0}}, 1'b1});
      view_b_shift_q <= v_disp && (b_state_q == TRK_QUEUED) && (b_pos_q == {{(QCNT_W - 1) {1'b0}}, 1'b1});
    end
  end

  // NONEMPTY
  reg [NUM_VOQS-1:0] model_nonempty;
  reg [NUM_VOQS-1:0] nonempty_model_q;
  reg nonempty_known_q;

  always @* begin
    model_nonempty = {NUM_VOQS{1'b0}};
    for (k = 0; k < NUM_USED; k = k + 1) begin
      model_nonempty[voq_of(k[USED_W-1:0])] = (queued_q[k] != {QCNT_W{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_model_q <= {NUM_VOQS{1'b0}};
      nonempty_known_q <= 1'b0;
    end else begin
      nonempty_known_q <= 1'b1;
      nonempty_model_q <= model_nonempty;
    end
  end

`ifdef FORMAL
  // FORMAL RESET AND CONSTANTS
  reg formal_started = 1'b0;
  reg [NUM_USED*OUT_W-1:0] formal_owner_q;
  reg [USED_W-1:0] formal_pick_q;
  reg [CELL_W-1:0] formal_a_q;
  reg [CELL_W-1:0] formal_b_q;

  always @(posedge clk) begin
    formal_started <= 1'b1;
    formal_owner_q <= owner_map;
    formal_pick_q  <= track_pick;
    formal_a_q     <= track_a_cell;
    formal_b_q     <= track_b_cell;
  end

  always @* begin
    if (!formal_started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (owner_map == formal_owner_q);
      assume (track_pick == formal_pick_q);
      assume (track_a_cell == formal_a_q);
      assume (track_b_cell == formal_b_q);
    end
  end

  // CHECKS
  // The checks look at the current cycle, not at the clock edge, so that a
  // fault shows in the step it happens and the proof needs one step less. The
  // concurrent checker holds the same properties for the simulators.
  integer c;

  always @* begin
    if (rst_n) begin
      if (v_disp) begin
        // the head of the tracked VOQ leaves whole and in order
        if ((a_state_q == TRK_QUEUED) && (a_pos_q == {QCNT_W{1'b0}})) begin
          assert (v_disp_desc == a_desc);
        end
        if ((b_state_q == TRK_QUEUED) && (b_pos_q == {QCNT_W{1'b0}})) begin
          assert (v_disp_desc == b_desc);
        end
        // a frame that is not at the head does not leave, and a dispatched one not twice
        if (((a_state_q == TRK_QUEUED) && (a_pos_q != {QCNT_W{1'b0}})) || (a_state_q == TRK_OUT)) begin
          assert (v_disp_desc[DESC_FIRST_LSB+:CELL_W] != track_a_cell);
        end
        if (((b_state_q == TRK_QUEUED) && (b_pos_q != {QCNT_W{1'b0}})) || (b_state_q == TRK_OUT)) begin
          assert (v_disp_desc[DESC_FIRST_LSB+:CELL_W] != track_b_cell);
        end
        // B never leaves while A waits in the VOQ
        if ((a_state_q == TRK_QUEUED) && (b_state_q == TRK_QUEUED)) begin
          assert (v_disp_desc[DESC_FIRST_LSB+:CELL_W] != track_b_cell);
        end
      end
      // every dispatched frame was queued
      for (c = 0; c < O; c = c + 1) begin
        if (disp_fire[c]) begin
          assert (cell_used_q[qm_drn_disp_desc[c*DESC_W+DESC_FIRST_LSB+:CELL_W]]);
        end
      end
      // the view shows the tracked frames in their slots
      if (view_a_head_q) begin
        assert (view_head_valid && (view_head_len == a_desc[DESC_LEN_LSB+:LEN_W]));
      end
      if (view_b_head_q) begin
        assert (view_head_valid && (view_head_len == b_desc[DESC_LEN_LSB+:LEN_W]));
      end
      if (view_a_next_q && view_next_valid) begin
        assert (view_next_len == a_desc[DESC_LEN_LSB+:LEN_W]);
      end
      if (view_b_next_q && view_next_valid) begin
        assert (view_next_len == b_desc[DESC_LEN_LSB+:LEN_W]);
      end
      // the frame behind a dispatched head is shown in the next cycle, which the drain relies on
      if (view_a_shift_q) begin
        assert (view_next_valid && (view_next_len == a_desc[DESC_LEN_LSB+:LEN_W]));
      end
      if (view_b_shift_q) begin
        assert (view_next_valid && (view_next_len == b_desc[DESC_LEN_LSB+:LEN_W]));
      end
      // no VOQ loses its frames or shows frames it does not have
      if (nonempty_known_q) begin
        assert (qm_nonempty == nonempty_model_q);
      end
    end
  end
`endif

endmodule
