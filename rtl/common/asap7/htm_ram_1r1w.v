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

  localparam FLOP_LIMIT = 4096;  // larger arrays go to macros
  localparam NUM_SHAPES = 3;
  localparam HALO_UM = 4;  // placement halo of 2 um on each side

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

  // Footprint of the whole tiling in um^2, halos included.
  function integer shape_cost(input integer shape, input integer depth, input integer width);
    integer rows;
    integer cols;
    begin
      rows = (depth + shape_depth(shape) - 1) / shape_depth(shape);
      cols = (width + shape_width(shape) - 1) / shape_width(shape);
      shape_cost = rows * cols * ((shape_outline_x(shape) / 100 + HALO_UM + 1) *
                                  (shape_outline_y(shape) / 100 + HALO_UM + 1));
    end
  endfunction

  function integer best_shape(input integer depth, input integer width);
    integer shape;
    begin
      best_shape = 0;
      for (shape = 1; shape < NUM_SHAPES; shape = shape + 1) begin
        if (shape_cost(shape, depth, width) < shape_cost(best_shape, depth, width)) begin
          best_shape = shape;
        end
      end
    end
  endfunction

  localparam SHAPE = best_shape(DEPTH, WIDTH);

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
