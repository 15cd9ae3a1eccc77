// Remap shadow table of the register block, with the readback of both copies.
module htm_csr_tbl (
    clk,
    rst_n,
    tbl_wr_remap,
    tbl_wr_dest,
    tbl_wdata,
    tbl_strb,
    tbl_rd_dest,
    csr_remap_shadow,
    sched_act_remap,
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

  localparam WORD_W = 32;
  localparam REMAP_W = NUM_DESTS * ROW_W;

  input wire clk;
  input wire rst_n;
  input wire tbl_wr_remap;
  input wire [ROW_W-1:0] tbl_wr_dest;  // access-phase address
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WORD_W-1:0] tbl_wdata;  // only the row field is kept
  input wire [3:0] tbl_strb;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ROW_W-1:0] tbl_rd_dest;  // setup-phase address
  output reg [REMAP_W-1:0] csr_remap_shadow;
  input wire [REMAP_W-1:0] sched_act_remap;
  output wire [WORD_W-1:0] tbl_rd_remap;
  output wire [WORD_W-1:0] tbl_rd_remap_act;

  genvar gd;

  // REMAP SHADOW
  // The row field lies in byte lane 0, so a write without that lane changes nothing.
  generate
    for (gd = 0; gd < NUM_DESTS; gd = gd + 1) begin : g_remap
      localparam [31:0] DEST_WORD = gd;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_remap_shadow[gd*ROW_W+:ROW_W] <= DEST_WORD[ROW_W-1:0];
        end else if (tbl_wr_remap && tbl_strb[0] && (tbl_wr_dest == gd)) begin
          csr_remap_shadow[gd*ROW_W+:ROW_W] <= tbl_wdata[ROW_W-1:0];
        end
      end
    end
  endgenerate

  assign tbl_rd_remap = {{(WORD_W - ROW_W) {1'b0}}, csr_remap_shadow[tbl_rd_dest*ROW_W+:ROW_W]};
  assign tbl_rd_remap_act = {{(WORD_W - ROW_W) {1'b0}}, sched_act_remap[tbl_rd_dest*ROW_W+:ROW_W]};

endmodule
