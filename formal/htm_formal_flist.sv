// Free lists of htm_ing driven by a legal allocator and free sources, with the ownership checks.
module htm_formal_flist (
    clk,
    rst_n,
    env_pop,
    env_free_start,
    env_free_cell,
    track_cell
);

  parameter NUM_PORTS = 2;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 4;

  `include "htm_defs.vh"

  localparam NUM_SRCS = NUM_OUTPUTS + 1;  // read path outputs, then the reclaim walker
  localparam LIST_W = INDEX_W + 1;
  localparam SKID_DEPTH = 2;
  localparam FLIGHT_W = $clog2(NUM_SRCS * SKID_DEPTH + 1) + 1;
  localparam WAIT_W = 4;
  localparam PUSH_BOUND = 3;  // cycles a waiting free may go without any bank push
  localparam AVAIL_BOUND = 4;  // cycles a bank with cells may show none
  localparam [LIST_W-1:0] LIST_FULL = BANK_DEPTH[LIST_W-1:0];
  localparam [CNT_W-1:0] CELLS_ALL = NUM_CELLS[CNT_W-1:0];

  input wire clk;
  // The checks are gated by the reset level in a clocked block.
  /* verilator lint_off SYNCASYNCNET */
  input wire rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input wire [NUM_BANKS-1:0] env_pop;
  input wire [NUM_SRCS-1:0] env_free_start;
  input wire [NUM_SRCS*CELL_W-1:0] env_free_cell;
  input wire [CELL_W-1:0] track_cell;  // any cell, constant over the run

  // DESIGN
  wire [NUM_OUTPUTS-1:0] rd_free_valid;
  wire [NUM_OUTPUTS*CELL_W-1:0] rd_free_cell;
  wire [NUM_OUTPUTS-1:0] ing_rd_free_ready;
  wire qm_free_valid;
  wire [CELL_W-1:0] qm_free_cell;
  wire ing_qm_free_ready;
  wire [NUM_BANKS-1:0] free_bank_pop;
  wire [NUM_BANKS-1:0] free_bank_avail;
  wire [NUM_BANKS*INDEX_W-1:0] free_bank_head;
  wire [NUM_BANKS-1:0] free_bank_push;
  wire [CNT_W-1:0] ing_free_count;

  /* verilator lint_off PINCONNECTEMPTY */
  // balance status and RAM activity are not checked here
  htm_ing_free #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_free (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_free_valid    (rd_free_valid),
      .rd_free_cell     (rd_free_cell),
      .ing_rd_free_ready(ing_rd_free_ready),
      .qm_free_valid    (qm_free_valid),
      .qm_free_cell     (qm_free_cell),
      .ing_qm_free_ready(ing_qm_free_ready),
      .free_bank_pop    (free_bank_pop),
      .free_bank_avail  (free_bank_avail),
      .free_bank_head   (free_bank_head),
      .free_pair_low    (),
      .free_pair_pref_hi(),
      .free_bank_push   (free_bank_push),
      .free_ram_wr      (),
      .free_ram_rd      (),
      .free_ram_count   (),
      .ing_free_count   (ing_free_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ALLOCATOR
  // A bank is popped only when it offers a cell, as the ingress ports do.
  assign free_bank_pop = env_pop & free_bank_avail;

  // FREE SOURCES
  // A free of bank b starts only while more cells of b are held than wait at
  // the ports, so no list ever holds more than BANK_DEPTH entries. The tracked
  // cell is freed only while it is held and not already waiting.
  reg track_held_q;
  reg track_back_q;
  reg [LIST_W-1:0] held_q[0:NUM_BANKS-1];  // cells of the bank popped and not handed back
  reg [LIST_W-1:0] back_q[0:NUM_BANKS-1];  // of those, waiting at a free port
  reg [NUM_SRCS-1:0] src_valid_q;
  reg [NUM_SRCS*CELL_W-1:0] src_cell_q;
  wire [NUM_SRCS-1:0] src_ready = {ing_qm_free_ready, ing_rd_free_ready};
  wire [NUM_SRCS-1:0] src_take = src_valid_q & src_ready;

  assign rd_free_valid = src_valid_q[NUM_OUTPUTS-1:0];
  assign rd_free_cell  = src_cell_q[NUM_OUTPUTS*CELL_W-1:0];
  assign qm_free_valid = src_valid_q[NUM_OUTPUTS];
  assign qm_free_cell  = src_cell_q[NUM_OUTPUTS*CELL_W+:CELL_W];

  reg [NUM_SRCS-1:0] src_start;
  reg [LIST_W-1:0] back_step[0:NUM_BANKS-1];
  reg [LIST_W-1:0] held_step[0:NUM_BANKS-1];
  reg track_claim;
  reg track_pop;
  reg track_take;
  reg [BANK_W-1:0] start_bank;
  reg [BANK_W-1:0] take_bank;
  integer s;
  integer b;

  always @* begin
    start_bank = {BANK_W{1'b0}};
    take_bank  = {BANK_W{1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      back_step[b] = back_q[b];
      held_step[b] = held_q[b];
    end
    track_claim = track_back_q;
    for (s = 0; s < NUM_SRCS; s = s + 1) begin
      start_bank = env_free_cell[s*CELL_W+INDEX_W+:BANK_W];
      src_start[s] = !src_valid_q[s] && env_free_start[s] &&
          (back_step[start_bank] < held_q[start_bank]) &&
          ((env_free_cell[s*CELL_W+:CELL_W] != track_cell) || (track_held_q && !track_claim));
      if (src_start[s]) begin
        back_step[start_bank] = back_step[start_bank] + 1'b1;
        if (env_free_cell[s*CELL_W+:CELL_W] == track_cell) begin
          track_claim = 1'b1;
        end
      end
    end
    track_take = 1'b0;
    for (s = 0; s < NUM_SRCS; s = s + 1) begin
      if (src_take[s]) begin
        take_bank = src_cell_q[s*CELL_W+INDEX_W+:BANK_W];
        back_step[take_bank] = back_step[take_bank] - 1'b1;
        held_step[take_bank] = held_step[take_bank] - 1'b1;
        if (src_cell_q[s*CELL_W+:CELL_W] == track_cell) begin
          track_take = 1'b1;
        end
      end
    end
    track_pop = 1'b0;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (free_bank_pop[b]) begin
        held_step[b] = held_step[b] + 1'b1;
        if ({b[BANK_W-1:0], free_bank_head[b*INDEX_W+:INDEX_W]} == track_cell) begin
          track_pop = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_held_q <= 1'b0;
      track_back_q <= 1'b0;
      src_valid_q  <= {NUM_SRCS{1'b0}};
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        held_q[b] <= {LIST_W{1'b0}};
        back_q[b] <= {LIST_W{1'b0}};
      end
    end else begin
      track_held_q <= (track_held_q && !track_take) || track_pop;
      track_back_q <= track_claim && !track_take;
      src_valid_q  <= (src_valid_q & ~src_take) | src_start;
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        held_q[b] <= held_step[b];
        back_q[b] <= back_step[b];
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < NUM_SRCS; s = s + 1) begin
      if (src_start[s]) begin
        src_cell_q[s*CELL_W+:CELL_W] <= env_free_cell[s*CELL_W+:CELL_W];
      end
    end
  end

  // COUNTS AT THE BOUNDARY
  // list: cells a bank has per its pops and pushes. flight: frees taken and not yet pushed.
  reg [LIST_W-1:0] list_count_q[0:NUM_BANKS-1];
  reg [FLIGHT_W-1:0] flight_q[0:NUM_BANKS-1];
  reg [FLIGHT_W-1:0] flight_in[0:NUM_BANKS-1];
  reg [FLIGHT_W-1:0] flight_total;
  reg [CNT_W-1:0] expect_count_q;  // cells on the lists, one cycle behind
  reg [CNT_W-1:0] expect_count_d;

  always @* begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      flight_in[b] = {FLIGHT_W{1'b0}};
    end
    for (s = 0; s < NUM_SRCS; s = s + 1) begin
      if (src_take[s]) begin
        flight_in[src_cell_q[s*CELL_W+INDEX_W+:BANK_W]] =
            flight_in[src_cell_q[s*CELL_W+INDEX_W+:BANK_W]] + 1'b1;
      end
    end
    flight_total = {FLIGHT_W{1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      flight_total = flight_total + flight_q[b];
    end
    // cells on the lists by the pops and pushes seen so far, as the design must count them
    expect_count_d = expect_count_q;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      expect_count_d = expect_count_d + {{(CNT_W - 1) {1'b0}}, free_bank_push[b]} -
          {{(CNT_W - 1) {1'b0}}, free_bank_pop[b]};
    end
  end

  reg [WAIT_W-1:0] push_wait_q;
  reg [WAIT_W-1:0] avail_wait_q[0:NUM_BANKS-1];
  reg [CNT_W-1:0] count_expect_q;  // what the design shows, two cycles behind the lists
  reg count_known_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        list_count_q[b] <= LIST_FULL;
        flight_q[b]     <= {FLIGHT_W{1'b0}};
        avail_wait_q[b] <= {WAIT_W{1'b0}};
      end
      push_wait_q    <= {WAIT_W{1'b0}};
      expect_count_q <= CELLS_ALL;
      count_expect_q <= CELLS_ALL;
      count_known_q  <= 1'b0;
    end else begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        list_count_q[b] <= list_count_q[b] + {{(LIST_W - 1) {1'b0}}, free_bank_push[b]} -
            {{(LIST_W - 1) {1'b0}}, free_bank_pop[b]};
        flight_q[b] <= flight_q[b] + flight_in[b] - {{(FLIGHT_W - 1) {1'b0}}, free_bank_push[b]};
        avail_wait_q[b] <= ((list_count_q[b] != {LIST_W{1'b0}}) && !free_bank_avail[b]) ?
            avail_wait_q[b] + 1'b1 : {WAIT_W{1'b0}};
      end
      push_wait_q <= ((flight_total != {FLIGHT_W{1'b0}}) && !(|free_bank_push)) ?
          push_wait_q + 1'b1 : {WAIT_W{1'b0}};
      expect_count_q <= expect_count_d;
      count_expect_q <= expect_count_q;
      count_known_q <= 1'b1;
    end
  end

`ifdef FORMAL
  // FORMAL RESET
  reg formal_started = 1'b0;

  always @(posedge clk) begin
    formal_started <= 1'b1;
  end

  reg [CELL_W-1:0] formal_track_q;

  always @(posedge clk) begin
    formal_track_q <= track_cell;
  end

  always @* begin
    if (!formal_started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (track_cell == formal_track_q);
    end
  end
`endif

  // FLAT COPIES FOR THE CONCURRENT CHECKER
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  NUM_BANKS*LIST_W-1:0] list_count_all;
  wire [NUM_BANKS*FLIGHT_W-1:0] flight_all;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar f;
  generate
    for (f = 0; f < NUM_BANKS; f = f + 1) begin : g_flat
      assign list_count_all[f*LIST_W+:LIST_W] = list_count_q[f];
      assign flight_all[f*FLIGHT_W+:FLIGHT_W] = flight_q[f];
    end
  endgenerate

  // CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        // a bank offers a cell only while it has one
        if (free_bank_avail[b]) begin
          assert (list_count_q[b] != {LIST_W{1'b0}});
        end
        // a bank takes only frees that were given for it
        if (free_bank_push[b]) begin
          assert (flight_q[b] != {FLIGHT_W{1'b0}});
        end
        assert (avail_wait_q[b] < AVAIL_BOUND);
      end
      // the tracked cell is handed out only while nobody holds it
      if (track_pop) begin
        assert (!track_held_q);
      end
      assert (flight_total <= NUM_SRCS * SKID_DEPTH);
      assert (push_wait_q < PUSH_BOUND);
      if (count_known_q) begin
        assert (ing_free_count == count_expect_q);
      end
    end
  end

endmodule
