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
  // A long line keeps LINE_WORD entries in each RAM word, so that it fits RAM
  // tiles of 64 words: the entries of LINE_WORD cycles are gathered in a shift
  // register and written as one word in the cycle of the last, and each word is
  // read two cycles before its first entry is due, into a register that shifts
  // one entry out a cycle. The exit comes from that register. A word is read
  // LINE_DEPTH - LINE_WORD - 1 cycles after its write, and written again
  // LINE_WORDS * LINE_WORD cycles after it, which is later. The phase counter
  // and the word pointers run from reset like the slots. A short line, as in
  // the formal builds, is one RAM of a word a slot.
  localparam LINE_WORD = 6;
  localparam LINE_WIDE = (LINE_DEPTH >= 8 * LINE_WORD);
  wire [ENTRY_W-1:0] line_in = {log_wr_valid, log_wr_first, log_wr_class, log_wr_cell};
  wire [ENTRY_W-1:0] line_out;

  generate
    if (LINE_WIDE) begin : g_wide
      localparam WORDS_MIN = (LINE_DEPTH - LINE_WORD - 1) / LINE_WORD + 1;
      localparam WORD_PTR_W = $clog2(WORDS_MIN);
      localparam integer LINE_WORDS = 1 << WORD_PTR_W;
      localparam WORD_W = LINE_WORD * ENTRY_W;
      localparam PHASE_W = $clog2(LINE_WORD);
      localparam integer PHASE_LAST_INDEX = LINE_WORD - 1;
      localparam [PHASE_W-1:0] PHASE_LAST = PHASE_LAST_INDEX[PHASE_W-1:0];
      // A word is read in the phase that puts its first entry out LINE_DEPTH
      // cycles after that entry came in, and loaded in the next.
      localparam integer PHASE_READ_INDEX = (LINE_DEPTH - 2) % LINE_WORD;
      localparam [PHASE_W-1:0] PHASE_READ = PHASE_READ_INDEX[PHASE_W-1:0];
      localparam integer PHASE_LOAD_INDEX = (LINE_DEPTH - 1) % LINE_WORD;
      localparam [PHASE_W-1:0] PHASE_LOAD = PHASE_LOAD_INDEX[PHASE_W-1:0];
      // The read pointer starts as many words behind as reads come before
      // that of the first word, so that it meets word 0 at its read.
      localparam integer RD_START_INDEX = (LINE_WORDS - ((LINE_DEPTH - 2) / LINE_WORD) % LINE_WORDS) %
          LINE_WORDS;
      localparam [WORD_PTR_W-1:0] RD_START = RD_START_INDEX[WORD_PTR_W-1:0];

      reg [PHASE_W-1:0] phase_q;
      reg [WORD_PTR_W-1:0] wr_word_q;
      reg [WORD_PTR_W-1:0] rd_word_q;
      reg [(LINE_WORD-1)*ENTRY_W-1:0] gather_q;  // entries of this word so far, oldest lowest
      reg [WORD_W-1:0] exit_q;  // entry due now lowest
      wire [WORD_W-1:0] word_out;
      wire word_wr = (phase_q == PHASE_LAST);
      wire word_rd = (phase_q == PHASE_READ);
      wire word_load = (phase_q == PHASE_LOAD);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phase_q   <= {PHASE_W{1'b0}};
          wr_word_q <= {WORD_PTR_W{1'b0}};
          rd_word_q <= RD_START;
        end else begin
          phase_q <= word_wr ? {PHASE_W{1'b0}} : phase_q + 1'b1;
          if (word_wr) begin
            wr_word_q <= wr_word_q + 1'b1;
          end
          if (word_rd) begin
            rd_word_q <= rd_word_q + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        gather_q <= {line_in, gather_q[(LINE_WORD-1)*ENTRY_W-1:ENTRY_W]};
        exit_q   <= word_load ? word_out : {{ENTRY_W{1'b0}}, exit_q[WORD_W-1:ENTRY_W]};
      end

      htm_ram_1r1w #(
          .DEPTH(LINE_WORDS),
          .WIDTH(WORD_W)
      ) u_line (
          .clk    (clk),
          .wr_en  (word_wr),
          .wr_addr(wr_word_q),
          .wr_data({line_in, gather_q}),
          .rd_en  (word_rd),
          .rd_addr(rd_word_q),
          .rd_data(word_out)
      );

      assign line_out = exit_q[ENTRY_W-1:0];
    end else begin : g_slots
      htm_ram_1r1w #(
          .DEPTH(LINE_DEPTH),
          .WIDTH(ENTRY_W)
      ) u_line (
          .clk    (clk),
          .wr_en  (1'b1),
          .wr_addr(wr_slot_q),
          .wr_data(line_in),
          .rd_en  (1'b1),
          .rd_addr(rd_slot_q),
          .rd_data(line_out)
      );
    end
  endgenerate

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
