// Two-port RAM wrapper, one read and one write port, one-cycle read latency.
module htm_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  // BEHAVIOURAL ARRAY
  // A read of the address written in the same cycle returns the old word.
  // Users take the word only in the cycle after its read, because the macros drive unknown data
  // after any other cycle.
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_q;

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data_q <= mem[rd_addr];
    end
  end

  assign rd_data = rd_data_q;

endmodule
