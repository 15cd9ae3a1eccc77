// Behaviour of an ASAP7 fakeram macro: one port, one-cycle read, output held between reads.
module asap7_fakeram_model #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     ce_in,
    input  wire                     we_in,
    input  wire [$clog2(DEPTH)-1:0] addr_in,
    input  wire [        WIDTH-1:0] wd_in,
    output reg  [        WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // The output keeps the last word read through writes and idle cycles.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
