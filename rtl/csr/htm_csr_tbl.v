// Schedule and remap shadow tables of the register block, with the readback of both copies.
module htm_csr_tbl (
    clk,
    rst_n,
    tbl_wr_sched,
    tbl_wr_remap,
    tbl_addr,
    tbl_wdata,
    tbl_strb,
    csr_sched_shadow,
    csr_remap_shadow,
    sched_act_sched,
    sched_act_remap,
    tbl_rd_sched,
    tbl_rd_sched_act,
    tbl_rd_remap,
    tbl_rd_remap_act
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  // Not every unit uses every shared definition.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam P = NUM_PORTS;
  localparam WORD_W = 32;
  localparam ADDR_W = 11;  // word address within a table, PADDR[12:2]
  localparam SLOT_WORDS = 32;  // 0x80 bytes a slot
  localparam WORD_SEL_W = 5;
  localparam ENTRY_VALID_BIT = 31;
  localparam TABLE_W = NUM_SLOTS * SLOT_ENTRY_W;
  localparam REMAP_W = NUM_DESTS * ROW_W;

  input wire clk;
  input wire rst_n;
  input wire tbl_wr_sched;
  input wire tbl_wr_remap;
  input wire [ADDR_W-1:0] tbl_addr;
  input wire [WORD_W-1:0] tbl_wdata;
  input wire [3:0] tbl_strb;
  output reg [TABLE_W-1:0] csr_sched_shadow;
  output reg [REMAP_W-1:0] csr_remap_shadow;
  input wire [TABLE_W-1:0] sched_act_sched;
  input wire [REMAP_W-1:0] sched_act_remap;
  output wire [WORD_W-1:0] tbl_rd_sched;
  output wire [WORD_W-1:0] tbl_rd_sched_act;
  output wire [WORD_W-1:0] tbl_rd_remap;
  output wire [WORD_W-1:0] tbl_rd_remap_act;

  genvar gs, gw;

  wire [SLOT_W-1:0] addr_slot = tbl_addr[10:5];
  wire [WORD_SEL_W-1:0] addr_word = tbl_addr[4:0];
  wire [ROW_W-1:0] addr_dest = tbl_addr[ROW_W-1:0];

  // BYTE LANES
  wire [WORD_W-1:0] lane_mask = {
    {8{tbl_strb[3]}}, {8{tbl_strb[2]}}, {8{tbl_strb[1]}}, {8{tbl_strb[0]}}
  };
  wire [WORD_W-1:0] sched_merged = (tbl_rd_sched & ~lane_mask) | (tbl_wdata & lane_mask);
  wire [ROW_W-1:0] remap_merged = tbl_strb[0] ? tbl_wdata[ROW_W-1:0] : tbl_rd_remap[ROW_W-1:0];

  // SLOT WORD VIEWS
  function [SLOT_WORDS*WORD_W-1:0] slot_words;
    input [SLOT_ENTRY_W-1:0] slot;
    integer w;
    begin
      slot_words = {(SLOT_WORDS * WORD_W) {1'b0}};
      slot_words[0+:NS_W] = slot[0+:NS_W];
      for (w = 1; w <= P; w = w + 1) begin
        slot_words[w*WORD_W+ENTRY_VALID_BIT] = slot[NS_W+(w-1)*SCHED_ENTRY_W+DEST_W];
        slot_words[w*WORD_W+:DEST_W] = slot[NS_W+(w-1)*SCHED_ENTRY_W+:DEST_W];
      end
    end
  endfunction

  wire [SLOT_ENTRY_W-1:0] sh_slot = csr_sched_shadow[addr_slot*SLOT_ENTRY_W+:SLOT_ENTRY_W];
  wire [SLOT_ENTRY_W-1:0] act_slot = sched_act_sched[addr_slot*SLOT_ENTRY_W+:SLOT_ENTRY_W];
  wire [SLOT_WORDS*WORD_W-1:0] sh_words = slot_words(sh_slot);
  wire [SLOT_WORDS*WORD_W-1:0] act_words = slot_words(act_slot);

  assign tbl_rd_sched = sh_words[addr_word*WORD_W+:WORD_W];
  assign tbl_rd_sched_act = act_words[addr_word*WORD_W+:WORD_W];

  // SCHEDULE SHADOW
  generate
    for (gs = 0; gs < NUM_SLOTS; gs = gs + 1) begin : g_slot
      wire slot_hit = tbl_wr_sched && (addr_slot == gs);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_sched_shadow[gs*SLOT_ENTRY_W+:NS_W] <= {NS_W{1'b0}};
        end else if (slot_hit && (addr_word == 0)) begin
          csr_sched_shadow[gs*SLOT_ENTRY_W+:NS_W] <= sched_merged[NS_W-1:0];
        end
      end

      for (gw = 0; gw < P; gw = gw + 1) begin : g_entry
        localparam ENTRY_LSB = gs * SLOT_ENTRY_W + NS_W + gw * SCHED_ENTRY_W;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            csr_sched_shadow[ENTRY_LSB+:SCHED_ENTRY_W] <= {SCHED_ENTRY_W{1'b0}};
          end else if (slot_hit && (addr_word == gw + 1)) begin
            csr_sched_shadow[ENTRY_LSB+:SCHED_ENTRY_W] <= {
              sched_merged[ENTRY_VALID_BIT], sched_merged[DEST_W-1:0]
            };
          end
        end
      end
    end
  endgenerate

  // REMAP SHADOW
  generate
    for (gs = 0; gs < NUM_DESTS; gs = gs + 1) begin : g_remap
      localparam [31:0] DEST_WORD = gs;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_remap_shadow[gs*ROW_W+:ROW_W] <= DEST_WORD[ROW_W-1:0];
        end else if (tbl_wr_remap && (addr_dest == gs)) begin
          csr_remap_shadow[gs*ROW_W+:ROW_W] <= remap_merged;
        end
      end
    end
  endgenerate

  assign tbl_rd_remap = {{(WORD_W - ROW_W) {1'b0}}, csr_remap_shadow[addr_dest*ROW_W+:ROW_W]};
  assign tbl_rd_remap_act = {{(WORD_W - ROW_W) {1'b0}}, sched_act_remap[addr_dest*ROW_W+:ROW_W]};

endmodule
