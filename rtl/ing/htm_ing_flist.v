// Free list of one bank, two pushes and one pop a cycle, returned indices kept in pairs.
module htm_ing_flist (
    clk,
    rst_n,
    flist_pop,
    flist_avail,
    flist_head,
    flist_push_valid,
    flist_push_index,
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
  localparam WORD_DEPTH = BANK_DEPTH / 2;  // two indices a RAM word
  localparam WORD_PTR_W = INDEX_W - 1;
  localparam [LIST_W-1:0] LIST_FULL = BANK_DEPTH[LIST_W-1:0];
  localparam CACHE_DEPTH = 8;
  localparam CACHE_PTR_W = 3;
  localparam CACHE_CNT_W = 4;
  localparam [CACHE_CNT_W-1:0] CACHE_FILL_MAX = CACHE_DEPTH - 2;  // two kept for a RAM word in flight
  localparam [CACHE_CNT_W-1:0] REFILL_LEVEL = 3;  // by the count before the last pop

  input wire clk;
  input wire rst_n;

  input wire flist_pop;
  output wire flist_avail;
  output wire [INDEX_W-1:0] flist_head;
  input wire [1:0] flist_push_valid;
  input wire [2*INDEX_W-1:0] flist_push_index;
  output reg [LIST_W-1:0] flist_count;  // free cells of the bank, pops a cycle late
  output wire flist_ram_wr;
  output wire flist_ram_rd;
  output wire [LIST_W-1:0] flist_ram_count;  // RAM words in use

  // STATE
  reg [LIST_W-1:0] fresh_q;  // next never-used index, before a pending pop
  reg fresh_pend_q;  // a never-used index was popped last cycle
  reg [WORD_PTR_W-1:0] ram_wr_ptr_q;
  reg [WORD_PTR_W-1:0] ram_rd_ptr_q;
  reg ram_landing_q;  // RAM word arrives this cycle
  reg odd_valid_q;  // a returned index waiting for a partner
  reg [INDEX_W-1:0] odd_index_q;
  reg [INDEX_W-1:0] cache_q[0:CACHE_DEPTH-1];
  reg [CACHE_PTR_W-1:0] cache_rd_q;
  reg [CACHE_CNT_W-1:0] cache_count_q;  // entries before the pop of last cycle
  reg cache_pop_q;
  reg [CACHE_PTR_W-1:0] cache_wr_q;

  wire [2*INDEX_W-1:0] ram_rdata;
  wire [INDEX_W-1:0] in0 = flist_push_index[0+:INDEX_W];
  wire [INDEX_W-1:0] in1 = flist_push_index[INDEX_W+:INDEX_W];
  wire [1:0] in_count = {1'b0, flist_push_valid[0]} + {1'b0, flist_push_valid[1]};
  // The pop arrives late in the cycle, so the cache count takes it a cycle
  // later. The room checks use the count without that pop, which can only
  // understate the room, and only the empty flag corrects for it.
  wire [CACHE_CNT_W-1:0] cache_count = cache_count_q - {{(CACHE_CNT_W - 1) {1'b0}}, cache_pop_q};
  wire cache_empty = (cache_count_q == {CACHE_CNT_W{1'b0}}) ||
      ((cache_count_q == {{(CACHE_CNT_W - 1) {1'b0}}, 1'b1}) && cache_pop_q);

  // POP
  // Returned indices go out first. The never-used counter steps a cycle after
  // its pop, so the pop only sets a flag and the index on offer comes from flops.
  wire [LIST_W-1:0] fresh_now = fresh_q + {{INDEX_W{1'b0}}, fresh_pend_q};
  wire fresh_left = (fresh_now != LIST_FULL);
  wire cache_pop = flist_pop && !cache_empty;
  wire fresh_pop = flist_pop && cache_empty;

  assign flist_avail = !cache_empty || fresh_left;
  // The read pointer takes the pop a cycle late as well.
  wire [CACHE_PTR_W-1:0] cache_rd = cache_rd_q + {{(CACHE_PTR_W - 1) {1'b0}}, cache_pop_q};

  assign flist_head = cache_empty ? fresh_now[INDEX_W-1:0] : cache_q[cache_rd];

  // PUSH ROUTING
  // Pushes go straight into the cache while it has room, the waiting odd index
  // with them. Otherwise they are paired with each other or with the odd index
  // and written to the RAM as one word. A landing RAM word takes the cache
  // write for its cycle.
  // The room checks of the count are registered flags, worked out from the
  // count as it is loaded, so the pushes meet only a select.
  reg [2:0] room_q;  // room_q[k]: k more entries stay within CACHE_FILL_MAX
  reg refill_ok_q;
  wire room_in = flist_push_valid[1] ? (flist_push_valid[0] ? room_q[2] : room_q[1]) :
                                       (flist_push_valid[0] ? room_q[1] : room_q[0]);
  wire room_in_odd = (in_count == 2'd0) ? room_q[1] : room_q[2];
  wire odd_along = odd_valid_q && (in_count != 2'd2) && !ram_landing_q && room_in_odd;
  wire direct = !ram_landing_q && room_in;
  wire pair_in = !direct && (in_count == 2'd2);
  wire pair_odd = !direct && (in_count == 2'd1) && odd_valid_q;
  wire odd_keep = !direct && (in_count == 2'd1) && !odd_valid_q;
  wire [INDEX_W-1:0] in_one = flist_push_valid[0] ? in0 : in1;

  // CACHE WRITE
  reg [1:0] cache_wr_count;
  reg [INDEX_W-1:0] cache_wr0;
  reg [INDEX_W-1:0] cache_wr1;

  always @(*) begin
    cache_wr_count = 2'd0;
    cache_wr0 = ram_rdata[0+:INDEX_W];
    cache_wr1 = ram_rdata[INDEX_W+:INDEX_W];
    if (ram_landing_q) begin
      cache_wr_count = 2'd2;
    end else if (direct) begin
      cache_wr_count = in_count + {1'b0, odd_along};
      if (in_count == 2'd2) begin
        cache_wr0 = in0;
        cache_wr1 = in1;
      end else if (in_count == 2'd1) begin
        cache_wr0 = in_one;
        cache_wr1 = odd_index_q;
      end else begin
        cache_wr0 = odd_index_q;
        cache_wr1 = odd_index_q;
      end
    end
  end

  // RAM PORT
  // A pair write goes first. A refill read waits for a cycle without one. The
  // word count takes the reads and writes a cycle late, so they leave the
  // adder off the push decision.
  reg ram_wr_q;
  reg ram_rd_q;
  reg [LIST_W-1:0] ram_count_q;
  wire [LIST_W-1:0] ram_words = ram_count_q + {{INDEX_W{1'b0}}, ram_wr_q} -
      {{INDEX_W{1'b0}}, ram_rd_q};

  assign flist_ram_count = ram_words;
  wire [2*INDEX_W-1:0] ram_wdata = pair_in ? {in1, in0} : {in_one, odd_index_q};

  assign flist_ram_wr = pair_in || pair_odd;
  assign flist_ram_rd = !flist_ram_wr && (ram_words != {LIST_W{1'b0}}) && refill_ok_q;

  htm_ram_sp #(
      .DEPTH(WORD_DEPTH),
      .WIDTH(2 * INDEX_W)
  ) u_ram (
      .clk  (clk),
      .en   (flist_ram_wr || flist_ram_rd),
      .we   (flist_ram_wr),
      .addr (flist_ram_wr ? ram_wr_ptr_q : ram_rd_ptr_q),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // CACHE
  wire [CACHE_PTR_W-1:0] cache_wr_ptr = cache_wr_q;
  wire [CACHE_PTR_W-1:0] cache_wr_ptr1 = cache_wr_q + 1'b1;

  always @(posedge clk) begin
    if (cache_wr_count != 2'd0) begin
      cache_q[cache_wr_ptr] <= cache_wr0;
    end
    if (cache_wr_count == 2'd2) begin
      cache_q[cache_wr_ptr1] <= cache_wr1;
    end
  end

  always @(posedge clk) begin
    if (odd_keep) begin
      odd_index_q <= in_one;
    end
  end

  // COUNTERS AND POINTERS
  // The free count takes the pop a cycle later too.
  reg pop_q;
  wire [CACHE_CNT_W-1:0] cache_count_next = cache_count + {2'b00, cache_wr_count};


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q       <= {LIST_W{1'b0}};
      fresh_pend_q  <= 1'b0;
      ram_wr_ptr_q  <= {WORD_PTR_W{1'b0}};
      ram_rd_ptr_q  <= {WORD_PTR_W{1'b0}};
      ram_landing_q <= 1'b0;
      odd_valid_q   <= 1'b0;
      cache_rd_q    <= {CACHE_PTR_W{1'b0}};
      cache_count_q <= {CACHE_CNT_W{1'b0}};
      refill_ok_q   <= 1'b1;
      room_q        <= 3'b111;
      cache_pop_q   <= 1'b0;
      cache_wr_q    <= {CACHE_PTR_W{1'b0}};
      pop_q         <= 1'b0;
      ram_count_q   <= {LIST_W{1'b0}};
      ram_wr_q      <= 1'b0;
      ram_rd_q      <= 1'b0;
      flist_count   <= LIST_FULL;
    end else begin
      fresh_q       <= fresh_now;
      fresh_pend_q  <= fresh_pop;
      ram_landing_q <= flist_ram_rd;
      odd_valid_q   <= odd_keep || (odd_valid_q && !odd_along && !pair_odd);
      if (flist_ram_wr) begin
        ram_wr_ptr_q <= ram_wr_ptr_q + 1'b1;
      end
      if (flist_ram_rd) begin
        ram_rd_ptr_q <= ram_rd_ptr_q + 1'b1;
      end
      cache_rd_q <= cache_rd;
      cache_count_q <= cache_count_next;
      refill_ok_q <= (cache_count_next + {2'b00, flist_ram_rd, 1'b0}) <= REFILL_LEVEL;
      room_q <= {
        cache_count_next <= CACHE_FILL_MAX - 3'd2,
        cache_count_next <= CACHE_FILL_MAX - 3'd1,
        cache_count_next <= CACHE_FILL_MAX
      };
      cache_pop_q <= cache_pop;
      cache_wr_q <= cache_wr_q + {1'b0, cache_wr_count};
      pop_q <= flist_pop;
      ram_wr_q <= flist_ram_wr;
      ram_rd_q <= flist_ram_rd;
      ram_count_q <= ram_words;
      flist_count <= flist_count + {{(LIST_W - 2) {1'b0}}, in_count} -
          {{(LIST_W - 1) {1'b0}}, pop_q};
    end
  end

endmodule
