// Reorder buffer, egress framing and frees of one output.
module htm_rd_out (
    clk,
    rst_n,
    qm_rd_req_valid,
    qm_rd_req_cell,
    qm_rd_req_meta,
    rd_qm_req_ready,
    rd_qm_busy_valid,
    rd_qm_busy_seq,
    rd_qm_cut_valid,
    rd_qm_cut_seq,
    qm_rd_cut_ready,
    qm_rd_tail_valid,
    qm_rd_tail_cell,
    qm_rd_tail_port,
    qm_rd_tail_class,
    rd_qm_tail_ready,
    out_cand_queue,
    out_cand_direct,
    out_cand_bank,
    out_cand_index,
    out_cand_tag,
    out_req_hold,
    qm_rd_first_valid,
    out_first_hold,
    out_cand_accept,
    out_queued_issue,
    out_queued_tag,
    buf_rd_ret_valid,
    buf_rd_ret_tag,
    buf_rd_ret_data,
    out_tdata,
    out_tkeep,
    out_tlast,
    out_tuser,
    out_tvalid,
    out_tready,
    rd_free_valid,
    rd_free_cell,
    rd_free_port,
    rd_free_class,
    ing_rd_free_ready,
    drn_rd_start_ok,
    drn_rd_start_ok_seq,
    rd_drn_start,
    rd_drn_start_seq,
    rd_drn_retire,
    rd_drn_retire_seq,
    rd_drn_stall,
    drn_close_req,
    drn_close_trunc,
    drn_rd_down,
    qm_close_ack,
    rd_close_ack,
    rd_ev_tx_frame,
    rd_ev_tx_bytes,
    rd_ev_trunc
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  `include "htm_defs.vh"

  localparam FREE_DEPTH = 8;
  localparam FREE_W = CELL_W + PORT_W + CLASS_W;
  localparam FREE_Q_W = FREE_W + 1;  // {tail, cell, port, class}
  localparam FREE_CNT_W = $clog2(FREE_DEPTH + 1);
  localparam [FREE_CNT_W-1:0] FREE_ROOM_MAX = FREE_DEPTH - 3;
  localparam BYTES_W = 6;  // bytes of one beat, 0..32
  localparam HALF_BYTES = 32;
  localparam USER_FIELDS_W = TUSER_OUT_W - 1;  // tuser without the error marker

  input wire clk;
  input wire rst_n;

  // REQUESTS
  input wire qm_rd_req_valid;
  input wire [CELL_W-1:0] qm_rd_req_cell;
  input wire [META_W-1:0] qm_rd_req_meta;
  output wire rd_qm_req_ready;
  output wire rd_qm_busy_valid;
  output wire [SEQ_W-1:0] rd_qm_busy_seq;

  // CUT FRAME AND TAIL FREES
  output wire rd_qm_cut_valid;
  output wire [SEQ_W-1:0] rd_qm_cut_seq;
  input wire qm_rd_cut_ready;
  input wire qm_rd_tail_valid;
  input wire [CELL_W-1:0] qm_rd_tail_cell;
  input wire [PORT_W-1:0] qm_rd_tail_port;
  input wire [CLASS_W-1:0] qm_rd_tail_class;
  output wire rd_qm_tail_ready;

  // BANK CANDIDATE
  output wire out_cand_queue;
  output wire out_cand_direct;
  output reg [BANK_W-1:0] out_cand_bank;
  output reg [INDEX_W-1:0] out_cand_index;
  output reg [ROB_W-1:0] out_cand_tag;
  output wire out_req_hold;  // the request taken now is the first cell of the head frame
  input wire qm_rd_first_valid;  // the walker loads the first request of a frame now
  output wire out_first_hold;  // and it will be the first cell of the head frame
  input wire out_cand_accept;
  input wire out_queued_issue;  // a queued read of this output was issued
  input wire [ROB_W-1:0] out_queued_tag;

  // READ RETURN
  input wire buf_rd_ret_valid;
  input wire [ROB_W-1:0] buf_rd_ret_tag;
  input wire [CELL_DATA_W-1:0] buf_rd_ret_data;

  // EGRESS STREAM
  output wire [BEAT_W-1:0] out_tdata;
  output wire [KEEP_W-1:0] out_tkeep;
  output reg out_tlast;
  output reg [TUSER_OUT_W-1:0] out_tuser;
  output reg out_tvalid;
  input wire out_tready;

  // FREES
  output wire rd_free_valid;
  output wire [CELL_W-1:0] rd_free_cell;
  output wire [PORT_W-1:0] rd_free_port;
  output wire [CLASS_W-1:0] rd_free_class;
  input wire ing_rd_free_ready;

  // DRAIN
  input wire drn_rd_start_ok;
  input wire [SEQ_W-1:0] drn_rd_start_ok_seq;
  output reg rd_drn_start;
  output reg [SEQ_W-1:0] rd_drn_start_seq;
  output reg rd_drn_retire;
  output reg [SEQ_W-1:0] rd_drn_retire_seq;
  output reg rd_drn_stall;
  input wire drn_close_req;
  input wire drn_close_trunc;
  input wire drn_rd_down;
  input wire qm_close_ack;
  output reg rd_close_ack;

  // EVENTS
  output reg rd_ev_tx_frame;
  output reg [BYTES_W-1:0] rd_ev_tx_bytes;
  output reg rd_ev_trunc;

  integer i;

  // FRAME STATE
  reg rd_fr_active;  // first beat committed, frame not ended
  reg [SEQ_W-1:0] rd_fr_seq;
  reg [USER_FIELDS_W-1:0] rd_fr_user;
  reg rd_fr_last_cm;  // beat with tlast committed
  reg rd_fr_trunc;  // truncating beat committed
  reg rd_fr_cut_q;  // truncation requested, no further beat of the frame is sent
  reg rd_fr_in_progress;  // first beat transferred, frame not ended

  // Every cell of a truncated frame that has not been sent is freed without a beat. The down lasts
  // one cycle, so the cut is kept.
  wire rd_fr_cut_new = rd_fr_active && !rd_fr_trunc && !rd_fr_last_cm && (drn_close_trunc || drn_rd_down);
  wire rd_fr_cut = rd_fr_active && (rd_fr_trunc || rd_fr_cut_q || rd_fr_cut_new);

  // CUT RECORD
  // The frame ends with its truncating beat, but cells of it may still reach the buffer until the walker
  // has taken the cut and the last of them has left the head. Until then they are freed, not dropped, and
  // no frame starts.
  reg rd_cut_valid_q;
  reg rd_cut_taken_q;
  reg [SEQ_W-1:0] rd_cut_seq_q;
  wire rd_cut_any = rd_fr_cut || rd_cut_valid_q;
  wire [SEQ_W-1:0] rd_cut_seq = rd_cut_valid_q ? rd_cut_seq_q : rd_fr_seq;

  // REORDER BUFFER STATE
  reg [ROB_W-1:0] rd_rob_head;
  reg [ROB_W-1:0] rd_rob_head_step;  // head plus one
  reg rd_head_ready;  // ready bit of the head slot
  reg [ROB_W-1:0] rd_rob_tail;
  reg [ROB_W-1:0] rd_rob_push;
  reg [ROB_W:0] rd_rob_count;
  reg [ROB_W:0] rd_rob_unpushed;
  reg [ROB_DEPTH-1:0] rd_rob_ready;
  reg [CELL_W-1:0] rd_rob_cell[0:ROB_DEPTH-1];
  reg [META_W-1:0] rd_rob_meta[0:ROB_DEPTH-1];

  // INTAKE
  wire [SEQ_W-1:0] rd_req_seq = qm_rd_req_meta[META_SEQ_LSB+:SEQ_W];
  wire rd_req_fire = qm_rd_req_valid && rd_qm_req_ready;
  wire rd_req_kept = !drn_close_req || (rd_fr_active && (rd_req_seq == rd_fr_seq)) ||
      (rd_cut_any && (rd_req_seq == rd_cut_seq));
  wire rd_alloc = rd_req_fire && rd_req_kept;

  // HEAD SLOT
  // The head slot is the cell being framed. It stays in the buffer until its last beat is loaded. Its
  // meta here serves the release, drops and frees, which need no word.
  reg rd_c_beat;  // next beat of the cell, 0 or 1
  wire [CELL_W-1:0] rd_c_cell = rd_rob_cell[rd_rob_head];
  wire [META_W-1:0] rd_c_meta = rd_rob_meta[rd_rob_head];

  // A slot's ready flag is cleared when it leaves the head, so an empty buffer has a clear head flag.
  wire rd_head_avail = rd_head_ready;

  wire [SEQ_W-1:0] rd_c_seq = rd_c_meta[META_SEQ_LSB+:SEQ_W];
  wire [CLASS_W-1:0] rd_c_class = rd_c_meta[META_VOQ_LSB+:CLASS_W];
  wire [PORT_W-1:0] rd_c_port = rd_c_meta[META_PORT_LSB+:PORT_W];
  wire rd_c_cut = rd_cut_any && (rd_c_seq == rd_cut_seq);
  wire rd_head_drop = drn_close_req && !(rd_fr_active && (rd_c_seq == rd_fr_seq)) && !rd_c_cut;

  // WORD STAGE
  // The data RAM is read ahead of the head from flops alone, into two word registers, one for the
  // slots of each parity. The fetch pointer runs at most two slots ahead of the head, so the head and
  // the slot after it can both hold their words. A word is also taken straight from the RAM output in
  // the cycle after its read, while it is loaded into its register. The beat fields of each word are
  // formed at the read and kept beside it, so a beat needs no field of the reorder buffer.
  reg [ROB_W-1:0] rd_rob_fetch;  // next slot to read
  reg [1:0] rd_fetch_ahead;  // slots read ahead of the head, 0..2
  reg rd_ram_read;  // the fetch slot is ready and the stage has room
  reg rd_ram_read_q;
  reg rd_ram_entry_q;  // word register of the read in the previous cycle
  reg rd_data_ok;  // the word of the head slot is in the stage or on the RAM output
  reg rd_word_live;  // the word of the head slot is on the RAM output
  wire [CELL_DATA_W-1:0] rd_ram_data;
  reg [CELL_DATA_W-1:0] rd_word_q[0:1];

  reg [BYTES_W-1:0] rd_w_bytes0[0:1];
  reg [BYTES_W-1:0] rd_w_bytes1[0:1];
  reg [1:0] rd_w_two;
  reg [1:0] rd_w_sop;
  reg [1:0] rd_w_eop;
  reg [SEQ_W-1:0] rd_w_seq[0:1];
  reg [USER_FIELDS_W-1:0] rd_w_user[0:1];
  reg [CELL_W-1:0] rd_w_cell[0:1];

  // Fields of the head cell from its word register, valid while its word is there
  wire rd_c_entry = rd_rob_head[0];
  wire rd_c_valid = rd_data_ok;
  wire [SEQ_W-1:0] rd_c_word_seq = rd_w_seq[rd_c_entry];
  wire rd_c_two = rd_w_two[rd_c_entry];
  wire rd_c_last_beat = rd_c_beat || !rd_c_two;
  wire rd_c_first = rd_w_sop[rd_c_entry] && !rd_c_beat;
  wire rd_c_eop = rd_w_eop[rd_c_entry];
  wire [USER_FIELDS_W-1:0] rd_c_user = rd_w_user[rd_c_entry];
  wire rd_c_drop = drn_close_req && !(rd_fr_active && (rd_c_word_seq == rd_fr_seq)) &&
      !(rd_cut_any && (rd_c_word_seq == rd_cut_seq));

  // BANK CANDIDATE SELECT
  reg out_cand_valid;
  reg [SEQ_W-1:0] out_cand_seq;
  wire [CELL_W-1:0] rd_push_cell = rd_rob_cell[rd_rob_push];
  wire [SEQ_W-1:0] rd_push_seq = rd_rob_meta[rd_rob_push][META_SEQ_LSB+:SEQ_W];
  wire rd_push_avail = (rd_rob_unpushed != {(ROB_W + 1) {1'b0}});
  wire rd_push_cut = rd_cut_any && (rd_push_seq == rd_cut_seq);
  wire rd_push_drop = drn_close_req && !(rd_fr_active && (rd_push_seq == rd_fr_seq)) && !rd_push_cut;
  wire rd_push_skip = rd_push_avail && (rd_push_drop || rd_push_cut);
  wire rd_cand_free = !out_cand_valid || out_cand_accept;
  wire rd_cand_load = rd_push_avail && !rd_push_skip && rd_cand_free;
  wire rd_push_step = rd_push_skip || rd_cand_load;

  // The bank of the first cell of the head frame is held from the cycle its request is taken, because
  // writes are allocated that far ahead of their bank.
  assign out_req_hold = rd_alloc && (!rd_fr_active || rd_fr_last_cm) && qm_rd_req_meta[META_SOP] &&
      ((rd_rob_count == {(ROB_W + 1) {1'b0}}) || (rd_req_seq == rd_c_seq));
  assign out_first_hold = qm_rd_first_valid && !drn_close_req && (!rd_fr_active || rd_fr_last_cm) &&
      (rd_rob_count == {(ROB_W + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_cand_valid <= 1'b0;
      out_cand_seq   <= {SEQ_W{1'b0}};
      out_cand_bank  <= {BANK_W{1'b0}};
      out_cand_index <= {INDEX_W{1'b0}};
      out_cand_tag   <= {ROB_W{1'b0}};
    end else if (rd_cand_load) begin
      out_cand_valid <= 1'b1;
      out_cand_seq   <= rd_push_seq;
      out_cand_bank  <= rd_push_cell[INDEX_W+:BANK_W];
      out_cand_index <= rd_push_cell[INDEX_W-1:0];
      out_cand_tag   <= rd_rob_push;
    end else if (out_cand_accept) begin
      out_cand_valid <= 1'b0;
    end
  end

  // DIRECT AND QUEUED READS
  // A read of the head frame, the one committed or the next to be, is issued from the candidate
  // register ahead of every queued read, so its wait is bounded. Reads of later frames wait in the
  // bank queues, and a frame is committed only when none of its own reads is still queued there, so
  // every read of a committed frame was issued before its first beat or is direct.
  reg [ROB_DEPTH-1:0] rd_rob_queued;  // read waits in a bank queue
  reg [ROB_DEPTH-1:0] rd_entry_frame[0:1];  // slot holds a cell of the frame of a word register
  reg [1:0] rd_entry_queued;
  wire rd_head_queued = rd_entry_queued[rd_c_entry];

  // The candidate's frame is compared with the head frame one cycle ahead, from flops. In the cycle
  // after the last cell of a frame leaves the head that flag is stale, so nothing is queued then.
  // Any other stale cycle (a close that cut a frame short) only delays a commit, by the check below.
  reg out_cand_head;  // the candidate belongs to the head frame
  reg rd_head_moved;  // the last cell of the head frame was released in the previous cycle

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_cand_head <= 1'b0;
    end else begin
      out_cand_head <= rd_cand_load ? (rd_push_seq == rd_c_seq) : (out_cand_seq == rd_c_seq);
    end
  end

  assign out_cand_direct = out_cand_valid && out_cand_head;
  assign out_cand_queue  = out_cand_valid && !out_cand_direct && !rd_head_moved;

  wire rd_queued_push = out_cand_accept && out_cand_queue;

  // The commit only looks at this while the head's word is in the stage, so the frame of each word
  // register stands for the head frame.
  always @(*) begin
    for (i = 0; i < ROB_DEPTH; i = i + 1) begin
      rd_entry_frame[0][i] = (rd_rob_meta[i][META_SEQ_LSB+:SEQ_W] == rd_w_seq[0]);
      rd_entry_frame[1][i] = (rd_rob_meta[i][META_SEQ_LSB+:SEQ_W] == rd_w_seq[1]);
    end
    rd_entry_queued[0] = |(rd_rob_queued & rd_entry_frame[0]);
    rd_entry_queued[1] = |(rd_rob_queued & rd_entry_frame[1]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rob_queued <= {ROB_DEPTH{1'b0}};
    end else begin
      for (i = 0; i < ROB_DEPTH; i = i + 1) begin
        if (rd_queued_push && (out_cand_tag == i[ROB_W-1:0])) begin
          rd_rob_queued[i] <= 1'b1;
        end else if (out_queued_issue && (out_queued_tag == i[ROB_W-1:0])) begin
          rd_rob_queued[i] <= 1'b0;
        end
      end
    end
  end

  // OUTPUT REGISTER SIDEBAND
  reg rd_m_free;  // this beat completes its cell
  reg [CELL_W-1:0] rd_m_cell;
  reg rd_m_first;
  reg rd_m_trunc;
  reg [SEQ_W-1:0] rd_m_seq;
  reg [BYTES_W-1:0] rd_m_bytes;

  wire rd_xfer = out_tvalid && out_tready;
  wire rd_out_adv = !out_tvalid || out_tready;
  wire rd_fr_end_now = rd_xfer && out_tlast;
  wire rd_fr_open = !rd_fr_active || rd_fr_end_now;

  // FREE QUEUE
  wire [FREE_CNT_W-1:0] rd_free_count;
  wire rd_free_empty;
  // Pushes wait for room three entries ahead, so the queue never reports full.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rd_free_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rd_free_room = (rd_free_count <= FREE_ROOM_MAX);

  // BEAT SELECTION
  // A beat loaded before the cut stays offered until it transfers, and the truncating beat follows it.
  wire rd_cut_pending = rd_fr_active && !rd_fr_trunc && (rd_fr_cut_q || rd_fr_cut_new);
  wire rd_ld_trunc = rd_cut_pending && rd_out_adv;
  wire rd_ld_start_ok = rd_free_room && rd_c_valid && !rd_c_drop && rd_c_first && drn_rd_start_ok &&
      (drn_rd_start_ok_seq == rd_c_word_seq) && !drn_close_req && !drn_rd_down && !rd_head_queued &&
      !rd_cut_valid_q;
  wire rd_ld_cont_ok = rd_free_room && rd_c_valid && !rd_c_drop && !rd_c_first && rd_fr_active && !rd_fr_cut;
  wire rd_ld_first = rd_out_adv && rd_ld_start_ok && rd_fr_open;
  wire rd_ld_cont = rd_out_adv && rd_ld_cont_ok;
  wire rd_ld_beat = rd_ld_first || rd_ld_cont;

  // FREE SOURCES
  // A sent cell has priority because its transfer cannot wait; discards of a truncated frame take a later cycle.
  wire rd_free_sent = rd_xfer && rd_m_free;
  wire rd_free_head_ok = rd_head_avail && rd_c_cut && rd_free_room;
  wire rd_free_head = rd_free_head_ok && !rd_free_sent;
  wire rd_tail_empty;
  wire [FREE_W-1:0] rd_tail_data;
  wire rd_free_tail = !rd_tail_empty && rd_free_room && !rd_free_sent && !rd_free_head;
  wire rd_free_push = rd_free_sent || rd_free_head || rd_free_tail;
  wire [FREE_W-1:0] rd_free_data = rd_free_sent ?
      {rd_m_cell, out_tuser[CLASS_W+DEST_W+:PORT_W], out_tuser[CLASS_W-1:0]} :
      (rd_free_head ? {rd_c_cell, rd_c_port, rd_c_class} : rd_tail_data);

  // TAIL QUEUE
  // Cells of a tail that the walker frees in the background wait here for a cycle with no other free.
  wire rd_tail_full;
  // Only the empty and full flags are needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] rd_tail_count;
  /* verilator lint_on UNUSEDSIGNAL */

  htm_fifo #(
      .WIDTH(FREE_W),
      .DEPTH(2)
  ) u_tail_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (qm_rd_tail_valid && !rd_tail_full),
      .push_data({qm_rd_tail_cell, qm_rd_tail_port, qm_rd_tail_class}),
      .pop      (rd_free_tail),
      .pop_data (rd_tail_data),
      .empty    (rd_tail_empty),
      .full     (rd_tail_full),
      .count    (rd_tail_count)
  );

  assign rd_qm_tail_ready = !rd_tail_full;

  // RELEASE
  // A slot of a dropped frame leaves silently once its read is done. The sink's ready is the latest
  // input of the unit, so the release is formed for both of its values and picked by it last. Each form
  // is the beat selection and free sources above with that value of the ready.
  wire rd_rel_drop = rd_head_avail && rd_head_drop;
  wire rd_rel_if_ready = rd_rel_drop || (rd_free_head_ok && !(out_tvalid && rd_m_free)) || (rd_c_last_beat &&
      (rd_ld_cont_ok || (rd_ld_start_ok && (!rd_fr_active || (out_tvalid && out_tlast && !rd_m_trunc)))));
  wire rd_rel_if_held = rd_rel_drop || rd_free_head_ok || (rd_c_last_beat && !out_tvalid &&
      (rd_ld_cont_ok || (rd_ld_start_ok && !rd_fr_active)));
  wire rd_release = out_tready ? rd_rel_if_ready : rd_rel_if_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_head_moved <= 1'b0;
    end else begin
      rd_head_moved <= rd_release && rd_c_meta[META_EOP];
    end
  end

  // REORDER BUFFER UPDATE
  // The release is the latest signal of the unit, so both counts are stepped ahead and picked by it.
  wire [ROB_W:0] rd_rob_count_up = rd_rob_count + 1'b1;
  wire [ROB_W:0] rd_rob_count_down = rd_rob_count - 1'b1;
  wire [ROB_W:0] rd_rob_count_next = (rd_alloc == rd_release) ? rd_rob_count :
      (rd_alloc ? rd_rob_count_up : rd_rob_count_down);
  wire [ROB_W:0] rd_rob_unpushed_up = rd_rob_unpushed + 1'b1;
  wire [ROB_W:0] rd_rob_unpushed_down = rd_rob_unpushed - 1'b1;
  wire [ROB_W:0] rd_rob_unpushed_next = (rd_alloc == rd_push_step) ? rd_rob_unpushed :
      (rd_alloc ? rd_rob_unpushed_up : rd_rob_unpushed_down);

  // The count never exceeds ROB_DEPTH, a power of two, so its top bit is the full flag.
  assign rd_qm_req_ready = !rd_rob_count[ROB_W];

  // Flags with this cycle's returns and skips. The release clears the head flag, and never meets a set of
  // the same slot, since a slot is released only after its word is back.
  reg [ROB_DEPTH-1:0] rd_rob_ready_set;
  reg [ROB_DEPTH-1:0] rd_rob_ready_clear;

  always @(*) begin
    rd_rob_ready_set   = rd_rob_ready;
    rd_rob_ready_clear = {ROB_DEPTH{1'b0}};
    for (i = 0; i < ROB_DEPTH; i = i + 1) begin
      if (buf_rd_ret_valid && (buf_rd_ret_tag == i[ROB_W-1:0])) begin
        rd_rob_ready_set[i] = 1'b1;
      end
      if (rd_push_skip && (rd_rob_push == i[ROB_W-1:0])) begin
        rd_rob_ready_set[i] = 1'b1;
      end
      rd_rob_ready_clear[i] = rd_release && (rd_rob_head == i[ROB_W-1:0]);
    end
  end

  // HEAD POINTERS
  // The head and its ready bit are kept ahead in flops, so the release starts from a short path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rob_head_step <= {{(ROB_W - 1) {1'b0}}, 1'b1};
      rd_head_ready    <= 1'b0;
      rd_c_beat        <= 1'b0;
    end else begin
      if (rd_release) begin
        rd_rob_head_step <= rd_rob_head_step + 1'b1;
      end
      rd_head_ready <= rd_release ? rd_rob_ready_set[rd_rob_head_step] :
          rd_rob_ready_set[rd_rob_head];
      if (rd_release) begin
        rd_c_beat <= 1'b0;
      end else if (rd_ld_beat) begin
        rd_c_beat <= 1'b1;
      end
    end
  end

  // FETCH
  // A word returned in one cycle is read in the next, because a read of a slot written in the same
  // cycle returns the old word, so the read takes the flag with this cycle's returns. A released head
  // always has its flag set, so with nothing read ahead the fetch slot is read in that cycle and the
  // pointer never falls behind the head. The release only picks between precomputed flop inputs here.
  wire [ROB_W-1:0] rd_fetch_next = rd_ram_read ? (rd_rob_fetch + 1'b1) : rd_rob_fetch;
  wire [1:0] rd_ahead_if_held = rd_fetch_ahead + {1'b0, rd_ram_read};
  wire [1:0] rd_ahead_if_rel = rd_ram_read ? rd_fetch_ahead : (rd_fetch_ahead - 1'b1);
  wire [1:0] rd_ahead_next = rd_release ? rd_ahead_if_rel : rd_ahead_if_held;
  wire rd_fetch_flag = rd_rob_ready_set[rd_fetch_next];
  wire rd_ok_if_rel = (rd_fetch_ahead == 2'd2) || ((rd_fetch_ahead == 2'd1) && rd_ram_read);
  wire rd_ok_if_held = (rd_fetch_ahead != 2'd0) || rd_ram_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rob_fetch   <= {ROB_W{1'b0}};
      rd_fetch_ahead <= 2'd0;
      rd_ram_read    <= 1'b0;
      rd_ram_read_q  <= 1'b0;
      rd_ram_entry_q <= 1'b0;
      rd_data_ok     <= 1'b0;
      rd_word_live   <= 1'b0;
    end else begin
      rd_rob_fetch   <= rd_fetch_next;
      rd_fetch_ahead <= rd_ahead_next;
      rd_ram_read    <= rd_fetch_flag && (rd_ahead_next != 2'd2);
      rd_ram_read_q  <= rd_ram_read;
      rd_ram_entry_q <= rd_rob_fetch[0];
      rd_data_ok     <= rd_release ? rd_ok_if_rel : rd_ok_if_held;
      rd_word_live   <= rd_ram_read && (rd_fetch_ahead == (rd_release ? 2'd1 : 2'd0));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rob_head     <= {ROB_W{1'b0}};
      rd_rob_tail     <= {ROB_W{1'b0}};
      rd_rob_push     <= {ROB_W{1'b0}};
      rd_rob_count    <= {(ROB_W + 1) {1'b0}};
      rd_rob_unpushed <= {(ROB_W + 1) {1'b0}};
      rd_rob_ready    <= {ROB_DEPTH{1'b0}};
    end else begin
      if (rd_alloc) begin
        rd_rob_tail <= rd_rob_tail + 1'b1;
      end
      if (rd_push_step) begin
        rd_rob_push <= rd_rob_push + 1'b1;
      end
      if (rd_release) begin
        rd_rob_head <= rd_rob_head_step;
      end
      rd_rob_count <= rd_rob_count_next;
      rd_rob_unpushed <= rd_rob_unpushed_next;
      rd_rob_ready <= rd_rob_ready_set & ~rd_rob_ready_clear;
    end
  end

  always @(posedge clk) begin
    if (rd_alloc) begin
      rd_rob_cell[rd_rob_tail] <= qm_rd_req_cell;
      rd_rob_meta[rd_rob_tail] <= qm_rd_req_meta;
    end
  end

  // REORDER BUFFER DATA
  htm_ram_1r1w #(
      .DEPTH(ROB_DEPTH),
      .WIDTH(CELL_DATA_W)
  ) u_rob_ram (
      .clk    (clk),
      .wr_en  (buf_rd_ret_valid),
      .wr_addr(buf_rd_ret_tag),
      .wr_data(buf_rd_ret_data),
      .rd_en  (rd_ram_read),
      .rd_addr(rd_rob_fetch),
      .rd_data(rd_ram_data)
  );

  // WORD REGISTERS
  // Beat fields of the fetch slot
  wire [META_W-1:0] rd_f_meta = rd_rob_meta[rd_rob_fetch];
  wire [CBYTES_W-1:0] rd_f_bytes = rd_f_meta[META_BYTES_LSB+:CBYTES_W];
  wire rd_f_two = (rd_f_bytes > HALF_BYTES);
  wire [BYTES_W-1:0] rd_f_bytes0 = rd_f_two ? HALF_BYTES[BYTES_W-1:0] : rd_f_bytes[BYTES_W-1:0];
  wire [BYTES_W-1:0] rd_f_bytes1 = rd_f_bytes[BYTES_W-1:0] - HALF_BYTES[BYTES_W-1:0];
  wire [VOQ_W-1:0] rd_f_voq = rd_f_meta[META_VOQ_LSB+:VOQ_W];
  wire [DEST_W-1:0] rd_f_dest = {{(DEST_W - ROW_W) {1'b0}}, rd_f_voq[VOQ_W-1:CLASS_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 2; i = i + 1) begin
        rd_w_bytes0[i] <= {BYTES_W{1'b0}};
        rd_w_bytes1[i] <= {BYTES_W{1'b0}};
        rd_w_seq[i]    <= {SEQ_W{1'b0}};
        rd_w_user[i]   <= {USER_FIELDS_W{1'b0}};
        rd_w_cell[i]   <= {CELL_W{1'b0}};
      end
      rd_w_two <= 2'b00;
      rd_w_sop <= 2'b00;
      rd_w_eop <= 2'b00;
    end else if (rd_ram_read) begin
      rd_w_bytes0[rd_rob_fetch[0]] <= rd_f_bytes0;
      rd_w_bytes1[rd_rob_fetch[0]] <= rd_f_bytes1;
      rd_w_seq[rd_rob_fetch[0]] <= rd_f_meta[META_SEQ_LSB+:SEQ_W];
      rd_w_user[rd_rob_fetch[0]] <= {
        rd_f_meta[META_PORT_LSB+:PORT_W], rd_f_dest, rd_f_voq[CLASS_W-1:0]
      };
      rd_w_cell[rd_rob_fetch[0]] <= rd_rob_cell[rd_rob_fetch];
      rd_w_two[rd_rob_fetch[0]] <= rd_f_two;
      rd_w_sop[rd_rob_fetch[0]] <= rd_f_meta[META_SOP];
      rd_w_eop[rd_rob_fetch[0]] <= rd_f_meta[META_EOP];
    end
  end

  // The RAM output is valid only in the cycle after its read, so the word is loaded then.
  always @(posedge clk) begin
    if (rd_ram_read_q) begin
      rd_word_q[rd_ram_entry_q] <= rd_ram_data;
    end
  end

  // BEAT FORMING
  wire [CELL_DATA_W-1:0] rd_c_data = rd_word_live ? rd_ram_data : rd_word_q[rd_c_entry];
  wire [BYTES_W-1:0] rd_beat_bytes = rd_c_beat ? rd_w_bytes1[rd_c_entry] : rd_w_bytes0[rd_c_entry];
  wire [BEAT_W-1:0] rd_beat_data = rd_c_beat ? rd_c_data[CELL_DATA_W-1:BEAT_W] :
      rd_c_data[BEAT_W-1:0];
  reg [KEEP_W-1:0] rd_beat_keep;

  always @(*) begin
    for (i = 0; i < KEEP_W; i = i + 1) begin
      rd_beat_keep[i] = (i < rd_beat_bytes);
    end
  end

  // OUTPUT REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_tvalid <= 1'b0;
      out_tlast  <= 1'b0;
      out_tuser  <= {TUSER_OUT_W{1'b0}};
      rd_m_free  <= 1'b0;
      rd_m_cell  <= {CELL_W{1'b0}};
      rd_m_first <= 1'b0;
      rd_m_trunc <= 1'b0;
      rd_m_seq   <= {SEQ_W{1'b0}};
      rd_m_bytes <= {BYTES_W{1'b0}};
    end else if (rd_ld_trunc) begin
      out_tvalid <= 1'b1;
      out_tlast  <= 1'b1;
      out_tuser  <= {1'b1, rd_fr_user};
      rd_m_free  <= 1'b0;
      rd_m_first <= 1'b0;
      rd_m_trunc <= 1'b1;
      rd_m_seq   <= rd_fr_seq;
      rd_m_bytes <= {BYTES_W{1'b0}};
    end else if (rd_ld_beat) begin
      out_tvalid <= 1'b1;
      out_tlast  <= rd_c_eop && rd_c_last_beat;
      out_tuser  <= {1'b0, rd_c_user};
      rd_m_free  <= rd_c_last_beat;
      rd_m_cell  <= rd_w_cell[rd_c_entry];
      rd_m_first <= rd_c_first;
      rd_m_trunc <= 1'b0;
      rd_m_seq   <= rd_c_word_seq;
      rd_m_bytes <= rd_beat_bytes;
    end else if (rd_xfer) begin
      out_tvalid <= 1'b0;
    end
  end

  // EGRESS DATA
  // The data and keep of a beat go to two registers used in turn. The one off the stream takes the
  // head beat in every cycle, and a load only flips the select flop, so neither the sink's ready nor
  // the drain's inputs reach an enable of the wide fields. A truncating beat is marked by a flag and
  // driven as zero data and keep.
  reg rd_o_sel;  // register on the stream
  reg [1:0] rd_o_zero;  // register holds a truncating beat
  reg [BEAT_W-1:0] rd_o_data[0:1];
  reg [KEEP_W-1:0] rd_o_keep[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_o_sel     <= 1'b0;
      rd_o_zero    <= 2'b11;
      rd_o_keep[0] <= {KEEP_W{1'b0}};
      rd_o_keep[1] <= {KEEP_W{1'b0}};
    end else begin
      if (rd_ld_trunc || rd_ld_beat) begin
        rd_o_sel <= !rd_o_sel;
      end
      rd_o_zero[!rd_o_sel] <= rd_cut_pending;
      rd_o_keep[!rd_o_sel] <= rd_beat_keep;
    end
  end

  always @(posedge clk) begin
    rd_o_data[!rd_o_sel] <= rd_beat_data;
  end

  assign out_tdata = rd_o_zero[rd_o_sel] ? {BEAT_W{1'b0}} : rd_o_data[rd_o_sel];
  assign out_tkeep = rd_o_zero[rd_o_sel] ? {KEEP_W{1'b0}} : rd_o_keep[rd_o_sel];

  // FRAME STATE UPDATE

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_fr_active      <= 1'b0;
      rd_fr_seq         <= {SEQ_W{1'b0}};
      rd_fr_user        <= {USER_FIELDS_W{1'b0}};
      rd_fr_last_cm     <= 1'b0;
      rd_fr_trunc       <= 1'b0;
      rd_fr_cut_q       <= 1'b0;
      rd_fr_in_progress <= 1'b0;
    end else begin
      if (rd_fr_end_now) begin
        rd_fr_active <= 1'b0;
      end
      if (rd_ld_first) begin
        rd_fr_active  <= 1'b1;
        rd_fr_seq     <= rd_c_word_seq;
        rd_fr_user    <= rd_c_user;
        rd_fr_last_cm <= rd_c_eop && rd_c_last_beat;
        rd_fr_trunc   <= 1'b0;
        rd_fr_cut_q   <= 1'b0;
      end else begin
        if (rd_ld_cont && rd_c_eop && rd_c_last_beat) begin
          rd_fr_last_cm <= 1'b1;
        end
        if (rd_fr_cut_new) begin
          rd_fr_cut_q <= 1'b1;
        end
        if (rd_ld_trunc) begin
          rd_fr_trunc <= 1'b1;
        end
      end

      if (rd_xfer && rd_m_first && !out_tlast) begin
        rd_fr_in_progress <= 1'b1;
      end else if (rd_fr_end_now) begin
        rd_fr_in_progress <= 1'b0;
      end
    end
  end

  assign rd_qm_busy_valid = rd_fr_active;
  assign rd_qm_busy_seq   = rd_fr_seq;

  // CUT RECORD UPDATE
  // The cells of the cut frame sit at the head of the buffer, ahead of every later frame, so the record
  // ends once the walker has taken the cut and neither the head nor the request in is of that frame.
  wire rd_cut_left = (rd_rob_count == {(ROB_W + 1) {1'b0}}) || (rd_c_seq != rd_cut_seq_q);
  wire rd_cut_end = rd_cut_taken_q && rd_cut_left && !(qm_rd_req_valid && (rd_req_seq == rd_cut_seq_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_cut_valid_q <= 1'b0;
      rd_cut_taken_q <= 1'b0;
      rd_cut_seq_q   <= {SEQ_W{1'b0}};
    end else if (rd_fr_cut_new && !rd_fr_cut_q) begin
      rd_cut_valid_q <= 1'b1;
      rd_cut_taken_q <= 1'b0;
      rd_cut_seq_q   <= rd_fr_seq;
    end else if (rd_cut_valid_q) begin
      if (rd_cut_end) begin
        rd_cut_valid_q <= 1'b0;
      end
      if (qm_rd_cut_ready) begin
        rd_cut_taken_q <= 1'b1;
      end
    end
  end

  assign rd_qm_cut_valid = rd_cut_valid_q && !rd_cut_taken_q;
  assign rd_qm_cut_seq   = rd_cut_seq_q;

  // FREE QUEUE
  // Entries are marked by source, so that the close can wait for the frees of its own frames and
  // not for a tail.
  wire rd_free_pop_tail;
  reg [FREE_CNT_W-1:0] rd_free_own;  // entries not of a tail
  wire rd_free_pop = ing_rd_free_ready && !rd_free_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_free_own <= {FREE_CNT_W{1'b0}};
    end else if ((rd_free_push && !rd_free_tail) != (rd_free_pop && !rd_free_pop_tail)) begin
      rd_free_own <= (rd_free_push && !rd_free_tail) ? (rd_free_own + 1'b1) : (rd_free_own - 1'b1);
    end
  end

  htm_fifo #(
      .WIDTH(FREE_Q_W),
      .DEPTH(FREE_DEPTH)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rd_free_push),
      .push_data({rd_free_tail, rd_free_data}),
      .pop      (ing_rd_free_ready),
      .pop_data ({rd_free_pop_tail, rd_free_cell, rd_free_port, rd_free_class}),
      .empty    (rd_free_empty),
      .full     (rd_free_full),
      .count    (rd_free_count)
  );

  assign rd_free_valid = !rd_free_empty;

  // DRAIN AND EVENT PULSES
  // These are registered, so each one reports the transfer of the previous cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_drn_start      <= 1'b0;
      rd_drn_start_seq  <= {SEQ_W{1'b0}};
      rd_drn_retire     <= 1'b0;
      rd_drn_retire_seq <= {SEQ_W{1'b0}};
      rd_drn_stall      <= 1'b0;
      rd_close_ack      <= 1'b0;
      rd_ev_tx_frame    <= 1'b0;
      rd_ev_tx_bytes    <= {BYTES_W{1'b0}};
      rd_ev_trunc       <= 1'b0;
    end else begin
      rd_drn_start <= rd_xfer && rd_m_first;
      rd_drn_start_seq <= rd_m_seq;
      rd_drn_retire <= rd_fr_end_now;
      rd_drn_retire_seq <= rd_m_seq;
      rd_drn_stall <= rd_fr_in_progress && !rd_xfer;
      rd_close_ack <= drn_close_req && qm_close_ack && !qm_rd_req_valid && !rd_fr_active &&
          (rd_rob_count == {(ROB_W + 1) {1'b0}}) && !out_tvalid &&
          (rd_free_own == {FREE_CNT_W{1'b0}});
      rd_ev_tx_frame <= rd_xfer && out_tlast;
      rd_ev_tx_bytes <= rd_xfer ? rd_m_bytes : {BYTES_W{1'b0}};
      rd_ev_trunc <= rd_xfer && rd_m_trunc;
    end
  end

endmodule
