// One walk context of a cell walker: the walk state and the two chain queues.
module htm_qm_walk_ctx (
    clk,
    rst_n,
    load,
    load_desc,
    load_voq,
    load_seq,
    load_room,
    first_en,
    drop_en,
    keep_a_valid,
    keep_a_seq,
    keep_b_valid,
    keep_b_seq,
    hold_b,
    park,
    park_ok,
    park_frame,
    emit_valid,
    emit_entry,
    emit_take,
    ctx_active,
    ctx_finished,
    ctx_seq,
    ctx_idle,
    head_seq_hit,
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

  // Not every unit uses every shared definition.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CHAINS = 2;  // even cells, odd cells
  localparam CHAIN_DEPTH = 4;
  localparam CHAIN_CNT_W = $clog2(CHAIN_DEPTH + 1);
  localparam ENTRY_W = CELL_W + META_W;  // {cell, meta}
  localparam FRAME_W = SEQ_W + VOQ_W + DESC_W;  // {seq, voq, desc}
  localparam OFFSET_W = $clog2(CELL_BYTES);
  localparam IDX_W = CCNT_W + 1;  // cell index with room for the look-ahead sums

  localparam [IDX_W-1:0] NEXT_STEP = CHAINS;  // cell k links to cell k+2
  localparam [IDX_W-1:0] AFTER_STEP = 2 * CHAINS;
  localparam [NUM_BANKS-1:0] BANK_ONE = 1;
  localparam [CHAIN_CNT_W-1:0] CHAIN_ONE = 1;
  localparam [CHAIN_CNT_W-1:0] CHAIN_ROOM_ONE = CHAIN_DEPTH - 1;
  localparam [CHAIN_CNT_W-1:0] CHAIN_ROOM_TWO = CHAIN_DEPTH - 2;
  localparam [CBYTES_W-1:0] FULL_BYTES = CELL_BYTES;
  localparam [LEN_W-1:0] ONE_CELL_LEN = CELL_BYTES;
  localparam [LEN_W-1:0] TWO_CELL_LEN = 2 * CELL_BYTES;
  localparam [LEN_W-1:0] THREE_CELL_LEN = 3 * CELL_BYTES;

  input wire clk;
  input wire rst_n;

  // FRAME LOAD
  input wire load;
  input wire [DESC_W-1:0] load_desc;
  input wire [VOQ_W-1:0] load_voq;
  input wire [SEQ_W-1:0] load_seq;
  output wire load_room;  // a frame may be loaded now
  input wire first_en;  // a load into empty chains may mark its first link read

  // KEPT FRAMES
  // With drop_en, only the walk and the cells of the kept frames go on.
  input wire drop_en;
  input wire keep_a_valid;
  input wire [SEQ_W-1:0] keep_a_seq;
  input wire keep_b_valid;
  input wire [SEQ_W-1:0] keep_b_seq;

  // PARKING
  // The rest of the walked frame keep_b_seq is handed out as a frame of its own that starts at the
  // two chain heads. Its cells then leave this context without a request.
  input wire hold_b;  // emit no cell of keep_b_seq
  input wire park;
  output wire park_ok;  // both heads of the rest are queued
  output wire [FRAME_W-1:0] park_frame;

  // EMISSION
  output wire emit_valid;
  output wire [ENTRY_W-1:0] emit_entry;
  input wire emit_take;

  // STATUS
  output wire ctx_active;
  output wire ctx_finished;
  output wire [SEQ_W-1:0] ctx_seq;
  output wire ctx_idle;
  output wire head_seq_hit;  // a chain queue head is of keep_b_seq

  // LINK READS, ONE PER CHAIN
  output wire [CHAINS-1:0] lnk_rd_valid;
  output wire lnk_rd_first;  // the even chain's read holds the frame's first request
  output wire [CHAINS*CELL_W-1:0] lnk_rd_cell;
  output wire [CHAINS*NUM_BANKS-1:0] lnk_rd_bank;
  input wire [CHAINS-1:0] lnk_rd_granted;
  input wire [CHAINS-1:0] lnk_rd_data_valid;
  input wire [CHAINS*CELL_W-1:0] lnk_rd_data;

  // LOADED FRAME
  wire [CELL_W-1:0] head_first = load_desc[DESC_FIRST_LSB+:CELL_W];
  wire [CELL_W-1:0] head_second = load_desc[DESC_SECOND_LSB+:CELL_W];
  wire [LEN_W-1:0] head_len = load_desc[DESC_LEN_LSB+:LEN_W];
  wire [PORT_W-1:0] head_port = load_desc[DESC_PORT_LSB+:PORT_W];
  // Only the cell number of the last byte is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEN_W-1:0] head_len_less = head_len - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CCNT_W-1:0] head_last = head_len_less[OFFSET_W+:CCNT_W];
  wire head_two = head_len > ONE_CELL_LEN;
  wire head_three = head_len > TWO_CELL_LEN;
  wire head_four = head_len > THREE_CELL_LEN;
  wire [CBYTES_W-1:0] head_tail_bytes =
      (head_len[OFFSET_W-1:0] == {OFFSET_W{1'b0}}) ? FULL_BYTES : {1'b0, head_len[OFFSET_W-1:0]};
  wire [CBYTES_W-1:0] head_bytes0 = head_two ? FULL_BYTES : head_tail_bytes;
  wire [CBYTES_W-1:0] head_bytes1 = head_three ? FULL_BYTES : head_tail_bytes;
  wire [META_W-1:0] head_meta0 = {head_port, load_voq, load_seq, head_bytes0, !head_two, 1'b1};
  wire [META_W-1:0] head_meta1 = {head_port, load_voq, load_seq, head_bytes1, !head_three, 1'b0};

  // WALK CONTEXT
  reg ctx_active_q;
  reg [CCNT_W-1:0] ctx_last_q;
  reg [CBYTES_W-1:0] ctx_tail_bytes_q;
  reg [PORT_W-1:0] ctx_port_q;
  reg [VOQ_W-1:0] ctx_voq_q;
  reg [SEQ_W-1:0] ctx_seq_q;

  reg [CHAINS-1:0] fetch_req_q;  // link read waits for its bank
  reg [CHAINS-1:0] fetch_wait_q;  // link read granted, data next cycle
  reg [CHAINS*CELL_W-1:0] fetch_cell_q;  // newest known cell of the chain
  reg [CHAINS*CCNT_W-1:0] tail_idx_q;  // its index in the frame
  reg [CHAINS-1:0] chain_more_q;  // the chain has cells beyond its newest
  reg [CHAINS-1:0] chain_done_q;  // no link read left or in flight
  reg [CHAINS*NUM_BANKS-1:0] fetch_bank_q;  // bank of the newest cell, one-hot

  wire [CHAINS-1:0] chain_push;
  wire [CHAINS*ENTRY_W-1:0] chain_push_data;
  wire [CHAINS-1:0] chain_pop;
  wire [CHAINS*ENTRY_W-1:0] chain_head;
  wire [CHAINS-1:0] chain_empty;
  // Reservations keep the chain queues from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHAINS-1:0] chain_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHAINS*CHAIN_CNT_W-1:0] chain_count;
  wire [CHAINS-1:0] chain_more_after;
  wire [CHAINS-1:0] chain_take;
  wire [CHAINS-1:0] chain_room_two;
  wire [CHAINS-1:0] chain_hold;
  wire [CHAINS-1:0] head_keep;
  wire [CHAINS-1:0] head_b;

  wire ctx_keep = (keep_a_valid && (keep_a_seq == ctx_seq_q)) || (keep_b_valid && (keep_b_seq == ctx_seq_q));
  wire ctx_drop = drop_en && ctx_active_q && !ctx_keep;
  wire ctx_abandon = ctx_drop || park;

  // Cells of a parked frame still queued here are dropped from the heads without a free.
  reg purge_q;
  reg [SEQ_W-1:0] purge_seq_q;
  wire [CHAINS-1:0] head_purge;

  assign ctx_finished = ctx_active_q && (&chain_done_q);
  assign load_room = (!ctx_active_q || ctx_finished) && (&chain_room_two);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_active_q <= 1'b0;
      ctx_last_q   <= {CCNT_W{1'b0}};
      ctx_seq_q    <= {SEQ_W{1'b0}};
    end else if (load) begin
      ctx_active_q <= 1'b1;
      ctx_last_q   <= head_last;
      ctx_seq_q    <= load_seq;
    end else if (ctx_abandon || ctx_finished) begin
      ctx_active_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      ctx_tail_bytes_q <= head_tail_bytes;
      ctx_port_q       <= head_port;
      ctx_voq_q        <= load_voq;
    end
  end

  // CHAINS
  genvar c;
  generate
    for (c = 0; c < CHAINS; c = c + 1) begin : g_chain
      localparam [CCNT_W-1:0] CHAIN_ID = c;
      wire [CHAIN_CNT_W-1:0] count = chain_count[c*CHAIN_CNT_W+:CHAIN_CNT_W];
      wire [CCNT_W-1:0] tail_idx = tail_idx_q[c*CCNT_W+:CCNT_W];
      wire [IDX_W-1:0] next_idx = {1'b0, tail_idx} + NEXT_STEP;
      wire [IDX_W-1:0] after_idx = {1'b0, tail_idx} + AFTER_STEP;
      wire next_eop = (next_idx == {1'b0, ctx_last_q});
      wire [CBYTES_W-1:0] next_bytes = next_eop ? ctx_tail_bytes_q : FULL_BYTES;
      wire [META_W-1:0] next_meta = {ctx_port_q, ctx_voq_q, ctx_seq_q, next_bytes, next_eop, 1'b0};
      wire busy = fetch_req_q[c] || fetch_wait_q[c];
      wire [CELL_W-1:0] link_data = lnk_rd_data[c*CELL_W+:CELL_W];
      wire [CELL_W-1:0] load_cell = (c == 0) ? head_first : head_second;
      wire load_push = (c == 0) ? 1'b1 : head_two;
      wire load_fetch = (c == 0) ? head_three : head_four;
      wire [CELL_W-1:0] fetch_next = chain_take[c] ? link_data : load_cell;
      wire [SEQ_W-1:0] head_seq = chain_head[c*ENTRY_W+META_SEQ_LSB+:SEQ_W];

      assign chain_more_after[c] = after_idx <= {1'b0, ctx_last_q};
      // A cell returned in the cycle of a park is queued and then purged with the others.
      assign chain_take[c] = fetch_wait_q[c] && lnk_rd_data_valid[c] && !ctx_drop;
      assign chain_room_two[c] = count <= CHAIN_ROOM_TWO;
      assign head_b[c] = !chain_empty[c] && keep_b_valid && (head_seq == keep_b_seq);
      assign head_keep[c] = (keep_a_valid && (head_seq == keep_a_seq)) || head_b[c];
      assign head_purge[c] = !chain_empty[c] && purge_q && (head_seq == purge_seq_q);

      // A lone entry is the chain's newest cell. It waits until the bank reads
      // its link entry, at the latest in the cycle it leaves, because the cell
      // can be reused and its entry rewritten as soon as it is freed.
      assign chain_hold[c] = (count == CHAIN_ONE) &&
          ((fetch_req_q[c] && !lnk_rd_granted[c]) ||
           (ctx_active_q && chain_more_q[c] && !fetch_req_q[c] && !fetch_wait_q[c]));

      assign chain_push[c] = (load && load_push) || chain_take[c];
      assign chain_push_data[c*ENTRY_W+:ENTRY_W] =
          chain_take[c] ? {link_data, next_meta} : {load_cell, (c == 0) ? head_meta0 : head_meta1};

      // A request is raised only with no read of the chain in flight and falls
      // after its grant, and the cell address holds until the data returns,
      // because the bank reads it in the cycle of lnk_rd_granted. A park or a drop
      // withdraws a pending request at any time. That is harmless, because the
      // link unit sets data valid only from a grant cycle in which the request
      // is still presented, and a return after the withdrawal is not taken.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fetch_req_q[c]               <= 1'b0;
          fetch_wait_q[c]              <= 1'b0;
          chain_more_q[c]              <= 1'b0;
          chain_done_q[c]              <= 1'b1;
          tail_idx_q[c*CCNT_W+:CCNT_W] <= {CCNT_W{1'b0}};
        end else if (ctx_abandon) begin
          fetch_req_q[c]  <= 1'b0;
          fetch_wait_q[c] <= 1'b0;
          chain_more_q[c] <= 1'b0;
          chain_done_q[c] <= 1'b1;
        end else if (load) begin
          fetch_req_q[c]               <= load_fetch;
          fetch_wait_q[c]              <= 1'b0;
          chain_more_q[c]              <= load_fetch;
          chain_done_q[c]              <= !load_fetch;
          tail_idx_q[c*CCNT_W+:CCNT_W] <= CHAIN_ID;
        end else if (chain_take[c]) begin
          fetch_req_q[c]               <= chain_more_after[c] && (count <= CHAIN_ROOM_TWO);
          fetch_wait_q[c]              <= 1'b0;
          chain_more_q[c]              <= chain_more_after[c];
          chain_done_q[c]              <= !chain_more_after[c];
          tail_idx_q[c*CCNT_W+:CCNT_W] <= next_idx[CCNT_W-1:0];
        end else if (fetch_req_q[c] && lnk_rd_granted[c]) begin
          fetch_req_q[c]  <= 1'b0;
          fetch_wait_q[c] <= 1'b1;
        end else if (ctx_active_q && !busy && chain_more_q[c] && (count <= CHAIN_ROOM_ONE)) begin
          fetch_req_q[c] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        // Loads and returns never meet, so the data select uses the faster one.
        if (load || chain_take[c]) begin
          fetch_cell_q[c*CELL_W+:CELL_W]       <= fetch_next;
          fetch_bank_q[c*NUM_BANKS+:NUM_BANKS] <= BANK_ONE << fetch_next[INDEX_W+:BANK_W];
        end
      end

      htm_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(CHAIN_DEPTH)
      ) u_cells (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (chain_push[c]),
          .push_data(chain_push_data[c*ENTRY_W+:ENTRY_W]),
          .pop      (chain_pop[c]),
          .pop_data (chain_head[c*ENTRY_W+:ENTRY_W]),
          .empty    (chain_empty[c]),
          .full     (chain_full[c]),
          .count    (chain_count[c*CHAIN_CNT_W+:CHAIN_CNT_W])
      );
    end
  endgenerate

  // FIRST LINK READ
  // Cell 0 of a frame loaded into empty chains waits for its own link read, and nothing is queued
  // ahead of it, so that read may go ahead of newer link writes at its bank.
  reg first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b0;
    end else if (ctx_abandon || lnk_rd_granted[0]) begin
      first_q <= 1'b0;
    end else if (load) begin
      first_q <= first_en && head_three && (&chain_empty);
    end
  end

  assign lnk_rd_valid = fetch_req_q;
  assign lnk_rd_first = first_q;
  assign lnk_rd_cell  = fetch_cell_q;
  assign lnk_rd_bank  = fetch_bank_q;

  // EMISSION
  // Every frame starts on the even chain, and the chains alternate within it.
  // While drop_en is high the cells of frames that are not kept are dropped
  // from the chain heads.
  reg emit_chain_q;

  assign emit_entry = emit_chain_q ? chain_head[ENTRY_W+:ENTRY_W] : chain_head[ENTRY_W-1:0];
  assign emit_valid = !chain_empty[emit_chain_q] && !chain_hold[emit_chain_q] &&
      (!drop_en || head_keep[emit_chain_q]) && !head_purge[emit_chain_q] &&
      !(hold_b && head_b[emit_chain_q]);
  wire emit = emit_valid && emit_take;

  generate
    for (c = 0; c < CHAINS; c = c + 1) begin : g_emit
      localparam EMIT_ID = c;
      assign chain_pop[c] = (emit && (emit_chain_q == EMIT_ID[0])) ||
          (drop_en && !chain_empty[c] && !head_keep[c]) || head_purge[c];
    end
  endgenerate

  assign ctx_idle = !ctx_active_q && !(|fetch_req_q) && !(|fetch_wait_q) && !(|lnk_rd_granted) &&
      !(|lnk_rd_data_valid) && (&chain_empty);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_chain_q <= 1'b0;
    end else if (emit) begin
      emit_chain_q <= emit_entry[META_EOP] ? 1'b0 : !emit_chain_q;
    end else if (park || (drop_en && ctx_idle)) begin
      emit_chain_q <= 1'b0;
    end
  end

  // PARKED FRAME
  // The next cell to emit is the head of the emit chain, and the cell after it the head of the
  // other chain. Its index follows from the newest cell of the chain and the queue count.
  wire [CHAIN_CNT_W-1:0] park_count = chain_count[emit_chain_q*CHAIN_CNT_W+:CHAIN_CNT_W];
  wire [CCNT_W-1:0] park_newest = tail_idx_q[emit_chain_q*CCNT_W+:CCNT_W];
  wire [CCNT_W-1:0] park_back = {{(CCNT_W - CHAIN_CNT_W) {1'b0}}, park_count - CHAIN_ONE} << 1;
  wire [CCNT_W-1:0] park_left = ctx_last_q - (park_newest - park_back) + 1'b1;
  wire [CELL_W-1:0] park_next =
      emit_chain_q ? chain_head[META_W+:CELL_W] : chain_head[ENTRY_W+META_W+:CELL_W];
  wire [LEN_W-1:0] park_len = {park_left, {OFFSET_W{1'b0}}};

  assign park_ok = ctx_active_q && keep_b_valid && (keep_b_seq == ctx_seq_q) && head_b[emit_chain_q] &&
      (emit_entry[META_EOP] || head_b[!emit_chain_q]);
  assign park_frame = {
    ctx_seq_q, ctx_voq_q, ctx_port_q, park_len, park_next, emit_entry[META_W+:CELL_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_q     <= 1'b0;
      purge_seq_q <= {SEQ_W{1'b0}};
    end else if (park) begin
      purge_q     <= 1'b1;
      purge_seq_q <= ctx_seq_q;
    end else if (!(|head_purge)) begin
      purge_q <= 1'b0;
    end
  end

  assign ctx_active   = ctx_active_q;
  assign ctx_seq      = ctx_seq_q;
  assign head_seq_hit = |head_b;

endmodule
