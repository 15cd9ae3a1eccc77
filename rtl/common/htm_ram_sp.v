// Single-port RAM wrapper with one-cycle read latency.
module htm_ram_sp #(
    parameter DEPTH = 2048,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  // BEHAVIOURAL ARRAY
  // Synthesis replaces this body through the macro map in the synthesis script.
  // Users take the word only in the cycle after its read, because the macros drive unknown data
  // after any other cycle.
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata_q <= mem[addr];
      end
    end
  end

  assign rdata = rdata_q;

endmodule
