// Single-port RAM built from rows and columns of one fakeram macro shape.
module htm_ram_sp_tiles #(
    parameter DEPTH       = 2048,
    parameter WIDTH       = 512,
    parameter MACRO_DEPTH = 256,
    parameter MACRO_WIDTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * MACRO_WIDTH;
  localparam ROW_SLOTS = 1 << ROW_W;  // the row mux spans every code of the row select

  // ADDRESS SPLIT
  wire [MACRO_ADDR_W-1:0] tile_addr;
  wire [       ROW_W-1:0] tile_row;

  generate
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign tile_addr = addr[MACRO_ADDR_W-1:0];
      assign tile_row  = addr[ADDR_W-1:MACRO_ADDR_W];
    end else if (ADDR_W == MACRO_ADDR_W) begin : g_one_row
      assign tile_addr = addr;
      assign tile_row  = {ROW_W{1'b0}};
    end else begin : g_short
      assign tile_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
      assign tile_row  = {ROW_W{1'b0}};
    end
  endgenerate

  // READ ROW
  // The read data is defined only in the cycle after a read, so the row is taken in every cycle.
  reg [ROW_W-1:0] tile_row_q;

  always @(posedge clk) begin
    tile_row_q <= tile_row;
  end

  // MACRO ARRAY
  wire [PAD_W-1:0] tile_wdata;
  wire [PAD_W-1:0] tile_rdata [0:ROW_SLOTS-1];

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign tile_wdata = {{(PAD_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_no_pad
      assign tile_wdata = wdata;
    end
  endgenerate

  genvar row;
  genvar col;
  generate
    for (row = ROWS; row < ROW_SLOTS; row = row + 1) begin : g_no_row
      assign tile_rdata[row] = {PAD_W{1'b0}};
    end

    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [ROW_W-1:0] ROW_ID = row;

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        htm_ram_sp_macro #(
            .MACRO_DEPTH(MACRO_DEPTH),
            .MACRO_WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk  (clk),
            .ce   (en && (tile_row == ROW_ID)),
            .we   (we),
            .addr (tile_addr),
            .wdata(tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata(tile_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  endgenerate

  // OUTPUT
  // Pad columns above WIDTH are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] tile_rdata_sel = tile_rdata[tile_row_q];
  /* verilator lint_on UNUSEDSIGNAL */

  assign rdata = tile_rdata_sel[WIDTH-1:0];

endmodule
