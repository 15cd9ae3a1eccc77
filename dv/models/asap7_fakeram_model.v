// Behaviour of an ASAP7 fakeram macro: one port, one-cycle read, output unknown after any other cycle.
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

  // The output is unknown after a write or an idle cycle. On a write the platform model returns the
  // old word, but no user may rely on that.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
