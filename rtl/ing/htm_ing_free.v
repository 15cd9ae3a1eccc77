// Free sources, per-bank return queues and arbitration, free lists, refunds, free count and bank occupancy.
module htm_ing_free (
    clk,
    rst_n,
    rd_free_valid,
    rd_free_cell,
    rd_free_port,
    rd_free_class,
    ing_rd_free_ready,
    log_ret_valid,
    log_ret_cell,
    log_ret_class,
    log_ret_bank,
    log_ret_pop,
    ing_adm_ref_valid,
    ing_adm_ref_port,
    ing_adm_ref_class,
    free_bank_pop,
    free_bank_avail,
    free_bank_head,
    free_pair_low,
    free_pair_pref_hi,
    free_bank_push,
    free_bank_push_index,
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

  localparam O = NUM_OUTPUTS;
  localparam P = NUM_PORTS;
  localparam NUM_SRCS = O + P;  // read path outputs, then the port logs
  localparam SRC_W = CELL_W + PORT_W + CLASS_W;  // {class, port, cell}
  localparam LIST_W = INDEX_W + 1;
  localparam PFREE_W = INDEX_W + 2;  // free cells of a pair
  localparam BALANCE_SHIFT = 3;  // a pair more than 1/8 below average is passed over
  localparam [CNT_W-1:0] CELLS_ALL = NUM_CELLS[CNT_W-1:0];
  localparam PUSH_SUM_W = BANK_W + 2;  // up to two pushes a bank

  input wire clk;
  input wire rst_n;

  input wire [O-1:0] rd_free_valid;
  input wire [O*CELL_W-1:0] rd_free_cell;
  input wire [O*PORT_W-1:0] rd_free_port;
  input wire [O*CLASS_W-1:0] rd_free_class;
  output wire [O-1:0] ing_rd_free_ready;

  input wire [P-1:0] log_ret_valid;
  input wire [P*CELL_W-1:0] log_ret_cell;
  input wire [P*CLASS_W-1:0] log_ret_class;
  input wire [P*NUM_BANKS-1:0] log_ret_bank;  // bank of the head, one-hot
  output wire [P-1:0] log_ret_pop;

  output reg [REF_LANES-1:0] ing_adm_ref_valid;
  output reg [REF_LANES*PORT_W-1:0] ing_adm_ref_port;
  output reg [REF_LANES*CLASS_W-1:0] ing_adm_ref_class;

  input wire [NUM_BANKS-1:0] free_bank_pop;
  output wire [NUM_BANKS-1:0] free_bank_avail;
  output wire [NUM_BANKS*INDEX_W-1:0] free_bank_head;
  output reg [NUM_PAIRS-1:0] free_pair_low;
  output reg [NUM_PAIRS-1:0] free_pair_pref_hi;
  output wire [2*NUM_BANKS-1:0] free_bank_push;  // lane 0 and 1 of each bank
  output wire [2*NUM_BANKS*INDEX_W-1:0] free_bank_push_index;
  output wire [NUM_BANKS-1:0] free_ram_wr;
  output wire [NUM_BANKS-1:0] free_ram_rd;
  output wire [NUM_BANKS*LIST_W-1:0] free_ram_count;
  output reg [CNT_W-1:0] ing_free_count;

  // READ PATH QUEUES
  // Each output has a two-entry queue whose entries carry their bank one-hot.
  // A pop only moves the read pointer and the count, so the late grants drive
  // few flops. Ready is a flop, high while an entry is free after this cycle.
  reg [O-1:0] rd_ready_q;
  reg [O*SRC_W-1:0] rd_entry0_q;
  reg [O*SRC_W-1:0] rd_entry1_q;
  reg [O*NUM_BANKS-1:0] rd_bank0_q;
  reg [O*NUM_BANKS-1:0] rd_bank1_q;
  reg [O-1:0] rd_wr_ptr_q;
  reg [O-1:0] rd_rd_ptr_q;
  reg [2*O-1:0] rd_count_q;
  wire [O-1:0] rd_valid;
  wire [O*SRC_W-1:0] rd_head;
  wire [O*NUM_BANKS-1:0] rd_head_bank;
  wire [NUM_SRCS-1:0] src_pop;

  assign ing_rd_free_ready = rd_ready_q;

  genvar s;
  generate
    for (s = 0; s < O; s = s + 1) begin : g_rd
      wire rd_push = rd_free_valid[s] && rd_ready_q[s];
      wire [SRC_W-1:0] rd_in = {
        rd_free_class[s*CLASS_W+:CLASS_W],
        rd_free_port[s*PORT_W+:PORT_W],
        rd_free_cell[s*CELL_W+:CELL_W]
      };
      wire [NUM_BANKS-1:0] rd_in_bank = {{(NUM_BANKS - 1) {1'b0}}, 1'b1} <<
          rd_free_cell[s*CELL_W+INDEX_W+:BANK_W];
      wire [1:0] count = rd_count_q[2*s+:2];
      wire [1:0] count_next = count + {1'b0, rd_push} - {1'b0, src_pop[s]};

      assign rd_valid[s] = (count != 2'd0);
      assign rd_head[s*SRC_W+:SRC_W] = rd_rd_ptr_q[s] ? rd_entry1_q[s*SRC_W+:SRC_W] :
                                                        rd_entry0_q[s*SRC_W+:SRC_W];
      assign rd_head_bank[s*NUM_BANKS+:NUM_BANKS] = rd_rd_ptr_q[s] ?
          rd_bank1_q[s*NUM_BANKS+:NUM_BANKS] : rd_bank0_q[s*NUM_BANKS+:NUM_BANKS];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_ready_q[s]      <= 1'b1;
          rd_wr_ptr_q[s]     <= 1'b0;
          rd_rd_ptr_q[s]     <= 1'b0;
          rd_count_q[2*s+:2] <= 2'd0;
        end else begin
          rd_ready_q[s]      <= (count_next != 2'd2);
          rd_wr_ptr_q[s]     <= rd_wr_ptr_q[s] ^ rd_push;
          rd_rd_ptr_q[s]     <= rd_rd_ptr_q[s] ^ src_pop[s];
          rd_count_q[2*s+:2] <= count_next;
        end
      end

      always @(posedge clk) begin
        if (rd_push && !rd_wr_ptr_q[s]) begin
          rd_entry0_q[s*SRC_W+:SRC_W] <= rd_in;
          rd_bank0_q[s*NUM_BANKS+:NUM_BANKS] <= rd_in_bank;
        end
        if (rd_push && rd_wr_ptr_q[s]) begin
          rd_entry1_q[s*SRC_W+:SRC_W] <= rd_in;
          rd_bank1_q[s*NUM_BANKS+:NUM_BANKS] <= rd_in_bank;
        end
      end
    end
  endgenerate

  // SOURCE HEADS
  wire [NUM_SRCS-1:0] src_valid;
  wire [NUM_SRCS*SRC_W-1:0] src_head;
  wire [NUM_SRCS*NUM_BANKS-1:0] src_bank;

  generate
    for (s = 0; s < NUM_SRCS; s = s + 1) begin : g_src
      if (s < O) begin : g_out
        assign src_valid[s] = rd_valid[s];
        assign src_head[s*SRC_W+:SRC_W] = rd_head[s*SRC_W+:SRC_W];
        assign src_bank[s*NUM_BANKS+:NUM_BANKS] = rd_head_bank[s*NUM_BANKS+:NUM_BANKS];
      end else begin : g_log
        localparam integer LOG_PORT_NUM = s - O;
        localparam [PORT_W-1:0] LOG_PORT = LOG_PORT_NUM[PORT_W-1:0];
        assign src_valid[s] = log_ret_valid[s-O];
        assign src_bank[s*NUM_BANKS+:NUM_BANKS] = log_ret_bank[(s-O)*NUM_BANKS+:NUM_BANKS];
        assign src_head[s*SRC_W+:SRC_W] = {
          log_ret_class[(s-O)*CLASS_W+:CLASS_W], LOG_PORT, log_ret_cell[(s-O)*CELL_W+:CELL_W]
        };
      end
    end
  endgenerate

  assign log_ret_pop = src_pop[NUM_SRCS-1:O];

  // BANK ARBITRATION AND RETURN QUEUES
  // Each bank grants up to two sources a cycle into its return queue of two
  // lanes. The sources are taken in one order, the logs from a rotating log
  // position and then the outputs from a rotating output position. Lane 0
  // takes the first requester in that order and lane 1 the last, so a waiting
  // log always gets lane 0 and a waiting output lane 1, and an output's grant
  // does not wait for the logs' arbitration. The queue pushes both lanes onto
  // the free list in the next cycle, and the list always takes them. The
  // positions move every cycle, not past the grants, so no grant feeds back.
  localparam OUT_POS_W = $clog2(O);
  localparam LOG_POS_W = (P > 1) ? $clog2(P) : 1;
  localparam integer OUT_LAST_NUM = O - 1;
  localparam integer LOG_LAST_NUM = P - 1;
  localparam [OUT_POS_W-1:0] OUT_LAST = OUT_LAST_NUM[OUT_POS_W-1:0];
  localparam [LOG_POS_W-1:0] LOG_LAST = LOG_LAST_NUM[LOG_POS_W-1:0];

  reg [OUT_POS_W-1:0] out_pos_q;
  reg [O-1:0] out_mask_q;  // outputs at or after the position
  reg [LOG_POS_W-1:0] log_pos_q;
  reg [P-1:0] log_mask_q;  // logs at or after the position

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pos_q  <= {OUT_POS_W{1'b0}};
      out_mask_q <= {O{1'b1}};
      log_pos_q  <= {LOG_POS_W{1'b0}};
      log_mask_q <= {P{1'b1}};
    end else begin
      out_pos_q  <= (out_pos_q == OUT_LAST) ? {OUT_POS_W{1'b0}} : out_pos_q + 1'b1;
      out_mask_q <= (out_pos_q == OUT_LAST) ? {O{1'b1}} : {out_mask_q[O-2:0], 1'b0};
      log_pos_q  <= (log_pos_q == LOG_LAST) ? {LOG_POS_W{1'b0}} : log_pos_q + 1'b1;
      log_mask_q <= (log_pos_q == LOG_LAST) ? {P{1'b1}} : log_mask_q << 1;
    end
  end

  // First and last requester in cyclic order from a position, given the
  // requests and the mask of those at or after it. Both kinds of source fit
  // in ARB_W bits. The ORs of the bits below each position are built as a
  // prefix tree, log2(ARB_W) levels, to keep synthesis from a ripple chain.
  localparam ARB_W = O;

  function [ARB_W-1:0] lowest;
    input [ARB_W-1:0] bits;
    reg [ARB_W-1:0] below;
    integer d;
    begin
      below = bits;
      for (d = 1; d < ARB_W; d = d * 2) begin
        below = below | (below << d);
      end
      lowest = bits & ~(below << 1);
    end
  endfunction

  function [ARB_W-1:0] reverse;
    input [ARB_W-1:0] bits;
    integer k;
    begin
      for (k = 0; k < ARB_W; k = k + 1) begin
        reverse[k] = bits[ARB_W-1-k];
      end
    end
  endfunction

  function [ARB_W-1:0] first_cyclic;
    input [ARB_W-1:0] req;
    input [ARB_W-1:0] mask;
    begin
      first_cyclic = (|(req & mask)) ? lowest(req & mask) : lowest(req);
    end
  endfunction

  function [ARB_W-1:0] last_cyclic;
    input [ARB_W-1:0] req;
    input [ARB_W-1:0] mask;
    begin
      last_cyclic = (|(req & ~mask)) ? reverse(lowest(reverse(req & ~mask))) :
          reverse(lowest(reverse(req)));
    end
  endfunction

  wire [NUM_BANKS*NUM_SRCS-1:0] bank_grant;
  wire [NUM_BANKS*LIST_W-1:0] bank_count;
  reg [2*NUM_BANKS-1:0] retq_valid_q;
  reg [2*NUM_BANKS*INDEX_W-1:0] retq_index_q;

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      reg [NUM_SRCS-1:0] arb_req;
      reg [INDEX_W-1:0] lane0_index;
      reg [INDEX_W-1:0] lane1_index;
      integer i;

      always @(*) begin
        for (i = 0; i < NUM_SRCS; i = i + 1) begin
          arb_req[i] = src_valid[i] && src_bank[i*NUM_BANKS+b];
        end
      end

      wire [ARB_W-1:0] out_req = arb_req[O-1:0];
      wire [ARB_W-1:0] log_req = {{(ARB_W - P) {1'b0}}, arb_req[NUM_SRCS-1:O]};
      wire [ARB_W-1:0] log_mask = {{(ARB_W - P) {1'b0}}, log_mask_q};
      wire any_out = |out_req;
      wire any_log = |log_req;

      // FIRST AND LAST OF EACH KIND
      wire [ARB_W-1:0] first_out = first_cyclic(out_req, out_mask_q);
      wire [ARB_W-1:0] last_out = last_cyclic(out_req, out_mask_q);
      // The bits above P are never set.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ARB_W-1:0] first_log = first_cyclic(log_req, log_mask);
      wire [ARB_W-1:0] last_log = last_cyclic(log_req, log_mask);
      /* verilator lint_on UNUSEDSIGNAL */

      // LANES
      wire [O-1:0] grant0_out = any_log ? {O{1'b0}} : first_out;
      wire [O-1:0] grant1_out = last_out & ~grant0_out;
      wire [P-1:0] grant0_log = first_log[P-1:0];
      wire [P-1:0] grant1_log = any_out ? {P{1'b0}} : last_log[P-1:0] & ~first_log[P-1:0];
      wire [NUM_SRCS-1:0] grant0 = {grant0_log, grant0_out};
      wire [NUM_SRCS-1:0] grant1 = {grant1_log, grant1_out};

      assign bank_grant[b*NUM_SRCS+:NUM_SRCS] = grant0 | grant1;

      always @(*) begin
        lane0_index = {INDEX_W{1'b0}};
        lane1_index = {INDEX_W{1'b0}};
        for (i = 0; i < NUM_SRCS; i = i + 1) begin
          lane0_index = lane0_index | ({INDEX_W{grant0[i]}} & src_head[i*SRC_W+:INDEX_W]);
          lane1_index = lane1_index | ({INDEX_W{grant1[i]}} & src_head[i*SRC_W+:INDEX_W]);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          retq_valid_q[2*b+:2] <= 2'b00;
        end else begin
          retq_valid_q[2*b+:2] <= {|grant1, |grant0};
        end
      end

      always @(posedge clk) begin
        retq_index_q[2*b*INDEX_W+:2*INDEX_W] <= {lane1_index, lane0_index};
      end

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
          .flist_push_valid(retq_valid_q[2*b+:2]),
          .flist_push_index(retq_index_q[2*b*INDEX_W+:2*INDEX_W]),
          .flist_count     (bank_count[b*LIST_W+:LIST_W]),
          .flist_ram_wr    (free_ram_wr[b]),
          .flist_ram_rd    (free_ram_rd[b]),
          .flist_ram_count (free_ram_count[b*LIST_W+:LIST_W])
      );
    end
  endgenerate

  assign free_bank_push = retq_valid_q;
  assign free_bank_push_index = retq_index_q;

  // SOURCE POP
  generate
    for (s = 0; s < NUM_SRCS; s = s + 1) begin : g_pop
      reg src_granted;
      integer j;
      always @(*) begin
        src_granted = 1'b0;
        for (j = 0; j < NUM_BANKS; j = j + 1) begin
          src_granted = src_granted | bank_grant[j*NUM_SRCS+s];
        end
      end
      assign src_pop[s] = src_granted;
    end
  endgenerate

  // REFUNDS
  // Lane s carries the cell of source s, in the cycle its index reaches the free list.
  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_adm_ref_valid <= {REF_LANES{1'b0}};
    end else begin
      ing_adm_ref_valid <= src_pop;
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < REF_LANES; r = r + 1) begin
      ing_adm_ref_port[r*PORT_W+:PORT_W]    <= src_head[r*SRC_W+CELL_W+:PORT_W];
      ing_adm_ref_class[r*CLASS_W+:CLASS_W] <= src_head[r*SRC_W+CELL_W+PORT_W+:CLASS_W];
    end
  end

  // FREE COUNT
  // Pushes and pops are counted a cycle late to keep the adder off the bank paths.
  reg [2*NUM_BANKS-1:0] count_push_q;
  reg [NUM_BANKS-1:0] count_pop_q;
  reg [PUSH_SUM_W-1:0] count_push_sum;
  reg [PUSH_SUM_W-1:0] count_pop_sum;
  integer n;

  always @(*) begin
    count_push_sum = {PUSH_SUM_W{1'b0}};
    count_pop_sum  = {PUSH_SUM_W{1'b0}};
    for (n = 0; n < 2 * NUM_BANKS; n = n + 1) begin
      count_push_sum = count_push_sum + {{(PUSH_SUM_W - 1) {1'b0}}, count_push_q[n]};
    end
    for (n = 0; n < NUM_BANKS; n = n + 1) begin
      count_pop_sum = count_pop_sum + {{(PUSH_SUM_W - 1) {1'b0}}, count_pop_q[n]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_push_q   <= {(2 * NUM_BANKS) {1'b0}};
      count_pop_q    <= {NUM_BANKS{1'b0}};
      ing_free_count <= CELLS_ALL;
    end else begin
      count_push_q <= free_bank_push;
      count_pop_q <= free_bank_pop;
      ing_free_count <= ing_free_count + {{(CNT_W - PUSH_SUM_W) {1'b0}}, count_push_sum} -
          {{(CNT_W - PUSH_SUM_W) {1'b0}}, count_pop_sum};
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
