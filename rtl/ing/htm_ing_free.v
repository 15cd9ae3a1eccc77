// Free ports, per-bank free lists, free-cell count and bank occupancy status.
module htm_ing_free (
    clk,
    rst_n,
    rd_free_valid,
    rd_free_cell,
    ing_rd_free_ready,
    qm_free_valid,
    qm_free_cell,
    ing_qm_free_ready,
    free_bank_pop,
    free_bank_avail,
    free_bank_head,
    free_pair_low,
    free_pair_pref_hi,
    free_bank_push,
    free_ram_wr,
    free_ram_rd,
    free_ram_count,
    ing_free_count
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  localparam NUM_SRCS = NUM_OUTPUTS + 1;  // read path outputs, then the reclaim walker
  localparam LIST_W = INDEX_W + 1;
  localparam PFREE_W = INDEX_W + 2;  // free cells of a pair
  localparam BALANCE_SHIFT = 3;  // a pair more than 1/8 below average is passed over
  localparam SKID_DEPTH = 2;
  localparam SKID_CNT_W = $clog2(SKID_DEPTH + 1);
  localparam [SKID_CNT_W-1:0] SKID_LIMIT = SKID_DEPTH;
  localparam [CNT_W-1:0] CELLS_ALL = NUM_CELLS[CNT_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire [NUM_OUTPUTS-1:0] rd_free_valid;
  input wire [NUM_OUTPUTS*CELL_W-1:0] rd_free_cell;
  output wire [NUM_OUTPUTS-1:0] ing_rd_free_ready;
  input wire qm_free_valid;
  input wire [CELL_W-1:0] qm_free_cell;
  output wire ing_qm_free_ready;

  input wire [NUM_BANKS-1:0] free_bank_pop;
  output wire [NUM_BANKS-1:0] free_bank_avail;
  output wire [NUM_BANKS*INDEX_W-1:0] free_bank_head;
  output reg [NUM_PAIRS-1:0] free_pair_low;
  output reg [NUM_PAIRS-1:0] free_pair_pref_hi;
  output wire [NUM_BANKS-1:0] free_bank_push;
  output wire [NUM_BANKS-1:0] free_ram_wr;
  output wire [NUM_BANKS-1:0] free_ram_rd;
  output wire [NUM_BANKS*LIST_W-1:0] free_ram_count;
  output reg [CNT_W-1:0] ing_free_count;

  // SOURCES
  wire [NUM_SRCS-1:0] src_valid = {qm_free_valid, rd_free_valid};
  wire [NUM_SRCS*CELL_W-1:0] src_cell = {qm_free_cell, rd_free_cell};
  reg [NUM_SRCS-1:0] src_ready_q;
  wire [NUM_SRCS-1:0] src_pop;
  wire [NUM_SRCS-1:0] src_empty;
  wire [NUM_SRCS*CELL_W-1:0] src_head;
  wire [NUM_SRCS*SKID_CNT_W-1:0] src_count;

  assign ing_rd_free_ready = src_ready_q[NUM_OUTPUTS-1:0];
  assign ing_qm_free_ready = src_ready_q[NUM_OUTPUTS];

  // SKID BUFFERS
  // Ready is a flop, so each source has two entries and ready falls only when
  // frees wait for a busy bank.
  genvar s;
  generate
    for (s = 0; s < NUM_SRCS; s = s + 1) begin : g_src
      wire src_push = src_valid[s] && src_ready_q[s];
      wire [SKID_CNT_W-1:0] src_count_next = src_count[s*SKID_CNT_W+:SKID_CNT_W] +
          {{(SKID_CNT_W - 1) {1'b0}}, src_push} - {{(SKID_CNT_W - 1) {1'b0}}, src_pop[s]};

      htm_fifo #(
          .WIDTH(CELL_W),
          .DEPTH(SKID_DEPTH)
      ) u_skid (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (src_push),
          .push_data(src_cell[s*CELL_W+:CELL_W]),
          .pop      (src_pop[s]),
          .pop_data (src_head[s*CELL_W+:CELL_W]),
          .empty    (src_empty[s]),
          /* verilator lint_off PINCONNECTEMPTY */
          // the count covers it
          .full     (),
          /* verilator lint_on PINCONNECTEMPTY */
          .count    (src_count[s*SKID_CNT_W+:SKID_CNT_W])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          src_ready_q[s] <= 1'b1;
        end else begin
          src_ready_q[s] <= (src_count_next < SKID_LIMIT);
        end
      end
    end
  endgenerate

  // BANK ARBITRATION
  // Each bank takes one free a cycle, round robin over the sources that name it.
  wire [NUM_BANKS-1:0] bank_can_take;
  wire [NUM_BANKS*NUM_SRCS-1:0] bank_grant;
  wire [NUM_BANKS*INDEX_W-1:0] bank_push_index;
  wire [NUM_BANKS*LIST_W-1:0] bank_count;

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = b;
      reg [NUM_SRCS-1:0] arb_req;
      reg [INDEX_W-1:0] arb_index;
      integer i;

      always @(*) begin
        for (i = 0; i < NUM_SRCS; i = i + 1) begin
          arb_req[i] = bank_can_take[b] && !src_empty[i] &&
              (src_head[i*CELL_W+INDEX_W+:BANK_W] == BANK_ID);
        end
      end

      htm_rr_arb #(
          .N(NUM_SRCS)
      ) u_arb (
          .clk   (clk),
          .rst_n (rst_n),
          .req   (arb_req),
          .accept(1'b1),
          .grant (bank_grant[b*NUM_SRCS+:NUM_SRCS])
      );

      always @(*) begin
        arb_index = {INDEX_W{1'b0}};
        for (i = 0; i < NUM_SRCS; i = i + 1) begin
          arb_index = arb_index |
              ({INDEX_W{bank_grant[b*NUM_SRCS+i]}} & src_head[i*CELL_W+:INDEX_W]);
        end
      end

      assign bank_push_index[b*INDEX_W+:INDEX_W] = arb_index;
      assign free_bank_push[b] = |bank_grant[b*NUM_SRCS+:NUM_SRCS];

      htm_ing_flist #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_DESTS(NUM_DESTS),
          .NUM_CELLS(NUM_CELLS),
          .NUM_BANKS(NUM_BANKS)
      ) u_flist (
          .clk             (clk),
          .rst_n           (rst_n),
          .flist_pop       (free_bank_pop[b]),
          .flist_avail     (free_bank_avail[b]),
          .flist_head      (free_bank_head[b*INDEX_W+:INDEX_W]),
          .flist_push      (free_bank_push[b]),
          .flist_push_index(bank_push_index[b*INDEX_W+:INDEX_W]),
          .flist_can_take  (bank_can_take[b]),
          .flist_count     (bank_count[b*LIST_W+:LIST_W]),
          .flist_ram_wr    (free_ram_wr[b]),
          .flist_ram_rd    (free_ram_rd[b]),
          .flist_ram_count (free_ram_count[b*LIST_W+:LIST_W])
      );
    end
  endgenerate

  // SOURCE POP
  genvar g;
  generate
    for (g = 0; g < NUM_SRCS; g = g + 1) begin : g_pop
      reg src_granted;
      integer j;
      always @(*) begin
        src_granted = 1'b0;
        for (j = 0; j < NUM_BANKS; j = j + 1) begin
          src_granted = src_granted | bank_grant[j*NUM_SRCS+g];
        end
      end
      assign src_pop[g] = src_granted;
    end
  endgenerate

  // FREE COUNT
  // Pushes and pops are counted a cycle late to keep the adder off the bank paths.
  reg [NUM_BANKS-1:0] count_push_q;
  reg [NUM_BANKS-1:0] count_pop_q;
  reg [   BANK_W:0] count_push_sum;
  reg [   BANK_W:0] count_pop_sum;
  integer n;

  always @(*) begin
    count_push_sum = {(BANK_W + 1) {1'b0}};
    count_pop_sum  = {(BANK_W + 1) {1'b0}};
    for (n = 0; n < NUM_BANKS; n = n + 1) begin
      count_push_sum = count_push_sum + {{BANK_W{1'b0}}, count_push_q[n]};
      count_pop_sum  = count_pop_sum + {{BANK_W{1'b0}}, count_pop_q[n]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_push_q   <= {NUM_BANKS{1'b0}};
      count_pop_q    <= {NUM_BANKS{1'b0}};
      ing_free_count <= CELLS_ALL;
    end else begin
      count_push_q <= free_bank_push;
      count_pop_q <= free_bank_pop;
      ing_free_count <= ing_free_count + {{(CNT_W - BANK_W - 1) {1'b0}}, count_push_sum} -
          {{(CNT_W - BANK_W - 1) {1'b0}}, count_pop_sum};
    end
  end

  // BANK BALANCE
  // A pair is low when its free cells fall noticeably below the pair average.
  // The status is two cycles old, which only delays the steering.
  reg [PFREE_W-1:0] pair_free_q[0:NUM_PAIRS-1];
  reg [PFREE_W-1:0] pair_limit_q;
  wire [PFREE_W-1:0] pair_avg = ing_free_count[CNT_W-1:PAIR_W];
  wire [PFREE_W-1:0] pair_limit = pair_avg - (pair_avg >> BALANCE_SHIFT);
  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_limit_q      <= {PFREE_W{1'b0}};
      free_pair_low     <= {NUM_PAIRS{1'b0}};
      free_pair_pref_hi <= {NUM_PAIRS{1'b0}};
      for (q = 0; q < NUM_PAIRS; q = q + 1) begin
        pair_free_q[q] <= {PFREE_W{1'b0}};
      end
    end else begin
      pair_limit_q <= pair_limit;
      for (q = 0; q < NUM_PAIRS; q = q + 1) begin
        pair_free_q[q] <= {1'b0, bank_count[(2*q)*LIST_W+:LIST_W]} +
            {1'b0, bank_count[(2*q+1)*LIST_W+:LIST_W]};
        free_pair_low[q] <= (pair_free_q[q] < pair_limit_q);
        free_pair_pref_hi[q] <= (bank_count[(2*q+1)*LIST_W+:LIST_W] >
                                 bank_count[(2*q)*LIST_W+:LIST_W]);
      end
    end
  end

endmodule
