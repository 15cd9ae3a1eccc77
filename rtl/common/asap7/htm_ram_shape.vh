// Macro choice of the RAM wrappers, included after their NUM_SHAPES and shape tables.

localparam FLOP_LIMIT = 4096;  // larger arrays go to macros
localparam HALO_UM = 4;  // placement halo of 2 um on each side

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
