// Cell log of one ingress port, a fixed delay line that returns the cells of discarded frames.
module htm_ing_log (
    clk,
    rst_n,
    log_wr_valid,
    log_wr_cell,
    log_wr_class,
    log_wr_first,
    log_end_valid,
    log_end_discard,
    log_ret_valid,
    log_ret_cell,
    log_ret_class,
    log_ret_bank
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;
  parameter LINE_DEPTH = 383;  // cycles from the write of an entry to its exit

  // Not every unit uses every shared definition.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_SLOT_W = $clog2(LINE_DEPTH);
  localparam integer LINE_LAST_INDEX = LINE_DEPTH - 1;
  localparam [LINE_SLOT_W-1:0] LINE_LAST = LINE_LAST_INDEX[LINE_SLOT_W-1:0];
  localparam ENTRY_W = 2 + CLASS_W + CELL_W;  // {valid, first, class, cell}

  input wire clk;
  input wire rst_n;

  input wire log_wr_valid;
  input wire [CELL_W-1:0] log_wr_cell;
  input wire [CLASS_W-1:0] log_wr_class;
  input wire log_wr_first;  // first stored cell of its frame
  input wire log_end_valid;  // the frame that stored cells is decided
  input wire log_end_discard;

  output wire log_ret_valid;
  output wire [CELL_W-1:0] log_ret_cell;
  output wire [CLASS_W-1:0] log_ret_class;
  output wire [NUM_BANKS-1:0] log_ret_bank;  // one-hot

  // SLOTS
  // Slot s is written in every cycle, with an empty entry when nothing is
  // stored, and read back one cycle before it is written again. The RAM holds
  // no reset state, so nothing leaves before the line has been written round once.
  reg [LINE_SLOT_W-1:0] wr_slot_q;
  reg [LINE_SLOT_W-1:0] rd_slot_q;
  reg primed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot_q <= {LINE_SLOT_W{1'b0}};
      rd_slot_q <= {{(LINE_SLOT_W - 1) {1'b0}}, 1'b1};
      primed_q  <= 1'b0;
    end else begin
      wr_slot_q <= (wr_slot_q == LINE_LAST) ? {LINE_SLOT_W{1'b0}} : wr_slot_q + 1'b1;
      rd_slot_q <= (rd_slot_q == LINE_LAST) ? {LINE_SLOT_W{1'b0}} : rd_slot_q + 1'b1;
      primed_q  <= primed_q || (wr_slot_q == LINE_LAST);
    end
  end

  // LINE
  wire [ENTRY_W-1:0] line_out;

  htm_ram_1r1w #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_line (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(wr_slot_q),
      .wr_data({log_wr_valid, log_wr_first, log_wr_class, log_wr_cell}),
      .rd_en  (1'b1),
      .rd_addr(rd_slot_q),
      .rd_data(line_out)
  );

  // FRAME OUTCOMES
  // The outcome of a frame is kept at the slot of its first cell, and is
  // written before that cell leaves because the port decides every frame
  // within LINE_DEPTH - 7 cycles of its first write.
  reg [LINE_SLOT_W-1:0] first_slot_q;
  wire [LINE_SLOT_W-1:0] end_slot = (log_wr_valid && log_wr_first) ? wr_slot_q : first_slot_q;
  wire discard_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_slot_q <= {LINE_SLOT_W{1'b0}};
    end else if (log_wr_valid && log_wr_first) begin
      first_slot_q <= wr_slot_q;
    end
  end

  htm_ram_1r1w #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(1)
  ) u_outcome (
      .clk    (clk),
      .wr_en  (log_end_valid),
      .wr_addr(end_slot),
      .wr_data(log_end_discard),
      .rd_en  (1'b1),
      .rd_addr(rd_slot_q),
      .rd_data(discard_out)
  );

  // EXIT
  // Later cells of a frame take the outcome read with its first cell.
  wire out_valid = primed_q && line_out[ENTRY_W-1];
  wire out_first = line_out[ENTRY_W-2];
  reg  discard_q;
  wire out_discard = out_first ? discard_out : discard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
    end else if (out_valid && out_first) begin
      discard_q <= discard_out;
    end
  end

  assign log_ret_valid = out_valid && out_discard;
  assign log_ret_cell = line_out[0+:CELL_W];
  assign log_ret_class = line_out[CELL_W+:CLASS_W];
  assign log_ret_bank  = log_ret_valid ?
      ({{(NUM_BANKS - 1) {1'b0}}, 1'b1} << line_out[INDEX_W+:BANK_W]) : {NUM_BANKS{1'b0}};

endmodule
