// Cell walker that turns queued frames into cell requests by following both link chains.
module htm_qm_walker (
    clk,
    rst_n,
    frm_valid,
    frm_desc,
    frm_voq,
    frm_seq,
    frm_full,
    close_req,
    close_ack,
    busy_valid,
    busy_seq,
    cut_valid,
    cut_seq,
    cut_ready,
    req_valid,
    req_cell,
    req_meta,
    req_ready,
    first_valid,
    first_bank,
    tail_valid,
    tail_cell,
    tail_port,
    tail_class,
    tail_ready,
    lnk_rd_valid,
    lnk_rd_first,
    lnk_rd_cell,
    lnk_rd_bank,
    lnk_rd_granted,
    lnk_rd_data_valid,
    lnk_rd_data
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;
  parameter FRAME_SLOTS = 12;

  // Not every unit uses every shared definition.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CHAINS = 2;  // even cells, odd cells
  localparam ENTRY_W = CELL_W + META_W;  // {cell, meta}
  localparam FRAME_W = SEQ_W + VOQ_W + DESC_W;  // {seq, voq, desc}
  localparam FRAME_CNT_W = $clog2(FRAME_SLOTS + 1);
  localparam PARK_SLOTS = 2;
  localparam PARK_CNT_W = $clog2(PARK_SLOTS + 1);


  input wire clk;
  input wire rst_n;

  // FRAMES IN
  input wire frm_valid;
  input wire [DESC_W-1:0] frm_desc;
  input wire [VOQ_W-1:0] frm_voq;
  input wire [SEQ_W-1:0] frm_seq;
  output wire frm_full;

  // CLOSE
  input wire close_req;
  output wire close_ack;
  input wire busy_valid;
  input wire [SEQ_W-1:0] busy_seq;

  // CUT FRAME
  input wire cut_valid;
  input wire [SEQ_W-1:0] cut_seq;
  output wire cut_ready;

  // CELL REQUESTS OUT
  output wire req_valid;
  output wire [CELL_W-1:0] req_cell;
  output wire [META_W-1:0] req_meta;
  input wire req_ready;
  output wire first_valid;  // the first request of a frame on idle chains is emitted now
  output wire [BANK_W-1:0] first_bank;

  // TAIL FREES OUT
  output wire tail_valid;
  output wire [CELL_W-1:0] tail_cell;
  output wire [PORT_W-1:0] tail_port;
  output wire [CLASS_W-1:0] tail_class;
  input wire tail_ready;

  // LINK READS, ONE PER CHAIN
  output wire [CHAINS-1:0] lnk_rd_valid;
  output wire lnk_rd_first;  // the even chain's read holds the first request of a frame
  output wire [CHAINS*CELL_W-1:0] lnk_rd_cell;
  output wire [CHAINS*NUM_BANKS-1:0] lnk_rd_bank;
  input wire [CHAINS-1:0] lnk_rd_granted;
  input wire [CHAINS-1:0] lnk_rd_data_valid;
  input wire [CHAINS*CELL_W-1:0] lnk_rd_data;

  // FRAME QUEUE
  wire                   frm_empty;
  wire                   frm_pop;
  wire [    FRAME_W-1:0] frm_head;
  // The count is not needed, the queue is sized so that it never fills.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FRAME_CNT_W-1:0] frm_count;
  /* verilator lint_on UNUSEDSIGNAL */

  htm_fifo #(
      .WIDTH(FRAME_W),
      .DEPTH(FRAME_SLOTS)
  ) u_frames (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (frm_valid),
      .push_data({frm_seq, frm_voq, frm_desc}),
      .pop      (frm_pop),
      .pop_data (frm_head),
      .empty    (frm_empty),
      .full     (frm_full),
      .count    (frm_count)
  );

  // WALK CONTEXTS
  // Context role_q walks the dispatched frames, the other one frees the tail of a truncated frame.
  reg role_q;
  reg [SEQ_W-1:0] tail_seq_q;

  wire [1:0] wc_load;
  wire [1:0] wc_load_room;
  wire [1:0] wc_drop_en;
  wire [1:0] wc_keep_a_valid;
  wire [2*SEQ_W-1:0] wc_keep_a_seq;
  wire [1:0] wc_keep_b_valid;
  wire [1:0] wc_hold_b;
  wire [1:0] wc_park;
  wire [1:0] wc_park_ok;
  wire [2*FRAME_W-1:0] wc_park_frame;
  wire [2*FRAME_W-1:0] wc_load_frame;
  wire [1:0] wc_emit_valid;
  wire [2*ENTRY_W-1:0] wc_emit_entry;
  wire [1:0] wc_emit_take;
  wire [1:0] wc_active;
  // Only the walking context's finish and head match are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] wc_finished;
  wire [1:0] wc_head_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*SEQ_W-1:0] wc_seq;
  wire [1:0] wc_idle;
  wire [2*CHAINS-1:0] wc_rd_valid;
  wire [1:0] wc_rd_first;
  wire [2*CHAINS*CELL_W-1:0] wc_rd_cell;
  wire [2*CHAINS*NUM_BANKS-1:0] wc_rd_bank;
  wire [2*CHAINS-1:0] wc_rd_granted;
  wire [2*CHAINS-1:0] wc_rd_data_valid;

  wire walk_sel = role_q;
  wire tail_sel = !role_q;
  wire [SEQ_W-1:0] walk_seq = wc_seq[walk_sel*SEQ_W+:SEQ_W];
  wire walk_active = wc_active[walk_sel];
  wire walk_idle_ctx = wc_idle[walk_sel];
  wire tail_idle = wc_idle[tail_sel];

  // PARKED TAILS
  // Rests of cut frames that wait for the tail context, in cut order
  wire park_empty;
  wire park_full;
  wire [FRAME_W-1:0] park_head;
  wire park;
  wire tail_load;
  // Only the flags are needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PARK_CNT_W-1:0] park_count;
  /* verilator lint_on UNUSEDSIGNAL */

  htm_fifo #(
      .WIDTH(FRAME_W),
      .DEPTH(PARK_SLOTS)
  ) u_parked (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (park),
      .push_data(wc_park_frame[walk_sel*FRAME_W+:FRAME_W]),
      .pop      (tail_load),
      .pop_data (park_head),
      .empty    (park_empty),
      .full     (park_full),
      .count    (park_count)
  );

  // CUT
  // The walking context holds the cut frame while it walks it or a chain head is one of its cells.
  // With the tail context free the two swap roles. Otherwise a frame still being walked is parked
  // once both chain heads of its rest are queued, and its cells stop at the heads until then.
  // With two rests parked already, the frame is walked to its end as requests instead. That cut,
  // and one whose frame has no link read left, waits until its last cells have left as requests.
  reg parked_q;  // the cut frame was parked in the previous cycle
  reg tail_busy_q;  // the tail context was busy or loaded in the previous cycle

  wire walk_holds_cut = cut_valid && ((walk_active && (walk_seq == cut_seq)) || wc_head_hit[walk_sel]);
  // The tail context is judged from the previous cycle, to keep the link grants off these paths.
  // An idle context stays idle until it is loaded, so it is idle now if tail_busy_q is low.
  wire tail_free = !tail_busy_q && park_empty;
  wire handoff = walk_holds_cut && tail_free && !parked_q;
  wire park_wait = walk_holds_cut && !tail_free && !parked_q && !park_full && walk_active &&
      (walk_seq == cut_seq);

  assign park = park_wait && wc_park_ok[walk_sel];
  assign tail_load = !tail_busy_q && !park_empty;
  assign cut_ready = !walk_holds_cut || handoff || parked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      role_q      <= 1'b0;
      tail_seq_q  <= {SEQ_W{1'b0}};
      parked_q    <= 1'b0;
      tail_busy_q <= 1'b0;
    end else begin
      if (handoff) begin
        role_q     <= !role_q;
        tail_seq_q <= cut_seq;
      end else if (tail_load) begin
        tail_seq_q <= park_head[DESC_W+VOQ_W+:SEQ_W];
      end
      parked_q <= park;
      tail_busy_q <= !tail_idle || handoff || tail_load;
    end
  end

  // FRAME LOAD
  // No frame is loaded while a cut is pending, which keeps the sequence compares of the cut off
  // the load path. A cut is taken at a handoff, or in the cycle after its park, which waits only
  // for the link reads of the two chain heads. Otherwise it waits for the read path to take the
  // frame's remaining cells as requests, or for the tail context to become free.
  wire ctx_load = !close_req && !frm_empty && wc_load_room[walk_sel] && !cut_valid;

  assign frm_pop = ctx_load || (close_req && !frm_empty);

  // EMISSION TARGETS
  reg out_valid_q;
  reg [CELL_W-1:0] out_cell_q;
  reg [META_W-1:0] out_meta_q;
  reg tail_valid_q;
  reg [CELL_W-1:0] tail_cell_q;
  reg [PORT_W-1:0] tail_port_q;
  reg [CLASS_W-1:0] tail_class_q;
  reg close_ack_q;

  wire out_free = !out_valid_q || req_ready;
  wire tail_out_free = !tail_valid_q || tail_ready;
  wire [ENTRY_W-1:0] walk_entry = wc_emit_entry[walk_sel*ENTRY_W+:ENTRY_W];
  // A freed cell needs only its pointer, port and class.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENTRY_W-1:0] tail_entry = wc_emit_entry[tail_sel*ENTRY_W+:ENTRY_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire walk_emit = wc_emit_valid[walk_sel] && out_free;
  wire tail_emit = wc_emit_valid[tail_sel] && tail_out_free;

  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_ctx
      localparam CTX_ID = k;
      wire is_walk = (role_q == CTX_ID[0]);

      assign wc_load[k] = is_walk ? ctx_load : tail_load;
      assign wc_load_frame[k*FRAME_W+:FRAME_W] = is_walk ? frm_head : park_head;
      assign wc_drop_en[k] = is_walk ? close_req : 1'b1;
      assign wc_keep_a_valid[k] = is_walk ? busy_valid : 1'b1;
      assign wc_keep_a_seq[k*SEQ_W+:SEQ_W] = is_walk ? busy_seq : tail_seq_q;
      assign wc_keep_b_valid[k] = is_walk && cut_valid;
      assign wc_hold_b[k] = is_walk && park_wait;
      assign wc_park[k] = is_walk && park;
      assign wc_emit_take[k] = is_walk ? out_free : tail_out_free;

      htm_qm_walk_ctx #(
          .NUM_PORTS(NUM_PORTS),
          .NUM_DESTS(NUM_DESTS),
          .NUM_CELLS(NUM_CELLS),
          .NUM_BANKS(NUM_BANKS)
      ) u_ctx (
          .clk              (clk),
          .rst_n            (rst_n),
          .load             (wc_load[k]),
          .load_desc        (wc_load_frame[k*FRAME_W+:DESC_W]),
          .load_voq         (wc_load_frame[k*FRAME_W+DESC_W+:VOQ_W]),
          .load_seq         (wc_load_frame[k*FRAME_W+DESC_W+VOQ_W+:SEQ_W]),
          .load_room        (wc_load_room[k]),
          .first_en         (is_walk),
          .drop_en          (wc_drop_en[k]),
          .keep_a_valid     (wc_keep_a_valid[k]),
          .keep_a_seq       (wc_keep_a_seq[k*SEQ_W+:SEQ_W]),
          .keep_b_valid     (wc_keep_b_valid[k]),
          .keep_b_seq       (cut_seq),
          .hold_b           (wc_hold_b[k]),
          .park             (wc_park[k]),
          .park_ok          (wc_park_ok[k]),
          .park_frame       (wc_park_frame[k*FRAME_W+:FRAME_W]),
          .emit_valid       (wc_emit_valid[k]),
          .emit_entry       (wc_emit_entry[k*ENTRY_W+:ENTRY_W]),
          .emit_take        (wc_emit_take[k]),
          .ctx_active       (wc_active[k]),
          .ctx_finished     (wc_finished[k]),
          .ctx_seq          (wc_seq[k*SEQ_W+:SEQ_W]),
          .ctx_idle         (wc_idle[k]),
          .head_seq_hit     (wc_head_hit[k]),
          .lnk_rd_valid     (wc_rd_valid[k*CHAINS+:CHAINS]),
          .lnk_rd_first     (wc_rd_first[k]),
          .lnk_rd_cell      (wc_rd_cell[k*CHAINS*CELL_W+:CHAINS*CELL_W]),
          .lnk_rd_bank      (wc_rd_bank[k*CHAINS*NUM_BANKS+:CHAINS*NUM_BANKS]),
          .lnk_rd_granted   (wc_rd_granted[k*CHAINS+:CHAINS]),
          .lnk_rd_data_valid(wc_rd_data_valid[k*CHAINS+:CHAINS]),
          .lnk_rd_data      (lnk_rd_data)
      );
    end
  endgenerate

  // LINK PORTS
  // Each chain port is shared by the two contexts. The walking context has the port whenever it
  // asks, and a tail read that was not granted gives it back, so the walking context never waits
  // for a grant of the tail. The port stays with its owner in the cycle the bank reads the address,
  // and the owner of the granted read takes its data in the next cycle.
  reg  [CHAINS-1:0] port_owner_q;  // context on the port in the previous cycle
  reg  [CHAINS-1:0] data_owner_q;  // context of the read whose data returns now
  wire [CHAINS-1:0] port_owner;

  genvar c;
  generate
    for (c = 0; c < CHAINS; c = c + 1) begin : g_port
      wire walk_asks = wc_rd_valid[walk_sel*CHAINS+c];

      assign port_owner[c] = lnk_rd_granted[c] ? port_owner_q[c] : (walk_asks ? walk_sel : tail_sel);
      assign lnk_rd_valid[c] = wc_rd_valid[port_owner[c]*CHAINS+c];
      assign lnk_rd_cell[c*CELL_W+:CELL_W] = wc_rd_cell[(port_owner[c]*CHAINS+c)*CELL_W+:CELL_W];
      assign lnk_rd_bank[c*NUM_BANKS+:NUM_BANKS] =
          wc_rd_bank[(port_owner[c]*CHAINS+c)*NUM_BANKS+:NUM_BANKS];

      for (k = 0; k < 2; k = k + 1) begin : g_back
        localparam CTX_ID = k;
        assign wc_rd_granted[k*CHAINS+c] = lnk_rd_granted[c] && (port_owner_q[c] == CTX_ID[0]);
        assign wc_rd_data_valid[k*CHAINS+c] = lnk_rd_data_valid[c] && (data_owner_q[c] == CTX_ID[0]);
      end
    end
  endgenerate

  assign lnk_rd_first = wc_rd_first[port_owner[0]];

  // The grant of a first read releases cell 0 from its chain, so its request is loaded now.
  assign first_valid = lnk_rd_granted[0] && lnk_rd_first && out_free;
  assign first_bank  = lnk_rd_cell[INDEX_W+:BANK_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_owner_q <= {CHAINS{1'b0}};
      data_owner_q <= {CHAINS{1'b0}};
    end else begin
      port_owner_q <= port_owner;
      data_owner_q <= port_owner;
    end
  end

  // OUTPUT REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      tail_valid_q <= 1'b0;
      close_ack_q  <= 1'b0;
    end else begin
      if (walk_emit) begin
        out_valid_q <= 1'b1;
      end else if (req_ready) begin
        out_valid_q <= 1'b0;
      end

      if (tail_emit) begin
        tail_valid_q <= 1'b1;
      end else if (tail_ready) begin
        tail_valid_q <= 1'b0;
      end

      close_ack_q <= close_req && (close_ack_q || (frm_empty && walk_idle_ctx && !out_valid_q));
    end
  end

  always @(posedge clk) begin
    if (walk_emit) begin
      out_cell_q <= walk_entry[META_W+:CELL_W];
      out_meta_q <= walk_entry[META_W-1:0];
    end
    if (tail_emit) begin
      tail_cell_q  <= tail_entry[META_W+:CELL_W];
      tail_port_q  <= tail_entry[META_PORT_LSB+:PORT_W];
      tail_class_q <= tail_entry[META_VOQ_LSB+:CLASS_W];
    end
  end

  assign req_valid  = out_valid_q;
  assign req_cell   = out_cell_q;
  assign req_meta   = out_meta_q;
  assign close_ack  = close_ack_q;
  assign tail_valid = tail_valid_q;
  assign tail_cell  = tail_cell_q;
  assign tail_port  = tail_port_q;
  assign tail_class = tail_class_q;

endmodule
