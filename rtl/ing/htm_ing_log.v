// Cell log of one ingress port: every stored cell in order, discarded frames read back for return.
module htm_ing_log (
    clk,
    rst_n,
    log_wr_valid,
    log_wr_cell,
    log_end_valid,
    log_end_good,
    log_end_class,
    log_room,
    log_ret_valid,
    log_ret_cell,
    log_ret_class,
    log_ret_bank,
    log_ret_pop,
    log_used
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;
  parameter LOG_DEPTH = 512;
  parameter RQ_DEPTH = 8;

  // Not every unit uses every shared definition.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LOG_W = $clog2(LOG_DEPTH);
  localparam PTR_W = LOG_W + 1;  // one wrap bit
  localparam RANGE_W = 2 * PTR_W + CLASS_W;  // {class, end, start}
  localparam RQ_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam OUT_DEPTH = 4;
  localparam OUT_PTR_W = 2;
  localparam OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam [PTR_W-1:0] USED_MAX = LOG_DEPTH - 2;  // two stores are decided before the room flag sees them
  localparam [RQ_CNT_W:0] RQ_MAX = RQ_DEPTH - 2;
  localparam [OUT_CNT_W-1:0] OUT_ISSUE_MAX = OUT_DEPTH - 1;
  localparam RET_W = CELL_W + CLASS_W;

  input wire clk;
  input wire rst_n;

  input wire log_wr_valid;
  input wire [CELL_W-1:0] log_wr_cell;
  input wire log_end_valid;  // a frame that stored cells ended, with or after the last write
  input wire log_end_good;  // enqueued, so its entries are released
  input wire [CLASS_W-1:0] log_end_class;
  output reg log_room;

  output wire log_ret_valid;
  output wire [CELL_W-1:0] log_ret_cell;
  output wire [CLASS_W-1:0] log_ret_class;
  output reg [NUM_BANKS-1:0] log_ret_bank;  // bank of the head, one-hot
  input wire log_ret_pop;

  output reg [PTR_W-1:0] log_used;

  // POINTERS
  reg [PTR_W-1:0] tail_q;  // next entry to write
  reg [PTR_W-1:0] frame_q;  // first entry of the frame in progress
  wire [PTR_W-1:0] tail_now = tail_q + {{LOG_W{1'b0}}, log_wr_valid};

  // LOG RAM
  wire rd_issue;
  reg [PTR_W-1:0] rd_ptr_q;
  wire [CELL_W-1:0] ram_rdata;

  htm_ram_1r1w #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(CELL_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (log_wr_valid),
      .wr_addr(tail_q[LOG_W-1:0]),
      .wr_data(log_wr_cell),
      .rd_en  (rd_issue),
      .rd_addr(rd_ptr_q[LOG_W-1:0]),
      .rd_data(ram_rdata)
  );

  // RANGES OF DISCARDED FRAMES
  wire rq_push = log_end_valid && !log_end_good;
  wire rq_pop;
  wire rq_empty;
  wire [RANGE_W-1:0] rq_head;
  wire [RQ_CNT_W-1:0] rq_count;

  htm_fifo #(
      .WIDTH(RANGE_W),
      .DEPTH(RQ_DEPTH)
  ) u_rq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rq_push),
      .push_data({log_end_class, tail_now, frame_q}),
      .pop      (rq_pop),
      .pop_data (rq_head),
      .empty    (rq_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // the room flag keeps it from filling
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count    (rq_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q  <= {PTR_W{1'b0}};
      frame_q <= {PTR_W{1'b0}};
    end else begin
      tail_q <= tail_now;
      if (log_end_valid) begin
        frame_q <= tail_now;
      end
    end
  end

  // READER
  // One range at a time, one entry a cycle while the output queue has room.
  reg rd_active_q;
  reg [PTR_W-1:0] rd_end_q;
  reg [CLASS_W-1:0] rd_class_q;
  reg rd_landing_q;
  reg [CLASS_W-1:0] rd_landing_class_q;
  wire [OUT_CNT_W-1:0] out_count;
  wire [OUT_CNT_W-1:0] out_claim = out_count + {{(OUT_CNT_W - 1) {1'b0}}, rd_landing_q};
  wire [PTR_W-1:0] rd_ptr_next = rd_ptr_q + 1'b1;
  wire rd_last = (rd_ptr_next == rd_end_q);

  assign rd_issue = rd_active_q && (out_claim <= OUT_ISSUE_MAX);
  assign rq_pop   = !rq_empty && (!rd_active_q || (rd_issue && rd_last));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q        <= 1'b0;
      rd_ptr_q           <= {PTR_W{1'b0}};
      rd_end_q           <= {PTR_W{1'b0}};
      rd_class_q         <= {CLASS_W{1'b0}};
      rd_landing_q       <= 1'b0;
      rd_landing_class_q <= {CLASS_W{1'b0}};
    end else begin
      rd_landing_q <= rd_issue;
      if (rd_issue) begin
        rd_landing_class_q <= rd_class_q;
      end
      if (rq_pop) begin
        rd_active_q <= 1'b1;
        rd_ptr_q    <= rq_head[0+:PTR_W];
        rd_end_q    <= rq_head[PTR_W+:PTR_W];
        rd_class_q  <= rq_head[2*PTR_W+:CLASS_W];
      end else if (rd_issue) begin
        rd_active_q <= !rd_last;
        rd_ptr_q    <= rd_ptr_next;
      end
    end
  end

  // OUTPUT QUEUE
  // The entries carry their bank one-hot and the head is picked by the read
  // pointer, so a pop by the return arbitration moves only the pointer and
  // the count.
  reg [RET_W-1:0] out_q[0:OUT_DEPTH-1];
  reg [NUM_BANKS-1:0] out_bank_q[0:OUT_DEPTH-1];
  reg [OUT_PTR_W-1:0] out_wr_q;
  reg [OUT_PTR_W-1:0] out_rd_q;
  reg [OUT_CNT_W-1:0] out_count_q;
  wire [RET_W-1:0] out_head = out_q[out_rd_q];

  assign out_count = out_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_q    <= {OUT_PTR_W{1'b0}};
      out_rd_q    <= {OUT_PTR_W{1'b0}};
      out_count_q <= {OUT_CNT_W{1'b0}};
    end else begin
      out_wr_q <= out_wr_q + {{(OUT_PTR_W - 1) {1'b0}}, rd_landing_q};
      out_rd_q <= out_rd_q + {{(OUT_PTR_W - 1) {1'b0}}, log_ret_pop};
      out_count_q <= out_count_q + {{(OUT_CNT_W - 1) {1'b0}}, rd_landing_q} -
          {{(OUT_CNT_W - 1) {1'b0}}, log_ret_pop};
    end
  end

  always @(posedge clk) begin
    if (rd_landing_q) begin
      out_q[out_wr_q] <= {rd_landing_class_q, ram_rdata};
      out_bank_q[out_wr_q] <= {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << ram_rdata[INDEX_W+:BANK_W];
    end
  end

  always @(*) begin
    log_ret_bank = out_bank_q[out_rd_q];
  end

  assign log_ret_valid = (out_count_q != {OUT_CNT_W{1'b0}});
  assign log_ret_cell  = out_head[0+:CELL_W];
  assign log_ret_class = out_head[CELL_W+:CLASS_W];

  // ROOM
  // The oldest live entry is the reader position, else the start of the next
  // range, else the start of the frame in progress. Entries already read out
  // are free.
  wire [ PTR_W-1:0] oldest = rd_active_q ? rd_ptr_q : !rq_empty ? rq_head[0+:PTR_W] : frame_q;
  wire [ PTR_W-1:0] used_now = tail_now - oldest;
  wire [RQ_CNT_W:0] ranges_now = {1'b0, rq_count} + {{RQ_CNT_W{1'b0}}, rq_push};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_room <= 1'b1;
      log_used <= {PTR_W{1'b0}};
    end else begin
      log_room <= (used_now <= USED_MAX) && (ranges_now <= RQ_MAX);
      log_used <= used_now;
    end
  end

endmodule
