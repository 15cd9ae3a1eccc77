// Free sources, per-bank push lanes, free lists, refunds, free count, bank occupancy and the lossy floor.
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
    free_lossy_floor,
    ing_adm_ref_valid,
    ing_adm_ref_port,
    ing_adm_ref_class,
    free_bank_pop,
    free_bank_avail,
    free_bank_head,
    free_pair_low,
    free_pair_pref_hi,
    free_bank_above,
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
  localparam SRC_W = CELL_W + PORT_W + CLASS_W;  // {class, port, cell}
  localparam LIST_W = INDEX_W + 1;
  localparam PFREE_W = INDEX_W + 2;  // free cells of a pair
  localparam BALANCE_SHIFT = 3;  // a pair more than 1/8 below average is passed over
  localparam [CNT_W-1:0] CELLS_ALL = NUM_CELLS[CNT_W-1:0];
  localparam PUSH_SUM_W = BANK_W + 2;  // up to two pushes a bank
  localparam FLOOR_W = THR_W + 1;
  // The bank count takes pops a cycle late and the flag adds a register, so
  // up to three pops may be unseen when a lossy cell takes a bank.
  localparam [FLOOR_W-1:0] FLOOR_MARGIN = 2;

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
  input wire [P*NUM_BANKS-1:0] log_ret_bank;  // one-hot
  input wire [THR_W-1:0] free_lossy_floor;

  output reg [REF_LANES-1:0] ing_adm_ref_valid;
  output reg [REF_LANES*PORT_W-1:0] ing_adm_ref_port;
  output reg [REF_LANES*CLASS_W-1:0] ing_adm_ref_class;

  input wire [NUM_BANKS-1:0] free_bank_pop;
  output wire [NUM_BANKS-1:0] free_bank_avail;
  output wire [NUM_BANKS*INDEX_W-1:0] free_bank_head;
  output reg [NUM_PAIRS-1:0] free_pair_low;
  output reg [NUM_PAIRS-1:0] free_pair_pref_hi;
  output reg [NUM_BANKS-1:0] free_bank_above;  // more free cells than the lossy floor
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
  wire [O-1:0] src_pop;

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

  // OUTPUT ARBITRATION
  // Each bank takes one output free a cycle on lane 1, the first requester
  // from a position that steps every cycle, so no grant feeds back.
  localparam OUT_POS_W = $clog2(O);
  localparam integer OUT_LAST_NUM = O - 1;
  localparam [OUT_POS_W-1:0] OUT_LAST = OUT_LAST_NUM[OUT_POS_W-1:0];

  reg [OUT_POS_W-1:0] out_pos_q;
  reg [O-1:0] out_mask_q;  // outputs at or after the position

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pos_q  <= {OUT_POS_W{1'b0}};
      out_mask_q <= {O{1'b1}};
    end else begin
      out_pos_q  <= (out_pos_q == OUT_LAST) ? {OUT_POS_W{1'b0}} : out_pos_q + 1'b1;
      out_mask_q <= (out_pos_q == OUT_LAST) ? {O{1'b1}} : {out_mask_q[O-2:0], 1'b0};
    end
  end

  // The ORs of the bits below each position are a prefix tree.
  function [O-1:0] lowest;
    input [O-1:0] bits;
    reg [O-1:0] below;
    integer d;
    begin
      below = bits;
      for (d = 1; d < O; d = d * 2) begin
        below = below | (below << d);
      end
      lowest = bits & ~(below << 1);
    end
  endfunction

  function [O-1:0] first_cyclic;
    input [O-1:0] req;
    input [O-1:0] mask;
    begin
      first_cyclic = (|(req & mask)) ? lowest(req & mask) : lowest(req);
    end
  endfunction

  wire [NUM_BANKS*O-1:0] bank_grant;
  wire [NUM_BANKS*LIST_W-1:0] bank_count;
  reg [2*NUM_BANKS-1:0] retq_valid_q;
  reg [2*NUM_BANKS*INDEX_W-1:0] retq_index_q;

  // PUSH LANES
  // Lane 0 takes the log that returns to the bank, at most one because a bank
  // is written at most once a cycle. Lane 1 takes the granted output.
  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      reg [O-1:0] out_req;
      reg log_valid;
      reg [INDEX_W-1:0] lane0_index;
      reg [INDEX_W-1:0] lane1_index;
      integer i;

      always @(*) begin
        for (i = 0; i < O; i = i + 1) begin
          out_req[i] = rd_valid[i] && rd_head_bank[i*NUM_BANKS+b];
        end
      end

      wire [O-1:0] grant1 = first_cyclic(out_req, out_mask_q);

      assign bank_grant[b*O+:O] = grant1;

      always @(*) begin
        log_valid   = 1'b0;
        lane0_index = {INDEX_W{1'b0}};
        lane1_index = {INDEX_W{1'b0}};
        for (i = 0; i < P; i = i + 1) begin
          log_valid = log_valid | log_ret_bank[i*NUM_BANKS+b];
          lane0_index = lane0_index |
              ({INDEX_W{log_ret_bank[i*NUM_BANKS+b]}} & log_ret_cell[i*CELL_W+:INDEX_W]);
        end
        for (i = 0; i < O; i = i + 1) begin
          lane1_index = lane1_index | ({INDEX_W{grant1[i]}} & rd_head[i*SRC_W+:INDEX_W]);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          retq_valid_q[2*b+:2] <= 2'b00;
        end else begin
          retq_valid_q[2*b+:2] <= {|grant1, log_valid};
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

  // OUTPUT POP
  generate
    for (s = 0; s < O; s = s + 1) begin : g_pop
      reg granted;
      integer j;
      always @(*) begin
        granted = 1'b0;
        for (j = 0; j < NUM_BANKS; j = j + 1) begin
          granted = granted | bank_grant[j*O+s];
        end
      end
      assign src_pop[s] = granted;
    end
  endgenerate

  // REFUNDS
  // Lane s carries the cell of output s, and lane O + p that of the log of
  // port p, in the cycle its index reaches the free list.
  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_adm_ref_valid <= {REF_LANES{1'b0}};
    end else begin
      ing_adm_ref_valid <= {log_ret_valid, src_pop};
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < O; r = r + 1) begin
      ing_adm_ref_port[r*PORT_W+:PORT_W]    <= rd_head[r*SRC_W+CELL_W+:PORT_W];
      ing_adm_ref_class[r*CLASS_W+:CLASS_W] <= rd_head[r*SRC_W+CELL_W+PORT_W+:CLASS_W];
    end
    for (r = 0; r < P; r = r + 1) begin
      ing_adm_ref_port[(O+r)*PORT_W+:PORT_W]    <= r[PORT_W-1:0];
      ing_adm_ref_class[(O+r)*CLASS_W+:CLASS_W] <= log_ret_class[r*CLASS_W+:CLASS_W];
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

  // LOSSY FLOOR
  reg [FLOOR_W-1:0] floor_q;
  integer f;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_q         <= {FLOOR_W{1'b1}};
      free_bank_above <= {NUM_BANKS{1'b0}};
    end else begin
      floor_q <= {1'b0, free_lossy_floor} + FLOOR_MARGIN;
      for (f = 0; f < NUM_BANKS; f = f + 1) begin
        free_bank_above[f] <= ({{(FLOOR_W - LIST_W) {1'b0}}, bank_count[f*LIST_W+:LIST_W]} > floor_q);
      end
    end
  end

endmodule
