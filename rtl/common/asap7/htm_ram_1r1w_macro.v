// One ASAP7 fakeregfile macro of the requested shape behind uniform ports.
module htm_ram_1r1w_macro #(
    parameter MACRO_DEPTH = 128,
    parameter MACRO_WIDTH = 64
) (
    input  wire                           clk,
    input  wire                           wr_en,
    input  wire [$clog2(MACRO_DEPTH)-1:0] wr_addr,
    input  wire [        MACRO_WIDTH-1:0] wr_data,
    input  wire                           rd_en,
    input  wire [$clog2(MACRO_DEPTH)-1:0] rd_addr,
    output wire [        MACRO_WIDTH-1:0] rd_data
);

  // Every write is a whole word, so the bit mask is tied high.
  wire [MACRO_WIDTH-1:0] macro_mask = {MACRO_WIDTH{1'b1}};

  generate
    if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_128x64
      fakeregfile_128x64 u_ram (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (macro_mask)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 64) begin : g_64x64
      fakeregfile_64x64 u_ram (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (macro_mask)
      );
    end else begin : g_32x46
      fakeregfile_32x46 u_ram (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (macro_mask)
      );
    end
  endgenerate

endmodule
