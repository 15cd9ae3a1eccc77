// Both schedule copies in one RAM, with the register port, the slot reads and the copy after a flip.
module htm_sched_tbl (
    clk,
    rst_n,
    csr_sch_rd,
    csr_sch_addr,
    csr_sch_wr,
    csr_sch_wdata,
    csr_sch_strb,
    sched_csr_rdata,
    sched_csr_busy,
    tbl_flip,
    tbl_active,
    tbl_fetch_rd,
    tbl_fetch_half,
    tbl_fetch_slot,
    tbl_fetch_grant,
    tbl_fetch_entry,
    tbl_shadow_slot0
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  // The shared layout file declares constants that this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam P = NUM_PORTS;
  localparam ENTRY_W = SLOT_ENTRY_W;
  localparam RAM_WORD_W = 2 * ENTRY_W;  // one RAM word holds an even and an odd slot
  localparam NUM_SLOT_PAIRS = NUM_SLOTS / 2;
  localparam PAIR_SEL_W = SLOT_W - 1;
  localparam RAM_DEPTH = 2 * NUM_SLOT_PAIRS;
  localparam RAM_ADDR_W = SLOT_W;
  localparam WORD_W = 32;
  localparam WORD_SEL_W = 5;
  localparam SCH_ADDR_W = 1 + SLOT_W + WORD_SEL_W;  // {active copy, slot, word}
  localparam ENTRY_VALID_BIT = 31;
  localparam [31:0] SLOT_PAIRS_WORD = NUM_SLOT_PAIRS;
  localparam [PAIR_SEL_W:0] LAST_PAIR = SLOT_PAIRS_WORD[PAIR_SEL_W:0];

  input wire clk;
  input wire rst_n;
  input wire csr_sch_rd;  // read the word now, data in the next cycle
  input wire [SCH_ADDR_W-1:0] csr_sch_addr;
  input wire csr_sch_wr;  // merge into the word read in the previous cycle
  input wire [WORD_W-1:0] csr_sch_wdata;
  input wire [3:0] csr_sch_strb;
  output wire [WORD_W-1:0] sched_csr_rdata;
  output wire sched_csr_busy;
  input wire tbl_flip;
  output wire tbl_active;
  input wire tbl_fetch_rd;
  input wire tbl_fetch_half;
  input wire [SLOT_W-1:0] tbl_fetch_slot;
  output wire tbl_fetch_grant;
  output wire [ENTRY_W-1:0] tbl_fetch_entry;
  output reg [ENTRY_W-1:0] tbl_shadow_slot0;

  // STATE
  reg active_q;
  reg copy_busy_q;
  reg [PAIR_SEL_W:0] copy_ptr_q;
  reg [2*NUM_SLOTS-1:0] slot_written_q;  // {half, slot}, a slot never written reads zero

  // READ STAGE
  // The register address and the address of a slot read or copy are kept apart and picked in the
  // data cycle, so the late register request drives no address flop.
  reg rd_apb_q;
  reg rd_copy_q;
  reg rd_apb_half_q;
  reg [SLOT_W-1:0] rd_apb_slot_q;
  reg rd_own_half_q;
  reg [SLOT_W-1:0] rd_own_slot_q;
  reg [WORD_SEL_W-1:0] rd_word_q;

  integer u;

  // READ PORT
  // Register accesses come first because they have no wait state to spare, then slot reads,
  // then the copy. Register accesses leave at least every other cycle to the others.
  wire apb_half = csr_sch_addr[SCH_ADDR_W-1] ? active_q : !active_q;
  wire [SLOT_W-1:0] apb_slot = csr_sch_addr[WORD_SEL_W+:SLOT_W];
  wire fetch_go = tbl_fetch_rd && !csr_sch_rd;
  wire copy_go = copy_busy_q && (copy_ptr_q != LAST_PAIR) && !csr_sch_rd && !tbl_fetch_rd;
  wire own_half = tbl_fetch_rd ? tbl_fetch_half : active_q;
  wire [SLOT_W-1:0] own_slot = tbl_fetch_rd ? tbl_fetch_slot : {copy_ptr_q[PAIR_SEL_W-1:0], 1'b0};
  wire rd_half = csr_sch_rd ? apb_half : own_half;
  wire [PAIR_SEL_W-1:0] rd_pair = csr_sch_rd ? apb_slot[SLOT_W-1:1] : own_slot[SLOT_W-1:1];
  wire rd_en = csr_sch_rd || fetch_go || copy_go;
  wire [RAM_ADDR_W-1:0] rd_addr = {rd_half, rd_pair};

  assign tbl_fetch_grant = fetch_go;

  // The register read flag loads in every cycle, reset included, as the decode flops of the
  // register block do, so a read set up in the last cycle of reset returns its word.
  always @(posedge clk) begin
    rd_apb_q      <= csr_sch_rd;
    rd_apb_half_q <= apb_half;
    rd_apb_slot_q <= apb_slot;
    rd_own_half_q <= own_half;
    rd_own_slot_q <= own_slot;
    rd_word_q     <= csr_sch_addr[WORD_SEL_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_copy_q <= 1'b0;
    end else begin
      rd_copy_q <= copy_go;
    end
  end

  // RAM
  wire [RAM_WORD_W-1:0] ram_rd_data;
  wire ram_wr_en;
  wire [RAM_ADDR_W-1:0] ram_wr_addr;
  wire [RAM_WORD_W-1:0] ram_wr_data;

  htm_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WORD_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(ram_rd_data)
  );

  // READ DATA
  wire rd_half_sel = rd_apb_q ? rd_apb_half_q : rd_own_half_q;
  wire [SLOT_W-1:0] rd_slot_sel = rd_apb_q ? rd_apb_slot_q : rd_own_slot_q;
  wire [PAIR_SEL_W-1:0] rd_apb_pair = rd_apb_slot_q[SLOT_W-1:1];
  wire [PAIR_SEL_W-1:0] rd_own_pair = rd_own_slot_q[SLOT_W-1:1];
  wire [PAIR_SEL_W-1:0] rd_pair_sel = rd_slot_sel[SLOT_W-1:1];
  wire rd_odd_sel = rd_slot_sel[0];

  // The written flags are looked up in the data cycle. A write between the read and this
  // lookup can only be one that makes the read stale anyway.
  wire [1:0] rd_written = {
    slot_written_q[{rd_half_sel, rd_pair_sel, 1'b1}],
    slot_written_q[{rd_half_sel, rd_pair_sel, 1'b0}]
  };
  wire [ENTRY_W-1:0] rd_even = rd_written[0] ? ram_rd_data[0+:ENTRY_W] : {ENTRY_W{1'b0}};
  wire [ENTRY_W-1:0] rd_odd = rd_written[1] ? ram_rd_data[ENTRY_W+:ENTRY_W] : {ENTRY_W{1'b0}};
  wire [ENTRY_W-1:0] rd_entry = rd_odd_sel ? rd_odd : rd_even;

  assign tbl_fetch_entry = rd_entry;

  // REGISTER WORD VIEW
  reg [WORD_W-1:0] rd_view;

  always @(*) begin
    rd_view = {WORD_W{1'b0}};
    if (rd_word_q == {WORD_SEL_W{1'b0}}) begin
      rd_view[NS_W-1:0] = rd_entry[NS_W-1:0];
    end
    for (u = 0; u < P; u = u + 1) begin
      if ({27'd0, rd_word_q} == u + 1) begin
        rd_view[ENTRY_VALID_BIT] = rd_entry[NS_W+u*SCHED_ENTRY_W+DEST_W];
        rd_view[DEST_W-1:0] = rd_entry[NS_W+u*SCHED_ENTRY_W+:DEST_W];
      end
    end
  end

  assign sched_csr_rdata = rd_apb_q ? rd_view : {WORD_W{1'b0}};

  // REGISTER WRITE MERGE
  wire [WORD_W-1:0] lane_mask = {
    {8{csr_sch_strb[3]}}, {8{csr_sch_strb[2]}}, {8{csr_sch_strb[1]}}, {8{csr_sch_strb[0]}}
  };
  wire [WORD_W-1:0] wr_merged = (rd_view & ~lane_mask) | (csr_sch_wdata & lane_mask);
  reg [ENTRY_W-1:0] wr_entry;

  always @(*) begin
    wr_entry = rd_entry;
    if (rd_word_q == {WORD_SEL_W{1'b0}}) begin
      wr_entry[NS_W-1:0] = wr_merged[NS_W-1:0];
    end
    for (u = 0; u < P; u = u + 1) begin
      if ({27'd0, rd_word_q} == u + 1) begin
        wr_entry[NS_W+u*SCHED_ENTRY_W+:SCHED_ENTRY_W] = {
          wr_merged[ENTRY_VALID_BIT], wr_merged[DEST_W-1:0]
        };
      end
    end
  end

  // A register write lands only outside the copy, so the two writers never meet.
  wire apb_wr = csr_sch_wr && rd_apb_q && !copy_busy_q;
  wire [RAM_WORD_W-1:0] apb_pair = rd_apb_slot_q[0] ? {wr_entry, rd_even} : {rd_odd, wr_entry};

  assign ram_wr_en   = apb_wr || rd_copy_q;
  assign ram_wr_addr = apb_wr ? {rd_apb_half_q, rd_apb_pair} : {!active_q, rd_own_pair};
  assign ram_wr_data = apb_wr ? apb_pair : {rd_odd, rd_even};

  // COPY AFTER A FLIP
  // Every word of the inactive half is rewritten before the copy ends, so its written flags
  // are all set at the flip.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      copy_busy_q <= 1'b0;
      copy_ptr_q <= {(PAIR_SEL_W + 1) {1'b0}};
      slot_written_q <= {(2 * NUM_SLOTS) {1'b0}};
    end else begin
      if (copy_go) begin
        copy_ptr_q <= copy_ptr_q + 1'b1;
      end
      if (copy_busy_q && (copy_ptr_q == LAST_PAIR) && !rd_copy_q) begin
        copy_busy_q <= 1'b0;
      end
      if (apb_wr) begin
        slot_written_q[{rd_apb_half_q, rd_apb_pair, 1'b0}] <= 1'b1;
        slot_written_q[{rd_apb_half_q, rd_apb_pair, 1'b1}] <= 1'b1;
      end
      if (tbl_flip) begin
        active_q <= !active_q;
        copy_busy_q <= 1'b1;
        copy_ptr_q <= {(PAIR_SEL_W + 1) {1'b0}};
        if (active_q) begin
          slot_written_q[NUM_SLOTS+:NUM_SLOTS] <= {NUM_SLOTS{1'b1}};
        end else begin
          slot_written_q[0+:NUM_SLOTS] <= {NUM_SLOTS{1'b1}};
        end
      end
    end
  end

  // SHADOW SLOT 0
  // Kept in flops for the handback rows of a commit that is decided late.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_shadow_slot0 <= {ENTRY_W{1'b0}};
    end else if (ram_wr_en && (ram_wr_addr[PAIR_SEL_W-1:0] == {PAIR_SEL_W{1'b0}})) begin
      tbl_shadow_slot0 <= ram_wr_data[0+:ENTRY_W];
    end
  end

  assign tbl_active = active_q;
  assign sched_csr_busy = copy_busy_q;

endmodule
