// Beat register and segmentation of one ingress port into 64-byte cells.
module htm_ing_seg (
    clk,
    rst_n,
    seg_beat_valid,
    seg_beat_data,
    seg_beat_keep,
    seg_beat_last,
    seg_beat_user,
    seg_cell_write,
    seg_cell_valid,
    seg_cell_data,
    seg_cell_sop,
    seg_cell_eop,
    seg_cell_store,
    seg_cell_late,
    seg_cell_reason,
    seg_cell_bytes,
    seg_cell_class,
    seg_cell_row
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  localparam REASON_W = 3;
  localparam BEATS_W = 9;
  localparam BEAT_BYTES = BEAT_W / 8;
  localparam MAX_BEATS_N = MAX_FRAME / BEAT_BYTES;
  localparam [BEATS_W-1:0] MAX_BEATS = MAX_BEATS_N[BEATS_W-1:0];  // beats of a 9,216-byte frame
  localparam [CBYTES_W-1:0] HALF_BYTES = BEAT_BYTES[CBYTES_W-1:0];
  localparam [DEST_W:0] DEST_LIMIT = NUM_DESTS[DEST_W:0];
  localparam TUSER_ERR = TUSER_IN_W - 1;

  input wire clk;
  input wire rst_n;

  input wire seg_beat_valid;
  input wire [BEAT_W-1:0] seg_beat_data;
  input wire [KEEP_W-1:0] seg_beat_keep;
  input wire seg_beat_last;
  input wire [TUSER_IN_W-1:0] seg_beat_user;

  output wire seg_cell_write;  // a beat is in the register, its cell may be written
  output wire seg_cell_valid;
  output wire [CELL_DATA_W-1:0] seg_cell_data;
  output wire seg_cell_sop;
  output wire seg_cell_eop;
  output wire seg_cell_store;  // a cell to store, otherwise a marker that ends the frame
  output wire seg_cell_late;  // reason raised at this entry after admission
  output wire [REASON_W-1:0] seg_cell_reason;
  output wire [CBYTES_W-1:0] seg_cell_bytes;
  output wire [CLASS_W-1:0] seg_cell_class;
  output wire [ROW_W-1:0] seg_cell_row;

  // BEAT REGISTER
  reg                  beat_valid_q;
  reg [    BEAT_W-1:0] beat_data_q;
  reg [    KEEP_W-1:0] beat_keep_q;
  reg                  beat_last_q;
  reg [TUSER_IN_W-1:0] beat_user_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_last_q  <= 1'b0;
      beat_keep_q  <= {KEEP_W{1'b0}};
      beat_user_q  <= {TUSER_IN_W{1'b0}};
    end else begin
      beat_valid_q <= seg_beat_valid;
      if (seg_beat_valid) begin
        beat_last_q <= seg_beat_last;
        beat_keep_q <= seg_beat_keep;
        beat_user_q <= seg_beat_user;
      end
    end
  end

  always @(posedge clk) begin
    if (seg_beat_valid) begin
      beat_data_q <= seg_beat_data;
    end
  end

  // FRAME STATE
  reg                    seg_busy_q;  // inside a frame
  reg                    seg_half_q;  // low half of a cell held
  reg                    seg_cut_q;  // frame ended early, swallow beats until tlast
  reg     [ BEATS_W-1:0] seg_beats_q;
  reg     [ CLASS_W-1:0] seg_class_q;
  reg     [   ROW_W-1:0] seg_row_q;
  reg     [  BEAT_W-1:0] seg_low_q;

  // BYTES IN THE BEAT
  // The last beat's tkeep is contiguous from byte 0, so its byte count is a popcount.
  reg     [CBYTES_W-1:0] beat_bytes;
  integer                k;
  always @(*) begin
    beat_bytes = {CBYTES_W{1'b0}};
    for (k = 0; k < KEEP_W; k = k + 1) begin
      beat_bytes = beat_bytes + {{(CBYTES_W - 1) {1'b0}}, beat_keep_q[k]};
    end
  end

  // BEAT CHECKS
  wire [DEST_W-1:0] beat_dest = beat_user_q[CLASS_W+:DEST_W];
  wire beat_first = !seg_busy_q;
  wire beat_cut = seg_busy_q && seg_cut_q;
  wire beat_dest_bad = beat_first && ({1'b0, beat_dest} >= DEST_LIMIT);
  wire beat_over = !beat_cut && !beat_first && (seg_beats_q >= MAX_BEATS);
  wire beat_error = beat_last_q && beat_user_q[TUSER_ERR];
  wire               beat_runt = beat_last_q &&
      ((seg_beats_q == {BEATS_W{1'b0}}) || ((seg_beats_q == 1) && !beat_keep_q[KEEP_W-1]));
  wire beat_marker = beat_valid_q && !beat_cut && (beat_dest_bad || beat_over);
  wire               beat_cell = beat_valid_q && !beat_cut && !beat_dest_bad && !beat_over &&
      (seg_half_q || beat_last_q);

  // CELL OUT
  assign seg_cell_write = beat_valid_q;
  assign seg_cell_valid = beat_marker || beat_cell;
  assign seg_cell_data = {beat_data_q, seg_half_q ? seg_low_q : beat_data_q};
  assign seg_cell_sop = beat_dest_bad || (beat_cell && (seg_beats_q <= 1));
  assign seg_cell_eop = beat_marker || beat_last_q;
  assign seg_cell_store = !beat_marker;
  assign seg_cell_late = beat_marker || beat_error || beat_runt;
  assign seg_cell_reason = beat_dest_bad ? DROP_DEST[REASON_W-1:0] :
                           beat_over     ? DROP_OVERSIZE[REASON_W-1:0] :
                           beat_error    ? DROP_ERROR[REASON_W-1:0] :
                                           DROP_RUNT[REASON_W-1:0];
  assign seg_cell_bytes = seg_half_q ? (HALF_BYTES + beat_bytes) : beat_bytes;
  assign seg_cell_class = beat_first ? beat_user_q[CLASS_W-1:0] : seg_class_q;
  assign seg_cell_row = beat_first ? beat_dest[ROW_W-1:0] : seg_row_q;

  // FRAME STATE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_busy_q  <= 1'b0;
      seg_half_q  <= 1'b0;
      seg_cut_q   <= 1'b0;
      seg_beats_q <= {BEATS_W{1'b0}};
      seg_class_q <= {CLASS_W{1'b0}};
      seg_row_q   <= {ROW_W{1'b0}};
    end else if (beat_valid_q) begin
      seg_busy_q <= !beat_last_q;
      seg_half_q <= !beat_last_q && !seg_half_q;
      seg_cut_q <= !beat_last_q && (beat_cut || beat_dest_bad || beat_over);
      seg_beats_q <= beat_last_q ? {BEATS_W{1'b0}} :
                     (seg_beats_q > MAX_BEATS) ? seg_beats_q : seg_beats_q + 1'b1;
      seg_class_q <= seg_cell_class;
      seg_row_q <= seg_cell_row;
    end
  end

  always @(posedge clk) begin
    if (beat_valid_q && !seg_half_q) begin
      seg_low_q <= beat_data_q;
    end
  end

endmodule
