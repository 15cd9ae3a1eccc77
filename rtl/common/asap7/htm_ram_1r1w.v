// Two-port RAM wrapper for ASAP7 synthesis, built from fakeregfile macros.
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

  localparam NUM_SHAPES = 3;

  // MACRO SHAPES
  // Sizes are the platform LEF outlines in units of 10 nm.
  function integer shape_depth(input integer shape);
    case (shape)
      0: shape_depth = 128;
      1: shape_depth = 64;
      default: shape_depth = 32;
    endcase
  endfunction

  function integer shape_width(input integer shape);
    case (shape)
      0: shape_width = 64;
      1: shape_width = 64;
      default: shape_width = 46;
    endcase
  endfunction

  function integer shape_outline_x(input integer shape);
    case (shape)
      0: shape_outline_x = 836;
      1: shape_outline_x = 836;
      default: shape_outline_x = 608;
    endcase
  endfunction

  function integer shape_outline_y(input integer shape);
    case (shape)
      0: shape_outline_y = 3360;
      1: shape_outline_y = 2800;
      default: shape_outline_y = 1680;
    endcase
  endfunction

  `include "htm_ram_shape.vh"

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops

      // FLOP ARRAY
      // A read of the address written in the same cycle returns the old word.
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

    end else begin : g_macros

      htm_ram_1r1w_tiles #(
          .DEPTH      (DEPTH),
          .WIDTH      (WIDTH),
          .MACRO_DEPTH(shape_depth(SHAPE)),
          .MACRO_WIDTH(shape_width(SHAPE))
      ) u_tiles (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );

    end
  endgenerate

endmodule
