// Parallel-prefix adder for the time, room and deficit arithmetic of the drain.
module htm_drain_add (
    add_a,
    add_b,
    add_cin,
    add_sum,
    add_cout
);

  parameter WIDTH = 34;

  localparam LEVELS = (WIDTH > 32) ? 6 : (WIDTH > 16) ? 5 : (WIDTH > 8) ? 4 : (WIDTH > 4) ? 3 : (WIDTH > 2) ? 2 : 1;

  input wire [WIDTH-1:0] add_a;
  input wire [WIDTH-1:0] add_b;  // inverted by the caller for a subtract, with a carry in
  input wire add_cin;
  output wire [WIDTH-1:0] add_sum;
  output wire add_cout;

  // Synthesis builds a written add of this width as a slow carry chain where two of them share it behind a
  // late select, so the carry network is written out as a Kogge-Stone tree of generate and propagate terms.
  wire [WIDTH-1:0] level_gen[0:LEVELS];
  wire [WIDTH-1:0] level_prop[0:LEVELS];
  wire [WIDTH-1:0] half_sum = add_a ^ add_b;

  // the carry in enters as a generate below bit 0
  assign level_gen[0]  = (add_a & add_b) | {{(WIDTH - 1) {1'b0}}, half_sum[0] & add_cin};
  assign level_prop[0] = half_sum;

  genvar l;
  genvar i;
  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      for (i = 0; i < WIDTH; i = i + 1) begin : g_bit
        if (i >= (1 << l)) begin : g_merge
          assign level_gen[l+1][i]  = level_gen[l][i] | (level_prop[l][i] & level_gen[l][i-(1<<l)]);
          assign level_prop[l+1][i] = level_prop[l][i] & level_prop[l][i-(1<<l)];
        end else begin : g_pass
          assign level_gen[l+1][i]  = level_gen[l][i];
          assign level_prop[l+1][i] = level_prop[l][i];
        end
      end
    end
  endgenerate

  assign add_sum  = half_sum ^ {level_gen[LEVELS][WIDTH-2:0], add_cin};
  assign add_cout = level_gen[LEVELS][WIDTH-1];

endmodule
