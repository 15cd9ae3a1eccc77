// Two-port RAM built from rows and columns of one fakeregfile macro shape.
module htm_ram_1r1w_tiles #(
    parameter DEPTH       = 2048,
    parameter WIDTH       = 16,
    parameter MACRO_DEPTH = 128,
    parameter MACRO_WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * MACRO_WIDTH;
  localparam ROW_SLOTS = 1 << ROW_W;  // the row mux spans every code of the row select

  // ADDRESS SPLIT
  wire [MACRO_ADDR_W-1:0] tile_wr_addr;
  wire [MACRO_ADDR_W-1:0] tile_rd_addr;
  wire [       ROW_W-1:0] tile_wr_row;
  wire [       ROW_W-1:0] tile_rd_row;

  generate
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign tile_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign tile_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
      assign tile_wr_row  = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign tile_rd_row  = rd_addr[ADDR_W-1:MACRO_ADDR_W];
    end else if (ADDR_W == MACRO_ADDR_W) begin : g_one_row
      assign tile_wr_addr = wr_addr;
      assign tile_rd_addr = rd_addr;
      assign tile_wr_row  = {ROW_W{1'b0}};
      assign tile_rd_row  = {ROW_W{1'b0}};
    end else begin : g_short
      assign tile_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      assign tile_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      assign tile_wr_row  = {ROW_W{1'b0}};
      assign tile_rd_row  = {ROW_W{1'b0}};
    end
  endgenerate

  // READ ROW
  // The read data is defined only in the cycle after a read, so the row is taken in every cycle and
  // the read enable stays off the flop. A RAM of one row needs no row register.
  wire [ROW_W-1:0] tile_rd_row_sel;

  generate
    if (ROWS > 1) begin : g_row_reg
      reg [ROW_W-1:0] tile_rd_row_q;

      always @(posedge clk) begin
        tile_rd_row_q <= tile_rd_row;
      end

      assign tile_rd_row_sel = tile_rd_row_q;
    end else begin : g_row_fixed
      assign tile_rd_row_sel = {ROW_W{1'b0}};
    end
  endgenerate

  // MACRO ARRAY
  wire [PAD_W-1:0] tile_wr_data;
  wire [PAD_W-1:0] tile_rd_data [0:ROW_SLOTS-1];

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign tile_wr_data = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
    end else begin : g_no_pad
      assign tile_wr_data = wr_data;
    end
  endgenerate

  genvar row;
  genvar col;
  generate
    for (row = ROWS; row < ROW_SLOTS; row = row + 1) begin : g_no_row
      assign tile_rd_data[row] = {PAD_W{1'b0}};
    end

    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [ROW_W-1:0] ROW_ID = row;

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        htm_ram_1r1w_macro #(
            .MACRO_DEPTH(MACRO_DEPTH),
            .MACRO_WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk    (clk),
            .wr_en  (wr_en && (tile_wr_row == ROW_ID)),
            .wr_addr(tile_wr_addr),
            .wr_data(tile_wr_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_en  (rd_en && (tile_rd_row == ROW_ID)),
            .rd_addr(tile_rd_addr),
            .rd_data(tile_rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  endgenerate

  // OUTPUT
  // Pad columns above WIDTH are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] tile_rd_data_sel = tile_rd_data[tile_rd_row_sel];
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_data = tile_rd_data_sel[WIDTH-1:0];

endmodule
