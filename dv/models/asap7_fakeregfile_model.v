// Behaviour of an ASAP7 fakeregfile macro: one read and one write port, bit write mask.
module asap7_fakeregfile_model #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input  wire                     rclk,
    input  wire                     wclk,
    input  wire                     ren_in,
    input  wire [$clog2(DEPTH)-1:0] raddr_in,
    output reg  [        WIDTH-1:0] rdata_out,
    input  wire                     wen_in,
    input  wire [$clog2(DEPTH)-1:0] waddr_in,
    input  wire [        WIDTH-1:0] wdata_in,
    input  wire [        WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // A read of the word written at the same edge returns the old word. The output is unknown after a
  // cycle without a read, as in the platform model.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

endmodule
