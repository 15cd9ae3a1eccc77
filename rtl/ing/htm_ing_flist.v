// Free list of one bank: never-used counter, returned indices in a RAM, head cache and push staging.
module htm_ing_flist (
    clk,
    rst_n,
    flist_pop,
    flist_avail,
    flist_head,
    flist_push,
    flist_push_index,
    flist_can_take,
    flist_count,
    flist_ram_wr,
    flist_ram_rd,
    flist_ram_count
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  localparam LIST_W = INDEX_W + 1;
  localparam [LIST_W-1:0] LIST_FULL = BANK_DEPTH[LIST_W-1:0];
  localparam CACHE_DEPTH = 4;
  localparam CACHE_CNT_W = $clog2(CACHE_DEPTH + 1);
  localparam [CACHE_CNT_W-1:0] CACHE_LIMIT = CACHE_DEPTH;
  localparam STAGE_DEPTH = 2;
  localparam STAGE_CNT_W = $clog2(STAGE_DEPTH + 1);
  localparam [STAGE_CNT_W-1:0] STAGE_LIMIT = STAGE_DEPTH;

  input wire clk;
  input wire rst_n;

  input wire flist_pop;
  output wire flist_avail;
  output wire [INDEX_W-1:0] flist_head;
  input wire flist_push;
  input wire [INDEX_W-1:0] flist_push_index;
  output wire flist_can_take;
  output reg [LIST_W-1:0] flist_count;  // free cells of the bank
  output wire flist_ram_wr;
  output wire flist_ram_rd;
  output reg [LIST_W-1:0] flist_ram_count;

  // STATE
  reg  [     LIST_W-1:0] flist_fresh_q;  // next never-used index, before a pending pop
  reg                    flist_fresh_pend_q;  // a never-used index was popped last cycle
  reg  [    INDEX_W-1:0] flist_wr_ptr_q;
  reg  [    INDEX_W-1:0] flist_rd_ptr_q;
  reg                    flist_rd_pending_q;  // RAM word arrives this cycle

  wire                   cache_empty;
  wire [    INDEX_W-1:0] cache_head;
  wire [CACHE_CNT_W-1:0] cache_count;
  wire                   stage_empty;
  wire [    INDEX_W-1:0] stage_head;
  wire [STAGE_CNT_W-1:0] stage_count;
  wire [    INDEX_W-1:0] ram_rdata;

  // POP
  // Returned indices go out first. The never-used counter serves when the cache is empty.
  // The counter steps a cycle after its pop, so the pop only sets a flag and
  // the index on offer is corrected from flops.
  wire [     LIST_W-1:0] fresh_now = flist_fresh_q + {{INDEX_W{1'b0}}, flist_fresh_pend_q};
  wire                   fresh_left = (fresh_now != LIST_FULL);
  wire                   cache_pop = flist_pop && !cache_empty;
  wire                   fresh_pop = flist_pop && cache_empty;

  assign flist_avail = !cache_empty || fresh_left;
  assign flist_head  = cache_empty ? fresh_now[INDEX_W-1:0] : cache_head;

  // PUSH
  // A free goes straight to the cache when no RAM word lands there this cycle.
  wire direct_push = flist_push && !flist_rd_pending_q && (cache_count < CACHE_LIMIT);
  wire stage_push = flist_push && !direct_push;
  // A refill keeps one cache entry spare for a free in the same cycle, so it
  // does not wait for the free-port arbitration.
  wire [CACHE_CNT_W:0] cache_claim = {1'b0, cache_count} +
      {{CACHE_CNT_W{1'b0}}, flist_rd_pending_q} + 1'b1;

  assign flist_can_take = (stage_count < STAGE_LIMIT);

  // RAM PORT
  // The staged write goes first, and a refill read takes the port otherwise.
  assign flist_ram_wr = !stage_empty;
  assign flist_ram_rd = stage_empty && (flist_ram_count != {LIST_W{1'b0}}) &&
      (cache_claim < {1'b0, CACHE_LIMIT});

  htm_ram_sp #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(INDEX_W)
  ) u_ram (
      .clk  (clk),
      .en   (flist_ram_wr || flist_ram_rd),
      .we   (flist_ram_wr),
      .addr (flist_ram_wr ? flist_wr_ptr_q : flist_rd_ptr_q),
      .wdata(stage_head),
      .rdata(ram_rdata)
  );

  htm_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(CACHE_DEPTH)
  ) u_cache (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (flist_rd_pending_q || direct_push),
      .push_data(flist_rd_pending_q ? ram_rdata : flist_push_index),
      .pop      (cache_pop),
      .pop_data (cache_head),
      .empty    (cache_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // the count covers it
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count    (cache_count)
  );

  htm_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (stage_push),
      .push_data(flist_push_index),
      .pop      (flist_ram_wr),
      .pop_data (stage_head),
      .empty    (stage_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // the count covers it
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count    (stage_count)
  );

  // COUNTERS AND POINTERS
  // The pop arrives late in the cycle, so both count steps are ready before it.
  wire [LIST_W-1:0] flist_count_up = flist_count + 1'b1;
  wire [LIST_W-1:0] flist_count_down = flist_count - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flist_fresh_q      <= {LIST_W{1'b0}};
      flist_fresh_pend_q <= 1'b0;
      flist_wr_ptr_q     <= {INDEX_W{1'b0}};
      flist_rd_ptr_q     <= {INDEX_W{1'b0}};
      flist_rd_pending_q <= 1'b0;
      flist_ram_count    <= {LIST_W{1'b0}};
      flist_count        <= LIST_FULL;
    end else begin
      flist_rd_pending_q <= flist_ram_rd;
      flist_fresh_q      <= fresh_now;
      flist_fresh_pend_q <= fresh_pop;
      if (flist_ram_wr) begin
        flist_wr_ptr_q <= flist_wr_ptr_q + 1'b1;
      end
      if (flist_ram_rd) begin
        flist_rd_ptr_q <= flist_rd_ptr_q + 1'b1;
      end
      flist_ram_count <= flist_ram_count + {{INDEX_W{1'b0}}, flist_ram_wr} -
          {{INDEX_W{1'b0}}, flist_ram_rd};
      if (flist_push && !flist_pop) begin
        flist_count <= flist_count_up;
      end else if (flist_pop && !flist_push) begin
        flist_count <= flist_count_down;
      end
    end
  end

endmodule
