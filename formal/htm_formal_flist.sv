// Cell logs, spare pairs, push lanes and free lists of htm_ing with a legal allocator, frame ends and output frees.
module htm_formal_flist (
    clk,
    rst_n,
    env_store,
    env_own,
    env_hi,
    env_end,
    env_good,
    env_class,
    env_busy,
    env_idle,
    env_lossy,
    env_shallow,
    env_low,
    env_hold,
    env_above,
    env_free_start,
    env_free_cell
);

  parameter NUM_PORTS = 2;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 4;
  parameter LINE_DEPTH = 4;
  // read by the formal checks and the bound checker
  /* verilator lint_off UNUSEDPARAM */
  parameter PUSH_BOUND = 3;  // cycles a returning cell may wait with no push at all
  parameter AVAIL_BOUND = 4;  // cycles a bank with free cells may offer none
  /* verilator lint_on UNUSEDPARAM */

  `include "htm_defs.vh"

  localparam P = NUM_PORTS;
  localparam O = NUM_OUTPUTS;
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_FREE = 3'd0;  // on a free list
  localparam [ST_W-1:0] ST_CUR = 3'd1;  // stored by the frame in progress of its port
  localparam [ST_W-1:0] ST_DIS = 3'd2;  // in the log of its port, frame discarded
  localparam [ST_W-1:0] ST_OUT = 3'd3;  // enqueued, held by the outputs
  localparam [ST_W-1:0] ST_RDQ = 3'd4;  // offered on an output free port
  localparam [ST_W-1:0] ST_RET = 3'd5;  // taken by the return path, not yet on a free list
  localparam [CNT_W-1:0] CELLS_ALL = NUM_CELLS[CNT_W-1:0];
  localparam AGE_W = 3;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] LINE_AGE = LINE_DEPTH;  // write to exit
  // A frame still open this many cycles after its first store is discarded,
  // so its outcome reaches the log before its first cell leaves.
  localparam [AGE_W-1:0] FRAME_AGE_LAST = LINE_DEPTH - 3;

  input wire clk;
  // The checks are gated by the reset level in a clocked block.
  /* verilator lint_off SYNCASYNCNET */
  input wire rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input wire [P-1:0] env_store;
  input wire [P-1:0] env_own;  // take the owned pair when it is not closed
  input wire [P-1:0] env_hi;  // bank of the pair
  input wire [P-1:0] env_end;
  input wire [P-1:0] env_good;
  input wire [P*CLASS_W-1:0] env_class;
  input wire [P-1:0] env_busy;
  input wire [P-1:0] env_idle;
  input wire [P-1:0] env_lossy;
  input wire [P-1:0] env_shallow;
  input wire [NUM_PAIRS-1:0] env_low;
  input wire [NUM_BANKS-1:0] env_hold;
  input wire [NUM_BANKS-1:0] env_above;
  input wire [O-1:0] env_free_start;
  input wire [O*CELL_W-1:0] env_free_cell;

  // DESIGN
  wire [O-1:0] rd_free_valid;
  wire [O*CELL_W-1:0] rd_free_cell;
  wire [O*PORT_W-1:0] rd_free_port;
  wire [O*CLASS_W-1:0] rd_free_class;
  wire [O-1:0] ing_rd_free_ready;
  wire [P-1:0] log_ret_valid;
  wire [P*CELL_W-1:0] log_ret_cell;
  wire [P*CLASS_W-1:0] log_ret_class;
  wire [P*NUM_BANKS-1:0] log_ret_bank;
  // read by the checks only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CNT_W-1:0] ing_free_count;
  wire [REF_LANES-1:0] ing_adm_ref_valid;
  wire [REF_LANES*PORT_W-1:0] ing_adm_ref_port;
  wire [REF_LANES*CLASS_W-1:0] ing_adm_ref_class;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_BANKS-1:0] free_bank_pop;
  wire [NUM_BANKS-1:0] free_bank_avail;
  wire [NUM_BANKS*INDEX_W-1:0] free_bank_head;
  wire [2*NUM_BANKS-1:0] free_bank_push;
  wire [2*NUM_BANKS*INDEX_W-1:0] free_bank_push_index;
  wire [P-1:0] spare_closed;
  wire [P*NUM_PAIRS-1:0] spare_borrow_oh;
  wire [P*PAIR_W-1:0] spare_borrow_pair;

  /* verilator lint_off PINCONNECTEMPTY */
  // balance status, floor flags, passes and RAM activity are not checked here
  htm_ing_free #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_free (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rd_free_valid       (rd_free_valid),
      .rd_free_cell        (rd_free_cell),
      .rd_free_port        (rd_free_port),
      .rd_free_class       (rd_free_class),
      .ing_rd_free_ready   (ing_rd_free_ready),
      .log_ret_valid       (log_ret_valid),
      .log_ret_cell        (log_ret_cell),
      .log_ret_class       (log_ret_class),
      .log_ret_bank        (log_ret_bank),
      .free_lossy_floor    ({THR_W{1'b0}}),
      .ing_adm_ref_valid   (ing_adm_ref_valid),
      .ing_adm_ref_port    (ing_adm_ref_port),
      .ing_adm_ref_class   (ing_adm_ref_class),
      .free_bank_pop       (free_bank_pop),
      .free_bank_avail     (free_bank_avail),
      .free_bank_head      (free_bank_head),
      .free_pair_low       (),
      .free_pair_pref_hi   (),
      .free_bank_above     (),
      .free_bank_push      (free_bank_push),
      .free_bank_push_index(free_bank_push_index),
      .free_ram_wr         (),
      .free_ram_rd         (),
      .free_ram_count      (),
      .ing_free_count      (ing_free_count)
  );

  // The predictions, holds, floor flags and low marks are free, so every
  // match the spare-pair logic can make is tried.
  htm_ing_spare #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_spare (
      .clk               (clk),
      .rst_n             (rst_n),
      .spare_pred_busy   (env_busy),
      .spare_pred_idle   (env_idle),
      .spare_pred_lossy  (env_lossy),
      .spare_pred_shallow(env_shallow),
      .spare_bank_avail  (free_bank_avail),
      .spare_bank_hold   (env_hold),
      .spare_bank_above  (env_above),
      .spare_pair_low    (env_low),
      .spare_closed      (spare_closed),
      .spare_passed      (),
      .spare_borrow_oh   (spare_borrow_oh),
      .spare_borrow_pair (spare_borrow_pair)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // PORTS
  // Port p owns pair p + 1 + t in decision cycle t, as in the ingress, and
  // takes either its owned pair, when it is not lent or passed over, or the
  // pair lent to it.
  // As in the ingress, the log sees a store one cycle after the decision and
  // the outcome of a frame one cycle after the decision that ends it.
  reg [PAIR_W-1:0] cycle_pair_q;  // pair of port 0
  reg [P-1:0] wr_valid_q;
  reg [P*CELL_W-1:0] wr_cell_q;
  reg [P*CLASS_W-1:0] wr_class_q;
  reg [P-1:0] wr_first_q;
  reg [P-1:0] end_valid_q;
  reg [P-1:0] end_discard_q;
  reg [P*CLASS_W-1:0] frame_class_q;  // class of the frame in progress
  reg [P-1:0] frame_open_q;  // the frame in progress has stored cells
  reg [P*AGE_W-1:0] frame_age_q;
  reg [P-1:0] store;
  reg [P-1:0] end_good;
  reg [P-1:0] end_dis;
  reg [P-1:0] force_end;
  reg [P*CELL_W-1:0] store_cell;
  reg [NUM_BANKS-1:0] pop_any;
  reg bad_collide;  // two ports popped one bank
  reg [BANK_W-1:0] bank_pick;
  reg [PAIR_W-1:0] own_pair;
  reg can_pick;
  integer p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_pair_q <= {{(PAIR_W - 1) {1'b0}}, 1'b1};
    end else begin
      cycle_pair_q <= cycle_pair_q + 1'b1;
    end
  end

  always @* begin
    pop_any = {NUM_BANKS{1'b0}};
    bad_collide = 1'b0;
    for (p = 0; p < P; p = p + 1) begin
      own_pair = cycle_pair_q + p[PAIR_W-1:0];
      force_end[p] = frame_open_q[p] && (frame_age_q[p*AGE_W+:AGE_W] == FRAME_AGE_LAST);
      if (env_own[p] && !spare_closed[p]) begin
        bank_pick = {own_pair, env_hi[p]};
        can_pick  = 1'b1;
      end else begin
        bank_pick = {spare_borrow_pair[p*PAIR_W+:PAIR_W], env_hi[p]};
        can_pick  = |spare_borrow_oh[p*NUM_PAIRS+:NUM_PAIRS];
      end
      store[p] = env_store[p] && can_pick && free_bank_avail[bank_pick] && !force_end[p];
      if (store[p]) begin
        if (pop_any[bank_pick]) begin
          bad_collide = 1'b1;
        end
        pop_any[bank_pick] = 1'b1;
      end
      store_cell[p*CELL_W+:CELL_W] = {bank_pick, free_bank_head[bank_pick*INDEX_W+:INDEX_W]};
      end_good[p] = env_end[p] && env_good[p] && !force_end[p] && (frame_open_q[p] || store[p]);
      end_dis[p] = force_end[p] || (env_end[p] && !env_good[p] && frame_open_q[p] && !store[p]);
    end
  end

  assign free_bank_pop = pop_any;

  genvar g;
  generate
    for (g = 0; g < P; g = g + 1) begin : g_log
      wire [CLASS_W-1:0] frame_class = frame_open_q[g] ? frame_class_q[g*CLASS_W+:CLASS_W] :
                                                         env_class[g*CLASS_W+:CLASS_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_valid_q[g]    <= 1'b0;
          wr_first_q[g]    <= 1'b0;
          end_valid_q[g]   <= 1'b0;
          end_discard_q[g] <= 1'b0;
          frame_open_q[g]  <= 1'b0;
          frame_age_q[g*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
        end else begin
          wr_valid_q[g] <= store[g];
          wr_first_q[g] <= !frame_open_q[g];
          end_valid_q[g] <= end_good[g] || end_dis[g];
          end_discard_q[g] <= end_dis[g];
          frame_open_q[g] <= (frame_open_q[g] || store[g]) && !end_good[g] && !end_dis[g];
          frame_age_q[g*AGE_W+:AGE_W] <= (store[g] && !frame_open_q[g]) ? {AGE_W{1'b0}} :
              frame_age_q[g*AGE_W+:AGE_W] + 1'b1;
        end
      end

      always @(posedge clk) begin
        wr_cell_q[g*CELL_W+:CELL_W] <= store_cell[g*CELL_W+:CELL_W];
        wr_class_q[g*CLASS_W+:CLASS_W] <= frame_class;
        if (store[g] && !frame_open_q[g]) begin
          frame_class_q[g*CLASS_W+:CLASS_W] <= env_class[g*CLASS_W+:CLASS_W];
        end
      end

      htm_ing_log #(
          .NUM_PORTS (NUM_PORTS),
          .NUM_DESTS (NUM_DESTS),
          .NUM_CELLS (NUM_CELLS),
          .NUM_BANKS (NUM_BANKS),
          .LINE_DEPTH(LINE_DEPTH)
      ) u_log (
          .clk            (clk),
          .rst_n          (rst_n),
          .log_wr_valid   (wr_valid_q[g]),
          .log_wr_cell    (wr_cell_q[g*CELL_W+:CELL_W]),
          .log_wr_class   (wr_class_q[g*CLASS_W+:CLASS_W]),
          .log_wr_first   (wr_first_q[g]),
          .log_end_valid  (end_valid_q[g]),
          .log_end_discard(end_discard_q[g]),
          .log_ret_valid  (log_ret_valid[g]),
          .log_ret_cell   (log_ret_cell[g*CELL_W+:CELL_W]),
          .log_ret_class  (log_ret_class[g*CLASS_W+:CLASS_W]),
          .log_ret_bank   (log_ret_bank[g*NUM_BANKS+:NUM_BANKS])
      );
    end
  endgenerate

  // CELL OWNERSHIP
  // One state per cell. Every move of a cell checks the state it leaves.
  reg [ST_W-1:0] state_q[0:NUM_CELLS-1];
  reg [PORT_W-1:0] owner_q[0:NUM_CELLS-1];
  reg [CLASS_W-1:0] class_q[0:NUM_CELLS-1];
  reg [AGE_W-1:0] age_q[0:NUM_CELLS-1];  // cycles since its write, saturating
  reg [ST_W-1:0] state_d[0:NUM_CELLS-1];
  reg [PORT_W-1:0] owner_d[0:NUM_CELLS-1];
  reg [O-1:0] src_valid_q;
  reg [O*CELL_W-1:0] src_cell_q;
  reg [O-1:0] src_start;
  reg [O-1:0] src_take;
  reg [CELL_W-1:0] cell_id;
  reg [CNT_W-1:0] free_cells_d;
  reg [CNT_W-1:0] free_cells_q;  // cells in ST_FREE
  /* verilator lint_off UNUSEDSIGNAL */
  reg bad_pop;  // a cell handed out that is not free
  reg bad_push;  // an index pushed that was not being returned
  reg bad_return;  // a log returned a cell that is not of its discarded frames
  reg bad_refund;  // refund lanes and pushes differ
  reg bad_delay;  // a log returned a cell at another time than LINE_DEPTH after its write
  reg bad_leak;  // a discarded cell stayed in its log past its time
  /* verilator lint_on UNUSEDSIGNAL */
  integer c;
  integer o;
  integer b;

  assign rd_free_valid = src_valid_q;
  assign rd_free_cell  = src_cell_q;

  generate
    for (g = 0; g < O; g = g + 1) begin : g_src_meta
      assign rd_free_port[g*PORT_W+:PORT_W] = owner_q[src_cell_q[g*CELL_W+:CELL_W]];
      assign rd_free_class[g*CLASS_W+:CLASS_W] = class_q[src_cell_q[g*CELL_W+:CELL_W]];
    end
  endgenerate

  always @* begin
    bad_pop = 1'b0;
    bad_push = 1'b0;
    bad_return = 1'b0;
    bad_delay = 1'b0;
    bad_leak = 1'b0;
    free_cells_d = free_cells_q;
    for (c = 0; c < NUM_CELLS; c = c + 1) begin
      state_d[c] = state_q[c];
      owner_d[c] = owner_q[c];
    end

    // output frees: only enqueued cells, one offer at a time
    src_take = src_valid_q & ing_rd_free_ready;
    for (o = 0; o < O; o = o + 1) begin
      if (src_take[o]) begin
        state_d[src_cell_q[o*CELL_W+:CELL_W]] = ST_RET;
      end
    end
    for (o = 0; o < O; o = o + 1) begin
      cell_id = env_free_cell[o*CELL_W+:CELL_W];
      src_start[o] = (!src_valid_q[o] || src_take[o]) && env_free_start[o] &&
          (state_d[cell_id] == ST_OUT);
      if (src_start[o]) begin
        state_d[cell_id] = ST_RDQ;
      end
    end

    // log returns
    for (p = 0; p < P; p = p + 1) begin
      cell_id = log_ret_cell[p*CELL_W+:CELL_W];
      if (log_ret_valid[p]) begin
        if ((state_q[cell_id] != ST_DIS) || (owner_q[cell_id] != p[PORT_W-1:0])) begin
          bad_return = 1'b1;
        end
        if (age_q[cell_id] != LINE_AGE) begin
          bad_delay = 1'b1;
        end
        state_d[cell_id] = ST_RET;
      end
    end
    for (c = 0; c < NUM_CELLS; c = c + 1) begin
      if ((state_q[c] == ST_DIS) && (age_q[c] > LINE_AGE)) begin
        bad_leak = 1'b1;
      end
    end

    // pushes onto the free lists
    for (b = 0; b < 2 * NUM_BANKS; b = b + 1) begin
      if (free_bank_push[b]) begin
        cell_id = {b[BANK_W:1], free_bank_push_index[b*INDEX_W+:INDEX_W]};
        if (state_q[cell_id] != ST_RET) begin
          bad_push = 1'b1;
        end
        state_d[cell_id] = ST_FREE;
        free_cells_d = free_cells_d + 1'b1;
      end
    end

    // stores and frame ends
    for (p = 0; p < P; p = p + 1) begin
      if (store[p]) begin
        cell_id = store_cell[p*CELL_W+:CELL_W];
        if (state_q[cell_id] != ST_FREE) begin
          bad_pop = 1'b1;
        end
        state_d[cell_id] = ST_CUR;
        owner_d[cell_id] = p[PORT_W-1:0];
        free_cells_d = free_cells_d - 1'b1;
      end
    end
    for (p = 0; p < P; p = p + 1) begin
      for (c = 0; c < NUM_CELLS; c = c + 1) begin
        if ((state_d[c] == ST_CUR) && (owner_d[c] == p[PORT_W-1:0])) begin
          if (end_good[p]) begin
            state_d[c] = ST_OUT;
          end else if (end_dis[p]) begin
            state_d[c] = ST_DIS;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_valid_q  <= {O{1'b0}};
      free_cells_q <= CELLS_ALL;
      for (c = 0; c < NUM_CELLS; c = c + 1) begin
        state_q[c] <= ST_FREE;
      end
    end else begin
      src_valid_q  <= (src_valid_q & ~src_take) | src_start;
      free_cells_q <= free_cells_d;
      for (c = 0; c < NUM_CELLS; c = c + 1) begin
        state_q[c] <= state_d[c];
      end
    end
  end

  always @(posedge clk) begin
    for (o = 0; o < O; o = o + 1) begin
      if (src_start[o]) begin
        src_cell_q[o*CELL_W+:CELL_W] <= env_free_cell[o*CELL_W+:CELL_W];
      end
    end
    for (c = 0; c < NUM_CELLS; c = c + 1) begin
      owner_q[c] <= owner_d[c];
      if (age_q[c] != AGE_MAX) begin
        age_q[c] <= age_q[c] + 1'b1;
      end
    end
    for (p = 0; p < P; p = p + 1) begin
      if (store[p]) begin
        class_q[store_cell[p*CELL_W+:CELL_W]] <= frame_open_q[p] ?
            frame_class_q[p*CLASS_W+:CLASS_W] : env_class[p*CLASS_W+:CLASS_W];
        age_q[store_cell[p*CELL_W+:CELL_W]] <= {AGE_W{1'b0}};
      end
    end
  end

  // REFUNDS
  // A refund lane is valid exactly when an index of its source is pushed, and
  // a log's lane in the cycle after the cell leaves the log.
  reg [P-1:0] log_ret_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_ret_q <= {P{1'b0}};
    end else begin
      log_ret_q <= log_ret_valid;
    end
  end

  reg [CELL_W:0] refunds;
  reg [CELL_W:0] pushes;

  always @* begin
    refunds = {(CELL_W + 1) {1'b0}};
    pushes  = {(CELL_W + 1) {1'b0}};
    for (b = 0; b < REF_LANES; b = b + 1) begin
      refunds = refunds + {{CELL_W{1'b0}}, ing_adm_ref_valid[b]};
    end
    for (b = 0; b < 2 * NUM_BANKS; b = b + 1) begin
      pushes = pushes + {{CELL_W{1'b0}}, free_bank_push[b]};
    end
    bad_refund = (refunds != pushes);
    for (p = 0; p < P; p = p + 1) begin
      if (ing_adm_ref_valid[O+p] && (ing_adm_ref_port[(O+p)*PORT_W+:PORT_W] != p[PORT_W-1:0])) begin
        bad_refund = 1'b1;
      end
      if (ing_adm_ref_valid[O+p] != log_ret_q[p]) begin
        bad_refund = 1'b1;
      end
    end
  end

  // FREE COUNT
  // The design counts pushes and pops two cycles late.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CNT_W-1:0] count_expect_q;
  reg count_known_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_expect_q <= CELLS_ALL;
      count_known_q  <= 1'b0;
    end else begin
      count_expect_q <= free_cells_q;
      count_known_q  <= 1'b1;
    end
  end

  // PROGRESS
  // While a cell waits in the return path some index reaches a free list within PUSH_BOUND cycles.
  localparam WAIT_W = 3;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WAIT_W-1:0] push_wait_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg returning;

  always @* begin
    returning = 1'b0;
    for (c = 0; c < NUM_CELLS; c = c + 1) begin
      if (state_q[c] == ST_RET) begin
        returning = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_wait_q <= {WAIT_W{1'b0}};
    end else begin
      push_wait_q <= (returning && !(|free_bank_push)) ? push_wait_q + 1'b1 : {WAIT_W{1'b0}};
    end
  end

  // A bank that holds free cells offers one within AVAIL_BOUND cycles.
  reg [NUM_BANKS-1:0] bank_has_free;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [NUM_BANKS*WAIT_W-1:0] avail_wait_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    bank_has_free = {NUM_BANKS{1'b0}};
    for (c = 0; c < NUM_CELLS; c = c + 1) begin
      if (state_q[c] == ST_FREE) begin
        bank_has_free[c/BANK_DEPTH] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_wait_q <= {(NUM_BANKS * WAIT_W) {1'b0}};
    end else begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        avail_wait_q[b*WAIT_W+:WAIT_W] <= (bank_has_free[b] && !free_bank_avail[b]) ?
            avail_wait_q[b*WAIT_W+:WAIT_W] + 1'b1 : {WAIT_W{1'b0}};
      end
    end
  end

`ifdef FORMAL
  // FORMAL RESET
  reg formal_started = 1'b0;

  always @(posedge clk) begin
    formal_started <= 1'b1;
  end

  always @* begin
    if (!formal_started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!bad_pop);
      assert (!bad_push);
      assert (!bad_return);
      assert (!bad_refund);
      assert (!bad_delay);
      assert (!bad_leak);
      assert (!bad_collide);
      if (count_known_q) begin
        assert (ing_free_count == count_expect_q);
      end
      assert (push_wait_q < PUSH_BOUND);
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        assert (avail_wait_q[b*WAIT_W+:WAIT_W] < AVAIL_BOUND);
      end
    end
  end
`endif

endmodule
