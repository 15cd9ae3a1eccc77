// Carry-select adder for the time and room arithmetic of the drain.
module htm_drain_add (
    add_a,
    add_b,
    add_cin,
    add_sum
);

  parameter WIDTH = 34;
  parameter CHUNK = 9;

  localparam NUM_CHUNKS = (WIDTH + CHUNK - 1) / CHUNK;
  localparam PAD_W = NUM_CHUNKS * CHUNK;

  input wire [WIDTH-1:0] add_a;
  input wire [WIDTH-1:0] add_b;  // inverted by the caller for a subtract, with a carry in
  input wire add_cin;
  output wire [WIDTH-1:0] add_sum;

  wire [PAD_W-1:0] pad_a = {{(PAD_W - WIDTH) {1'b0}}, add_a};
  wire [PAD_W-1:0] pad_b = {{(PAD_W - WIDTH) {1'b0}}, add_b};
  wire [PAD_W-1:0] pad_sum;
  wire [NUM_CHUNKS:0] chunk_carry;

  assign chunk_carry[0] = add_cin;

  // CHUNKS
  // Each chunk is summed for both carries at once and the carry chain only selects, because synthesis builds
  // a plain add of this width as one ripple adder.
  genvar i;
  generate
    for (i = 0; i < NUM_CHUNKS; i = i + 1) begin : g_chunk
      wire [CHUNK:0] sum_low = {1'b0, pad_a[i*CHUNK+:CHUNK]} + {1'b0, pad_b[i*CHUNK+:CHUNK]};
      wire [CHUNK:0] sum_high = {1'b0, pad_a[i*CHUNK+:CHUNK]} + {1'b0, pad_b[i*CHUNK+:CHUNK]} +
          {{CHUNK{1'b0}}, 1'b1};
      assign pad_sum[i*CHUNK+:CHUNK] = chunk_carry[i] ? sum_high[CHUNK-1:0] : sum_low[CHUNK-1:0];
      assign chunk_carry[i+1] = chunk_carry[i] ? sum_high[CHUNK] : sum_low[CHUNK];
    end
  endgenerate

  assign add_sum = pad_sum[WIDTH-1:0];

  // The carry out of the top chunk and the padding bits are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire add_unused = chunk_carry[NUM_CHUNKS] ^ (^pad_sum);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
