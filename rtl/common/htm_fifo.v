// Synchronous flop FIFO with first-word fall-through output.
module htm_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter WRITE_AHEAD = 0  // write the free slot in every cycle that is not full
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push,
    input  wire [          WIDTH-1:0] push_data,
    input  wire                       pop,
    output wire [          WIDTH-1:0] pop_data,
    output wire                       empty,
    output wire                       full,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [PTR_W-1:0] LAST_PTR = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH[CNT_W-1:0];

  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];
  reg [PTR_W-1:0] fifo_wr_ptr;
  reg [PTR_W-1:0] fifo_rd_ptr;
  reg [CNT_W-1:0] fifo_count;

  wire fifo_push = push && !full;
  wire fifo_pop = pop && !empty;

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_count  <= {CNT_W{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == LAST_PTR) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == LAST_PTR) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
      end
      fifo_count <= fifo_count + {{(CNT_W - 1) {1'b0}}, fifo_push} - {{(CNT_W - 1) {1'b0}}, fifo_pop};
    end
  end

  // STORAGE
  // With WRITE_AHEAD the slot at the write pointer holds no entry unless the FIFO is full, so it is
  // written in every cycle that is not full, which keeps the push off the write enables.
  wire fifo_write = (WRITE_AHEAD != 0) ? !full : fifo_push;

  always @(posedge clk) begin
    if (fifo_write) begin
      fifo_mem[fifo_wr_ptr] <= push_data;
    end
  end

  assign pop_data = fifo_mem[fifo_rd_ptr];
  assign empty    = (fifo_count == {CNT_W{1'b0}});
  assign full     = (fifo_count == FULL_COUNT);
  assign count    = fifo_count;

endmodule
