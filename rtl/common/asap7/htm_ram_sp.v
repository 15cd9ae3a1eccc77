// Single-port RAM wrapper for ASAP7 synthesis, built from fakeram macros.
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

  localparam NUM_SHAPES = 9;

  // MACRO SHAPES
  // Sizes are the platform LEF outlines in units of 10 nm.
  function integer shape_depth(input integer shape);
    case (shape)
      0: shape_depth = 2048;
      1: shape_depth = 256;
      2: shape_depth = 64;
      3: shape_depth = 256;
      4: shape_depth = 256;
      5: shape_depth = 128;
      6: shape_depth = 64;
      7: shape_depth = 64;
      default: shape_depth = 64;
    endcase
  endfunction

  function integer shape_width(input integer shape);
    case (shape)
      0: shape_width = 39;
      1: shape_width = 256;
      2: shape_width = 256;
      3: shape_width = 32;
      4: shape_width = 34;
      5: shape_width = 64;
      6: shape_width = 21;
      7: shape_width = 25;
      default: shape_width = 28;
    endcase
  endfunction

  function integer shape_outline_x(input integer shape);
    case (shape)
      0: shape_outline_x = 2033;
      1: shape_outline_x = 3325;
      2: shape_outline_x = 3325;
      3: shape_outline_x = 836;
      4: shape_outline_x = 893;
      5: shape_outline_x = 1672;
      6: shape_outline_x = 551;
      7: shape_outline_x = 1311;
      default: shape_outline_x = 1463;
    endcase
  endfunction

  function integer shape_outline_y(input integer shape);
    case (shape)
      0: shape_outline_y = 16660;
      1: shape_outline_y = 8400;
      2: shape_outline_y = 4680;
      3: shape_outline_y = 4200;
      4: shape_outline_y = 4200;
      5: shape_outline_y = 2160;
      6: shape_outline_y = 1120;
      7: shape_outline_y = 600;
      default: shape_outline_y = 600;
    endcase
  endfunction

  `include "htm_ram_shape.vh"

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops

      // FLOP ARRAY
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

    end else begin : g_macros

      htm_ram_sp_tiles #(
          .DEPTH      (DEPTH),
          .WIDTH      (WIDTH),
          .MACRO_DEPTH(shape_depth(SHAPE)),
          .MACRO_WIDTH(shape_width(SHAPE))
      ) u_tiles (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );

    end
  endgenerate

endmodule
