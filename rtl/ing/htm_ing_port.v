// One ingress port: cell FIFO, admission, bank allocation, cell links and frame completion.
module htm_ing_port (
    clk,
    rst_n,
    port_beat_valid,
    port_beat_data,
    port_beat_keep,
    port_beat_last,
    port_beat_user,
    port_admit_sop,
    port_admit_cell,
    port_lossless,
    port_bank_avail,
    port_bank_hold,
    port_bank_head,
    port_bank_above,
    port_pair_pref_hi,
    port_closed,
    port_borrow_oh,
    port_borrow_pair,
    port_pred_busy,
    port_pred_idle,
    port_pred_lossy,
    port_pred_shallow,
    port_bank_pop,
    port_wr_valid,
    port_wr_cell,
    port_wr_data,
    port_chg_valid,
    port_chg_class,
    port_chg_sop,
    port_link_valid,
    port_link_cell,
    port_link_next,
    port_link_ready,
    port_enq_valid,
    port_enq_voq,
    port_enq_desc,
    port_enq_ready,
    port_ret_valid,
    port_ret_cell,
    port_ret_class,
    port_ret_bank,
    port_ev_rx_frame,
    port_ev_rx_bytes,
    port_ev_drop,
    port_cf_full,
    port_frame_end,
    port_frame_enq
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;
  parameter PORT_ID = 0;
  parameter LOG_DELAY = 384;

  `include "htm_defs.vh"

  // SIZES
  localparam REASON_W = 3;
  localparam CF_DEPTH = 16;  // cell FIFO entries
  localparam CF_PTR_W = $clog2(CF_DEPTH);
  localparam CF_CNT_W = $clog2(CF_DEPTH + 1);
  localparam [CF_CNT_W-1:0] CF_FULL = CF_DEPTH;  // never reached
  localparam [CF_CNT_W-1:0] SKIP_LEVEL = CF_DEPTH / 2;  // below this a low owned pair is passed over
  localparam [CF_CNT_W-1:0] NOBUF_LEVEL = CF_DEPTH - 1;  // at this a waiting cell is dropped
  localparam LQ_DEPTH = 8;
  localparam EQ_DEPTH = 4;
  localparam SEQN_W = $clog2(LQ_DEPTH) + 2;  // link sequence, wraps
  localparam LINE_DEPTH = LOG_DELAY - 1;  // the exit is registered once more
  localparam AGE_W = $clog2(LOG_DELAY);
  // A frame still open this long after its first write is dropped, so that
  // its outcome is known before that cell leaves the log.
  localparam [AGE_W-1:0] AGE_LAST = LOG_DELAY - 9;
  // A frame open this long passes no pair over, so that the cells it still
  // holds in the FIFO are stored well before its age limit.
  localparam [AGE_W-1:0] PASS_AGE = LOG_DELAY * 2 / 3;
  localparam [PAIR_W-1:0] PORT_PAIR_NEXT = PORT_ID[PAIR_W-1:0] + 1'b1;  // pair of cycle 1
  localparam [PORT_W-1:0] PORT_NUM = PORT_ID;

  // CELL FIFO ENTRY {row, class, bytes, reason, late, store, eop, sop}
  localparam CF_SOP_BIT = 0;
  localparam CF_EOP_BIT = 1;
  localparam CF_STORE_BIT = 2;
  localparam CF_LATE_BIT = 3;
  localparam CF_REASON_LSB = 4;
  localparam CF_BYTES_LSB = CF_REASON_LSB + REASON_W;
  localparam CF_CLASS_LSB = CF_BYTES_LSB + CBYTES_W;
  localparam CF_ROW_LSB = CF_CLASS_LSB + CLASS_W;
  localparam CF_META_W = CF_ROW_LSB + ROW_W;
  localparam CF_CTRL_W = CF_REASON_LSB;  // {late, store, eop, sop}

  // END ENTRY {seq, row, class, desc}
  localparam END_DESC_LSB = 0;
  localparam END_CLASS_LSB = DESC_W;
  localparam END_ROW_LSB = END_CLASS_LSB + CLASS_W;
  localparam END_SEQ_LSB = END_ROW_LSB + ROW_W;
  localparam END_W = END_SEQ_LSB + SEQN_W;

  input wire clk;
  input wire rst_n;

  input wire port_beat_valid;
  input wire [BEAT_W-1:0] port_beat_data;
  input wire [KEEP_W-1:0] port_beat_keep;
  input wire port_beat_last;
  input wire [TUSER_IN_W-1:0] port_beat_user;

  input wire [NUM_CLASSES-1:0] port_admit_sop;
  input wire [NUM_CLASSES-1:0] port_admit_cell;
  input wire [NUM_CLASSES-1:0] port_lossless;

  input wire [NUM_BANKS-1:0] port_bank_avail;
  input wire [NUM_BANKS-1:0] port_bank_hold;
  input wire [NUM_BANKS*INDEX_W-1:0] port_bank_head;
  input wire [NUM_BANKS-1:0] port_bank_above;  // above the lossy floor
  input wire [NUM_PAIRS-1:0] port_pair_pref_hi;
  input wire port_closed;  // the owned pair is lent or passed over this cycle
  input wire [NUM_PAIRS-1:0] port_borrow_oh;  // pair lent to this port, or none
  input wire [PAIR_W-1:0] port_borrow_pair;
  output wire port_pred_busy;
  output wire port_pred_idle;
  output wire port_pred_lossy;
  output wire port_pred_shallow;  // the port may pass its low pair over
  output wire [NUM_BANKS-1:0] port_bank_pop;

  output reg port_wr_valid;
  output reg [CELL_W-1:0] port_wr_cell;
  output wire [CELL_DATA_W-1:0] port_wr_data;
  output reg port_chg_valid;
  output reg [CLASS_W-1:0] port_chg_class;
  output reg port_chg_sop;

  output wire port_link_valid;
  output wire [CELL_W-1:0] port_link_cell;
  output wire [CELL_W-1:0] port_link_next;
  input wire port_link_ready;
  output wire port_enq_valid;
  output wire [VOQ_W-1:0] port_enq_voq;
  output wire [DESC_W-1:0] port_enq_desc;
  input wire port_enq_ready;
  output wire port_ret_valid;
  output wire [CELL_W-1:0] port_ret_cell;
  output wire [CLASS_W-1:0] port_ret_class;
  output wire [NUM_BANKS-1:0] port_ret_bank;

  output reg port_ev_rx_frame;
  output reg [LEN_W-1:0] port_ev_rx_bytes;
  output reg [NUM_DROPS-1:0] port_ev_drop;

  output wire port_cf_full;
  output wire port_frame_end;  // a frame ended at the decision, stored or dropped
  output wire port_frame_enq;  // and it is enqueued

  // SEGMENTATION
  wire                   seg_cell_write;
  wire                   seg_cell_valid;
  wire [CELL_DATA_W-1:0] seg_cell_data;
  wire                   seg_cell_sop;
  wire                   seg_cell_eop;
  wire                   seg_cell_store;
  wire                   seg_cell_late;
  wire [   REASON_W-1:0] seg_cell_reason;
  wire [   CBYTES_W-1:0] seg_cell_bytes;
  wire [    CLASS_W-1:0] seg_cell_class;
  wire [      ROW_W-1:0] seg_cell_row;

  htm_ing_seg #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_seg (
      .clk            (clk),
      .rst_n          (rst_n),
      .seg_beat_valid (port_beat_valid),
      .seg_beat_data  (port_beat_data),
      .seg_beat_keep  (port_beat_keep),
      .seg_beat_last  (port_beat_last),
      .seg_beat_user  (port_beat_user),
      .seg_cell_write (seg_cell_write),
      .seg_cell_valid (seg_cell_valid),
      .seg_cell_data  (seg_cell_data),
      .seg_cell_sop   (seg_cell_sop),
      .seg_cell_eop   (seg_cell_eop),
      .seg_cell_store (seg_cell_store),
      .seg_cell_late  (seg_cell_late),
      .seg_cell_reason(seg_cell_reason),
      .seg_cell_bytes (seg_cell_bytes),
      .seg_cell_class (seg_cell_class),
      .seg_cell_row   (seg_cell_row)
  );

  // CELL FIFO
  // Every beat writes its cell candidate into the slot at the write pointer,
  // and only a real push moves the pointer. The FIFO never holds CF_DEPTH
  // entries, so that slot is never a live one, and the write enables stay off
  // the segmentation logic. The data RAM is read at the head slot every cycle,
  // so the word popped in one cycle drives the write bus in the next. The head
  // metadata has a register of its own to keep the slot mux off the decision.
  wire cf_pop;
  reg [CF_META_W-1:0] cf_meta_q[0:CF_DEPTH-1];
  reg cf_head_valid_q;
  reg [CF_CTRL_W-1:0] cf_head_q;  // control bits of the head, the rest is read from its slot
  reg [CF_CNT_W-1:0] cf_level_q;  // entries, head included, before the last pop
  reg [CF_PTR_W-1:0] cf_wr_ptr_q;
  reg [CF_PTR_W-1:0] cf_rd_ptr_q;  // slot of the head entry
  reg [CF_PTR_W-1:0] cf_next_ptr_q;  // slot behind it

  wire [CF_META_W-1:0] cf_push_meta = {
    seg_cell_row,
    seg_cell_class,
    seg_cell_bytes,
    seg_cell_reason,
    seg_cell_late,
    seg_cell_store,
    seg_cell_eop,
    seg_cell_sop
  };

  wire cf_push = seg_cell_valid;
  // The pop is decided late in the cycle, so the level register takes it a
  // cycle later and every use starts from the corrected level.
  reg cf_pop_q;
  wire [CF_CNT_W-1:0] cf_level = cf_level_q - {{(CF_CNT_W - 1) {1'b0}}, cf_pop_q};
  wire cf_behind = (cf_level > 1);

  // The metadata slot is written in every cycle, beat or not, to keep the
  // beat flag off the enables of the whole array.
  always @(posedge clk) begin
    cf_meta_q[cf_wr_ptr_q] <= cf_push_meta;
  end

  // The admit bits that the head will sample are selected by one-hot flops
  // loaded with it, so the late admit inputs meet a single AND-OR.
  reg [NUM_CLASSES-1:0] cf_sel_sop_q;
  reg [NUM_CLASSES-1:0] cf_sel_cell_q;
  wire [CF_META_W-1:0] cf_head_next = cf_behind ? cf_meta_q[cf_next_ptr_q] : cf_push_meta;
  wire [NUM_CLASSES-1:0] cf_class_oh_next = {{(NUM_CLASSES - 1) {1'b0}}, 1'b1} <<
      cf_head_next[CF_CLASS_LSB+:CLASS_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_sel_sop_q  <= {NUM_CLASSES{1'b0}};
      cf_sel_cell_q <= {NUM_CLASSES{1'b0}};
    end else if (!cf_head_valid_q || cf_pop) begin
      cf_sel_sop_q  <= cf_head_next[CF_SOP_BIT] ? cf_class_oh_next : {NUM_CLASSES{1'b0}};
      cf_sel_cell_q <= cf_head_next[CF_SOP_BIT] ? {NUM_CLASSES{1'b0}} : cf_class_oh_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_head_valid_q <= 1'b0;
      cf_head_q       <= {CF_CTRL_W{1'b0}};
      cf_level_q      <= {CF_CNT_W{1'b0}};
      cf_pop_q        <= 1'b0;
      cf_wr_ptr_q     <= {CF_PTR_W{1'b0}};
      cf_rd_ptr_q     <= {CF_PTR_W{1'b0}};
      cf_next_ptr_q   <= {{(CF_PTR_W - 1) {1'b0}}, 1'b1};
    end else begin
      if (!cf_head_valid_q || cf_pop) begin
        cf_head_valid_q <= cf_behind || cf_push;
        cf_head_q       <= cf_head_next[CF_CTRL_W-1:0];
      end
      if (cf_push) begin
        cf_wr_ptr_q <= cf_wr_ptr_q + 1'b1;
      end
      if (cf_pop) begin
        cf_rd_ptr_q   <= cf_next_ptr_q;
        cf_next_ptr_q <= cf_next_ptr_q + 1'b1;
      end
      cf_level_q <= cf_level + {{(CF_CNT_W - 1) {1'b0}}, cf_push};
      cf_pop_q   <= cf_pop;
    end
  end

  htm_ram_1r1w #(
      .DEPTH(CF_DEPTH),
      .WIDTH(CELL_DATA_W)
  ) u_cf_data (
      .clk    (clk),
      .wr_en  (seg_cell_write),
      .wr_addr(cf_wr_ptr_q),
      .wr_data(seg_cell_data),
      .rd_en  (cf_head_valid_q),
      .rd_addr(cf_rd_ptr_q),
      .rd_data(port_wr_data)
  );

  assign port_cf_full = (cf_level == CF_FULL);

  // HEAD ENTRY
  wire h_valid = cf_head_valid_q;
  wire h_sop = cf_head_q[CF_SOP_BIT];
  wire h_eop = cf_head_q[CF_EOP_BIT];
  wire h_store = cf_head_q[CF_STORE_BIT];
  wire h_late = cf_head_q[CF_LATE_BIT];
  // The data fields of the head are read from its slot, which stays live until
  // the pop, to keep them off the head load enable.
  // the control bits come from the head register
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CF_META_W-1:0] h_entry = cf_meta_q[cf_rd_ptr_q];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CF_META_W-1:CF_CTRL_W] h_slot = h_entry[CF_META_W-1:CF_CTRL_W];
  wire [REASON_W-1:0] h_reason = h_slot[CF_REASON_LSB+:REASON_W];
  wire [CBYTES_W-1:0] h_bytes = h_slot[CF_BYTES_LSB+:CBYTES_W];
  wire [CLASS_W-1:0] h_class = h_slot[CF_CLASS_LSB+:CLASS_W];
  wire [ROW_W-1:0] h_row = h_slot[CF_ROW_LSB+:ROW_W];

  // FRAME STATE
  reg fr_drop_q;
  reg [REASON_W-1:0] fr_reason_q;
  reg fr_one_q;  // one cell of the frame stored
  reg fr_many_q;  // two or more stored
  reg [LEN_W-1:0] fr_bytes_q;  // bytes stored before the last decision
  reg [CBYTES_W-1:0] fr_add_q;  // bytes of the cell stored at the last decision
  reg [CELL_W-1:0] fr_first_q;
  reg [CELL_W-1:0] fr_second_q;
  reg [CELL_W-1:0] fr_prev1_q;  // last cell stored
  reg [CELL_W-1:0] fr_prev2_q;  // the one before
  wire [CELL_W-1:0] fr_first;
  wire [CELL_W-1:0] fr_second;
  wire [CELL_W-1:0] fr_prev1;
  wire [CELL_W-1:0] fr_prev2;

  reg fr_open_q;  // cells stored, last entry not handled, not dropped
  reg fr_expire_q;  // the frame reached its age limit, if still open
  reg [AGE_W-1:0] fr_age_q;  // cycles since its first write
  wire fr_expire = fr_expire_q && fr_open_q;
  wire fr_dropping = (fr_drop_q && !h_sop) || fr_expire;
  // The store decision arrives late, so its bytes are added in the next cycle.
  wire [LEN_W-1:0] fr_bytes = h_sop ? {LEN_W{1'b0}} :
      fr_bytes_q + {{(LEN_W - CBYTES_W) {1'b0}}, fr_add_q};
  wire fr_none = h_sop || (!fr_one_q && !fr_many_q);
  wire fr_one = !h_sop && fr_one_q;
  wire fr_need_link = !h_sop && fr_many_q;

  // OWNED PAIR
  // The write bus is registered, so the choice made now is for pair (p + t + 1).
  // A one-hot copy of the pair selects the hold inputs with one AND-OR.
  reg [PAIR_W-1:0] own_pair_q;
  reg [NUM_PAIRS-1:0] own_pair_oh_q;
  localparam [NUM_PAIRS-1:0] PORT_PAIR_OH = {{(NUM_PAIRS - 1) {1'b0}}, 1'b1} << PORT_PAIR_NEXT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_pair_q    <= PORT_PAIR_NEXT;
      own_pair_oh_q <= PORT_PAIR_OH;
    end else begin
      own_pair_q    <= own_pair_q + 1'b1;
      own_pair_oh_q <= {own_pair_oh_q[NUM_PAIRS-2:0], own_pair_oh_q[NUM_PAIRS-1]};
    end
  end

  // HEAD CLASS
  // The lossless flags arrive late, so the head's lossy flag is registered
  // and follows a change of the flags one cycle later.
  wire [NUM_CLASSES-1:0] h_class_oh = cf_sel_sop_q | cf_sel_cell_q;
  reg h_lossy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_lossy_q <= 1'b0;
    end else if (!cf_head_valid_q || cf_pop) begin
      h_lossy_q <= |(cf_class_oh_next & ~port_lossless);
    end else begin
      h_lossy_q <= |(h_class_oh & ~port_lossless);
    end
  end

  // USABLE BANKS
  // A lossy cell only takes a bank above the floor.
  reg [NUM_PAIRS-1:0] ok_lo_all;
  reg [NUM_PAIRS-1:0] ok_hi_all;
  reg [NUM_PAIRS-1:0] above_lo_all;
  reg [NUM_PAIRS-1:0] above_hi_all;
  integer q;

  always @(*) begin
    for (q = 0; q < NUM_PAIRS; q = q + 1) begin
      above_lo_all[q] = port_bank_above[2*q];
      above_hi_all[q] = port_bank_above[2*q+1];
      ok_lo_all[q] = port_bank_avail[2*q] && !port_bank_hold[2*q] &&
          (!h_lossy_q || above_lo_all[q]);
      ok_hi_all[q] = port_bank_avail[2*q+1] && !port_bank_hold[2*q+1] &&
          (!h_lossy_q || above_hi_all[q]);
    end
  end

  // OWNED AND BORROWED PAIR
  // The owned pair is closed when the match lent it, which it does only while
  // no cell can reach the head, or when the port passes it over because it is
  // low and the FIFO is shallow. Both come from one flop of the match.
  wire own_ok_lo = |(ok_lo_all & own_pair_oh_q) && !port_closed;
  wire own_ok_hi = |(ok_hi_all & own_pair_oh_q) && !port_closed;
  wire own_pick_hi = own_ok_hi && (!own_ok_lo || port_pair_pref_hi[own_pair_q]);
  wire bor_ok_lo = |(ok_lo_all & port_borrow_oh);
  wire bor_ok_hi = |(ok_hi_all & port_borrow_oh);
  wire bor_pick_hi = bor_ok_hi && (!bor_ok_lo || port_pair_pref_hi[port_borrow_pair]);
  wire bor_use = bor_ok_lo || bor_ok_hi;
  wire own_use = own_ok_lo || own_ok_hi;
  wire [BANK_W-1:0] own_bank = own_use ? {own_pair_q, own_pick_hi} :
                                         {port_borrow_pair, bor_pick_hi};
  wire [INDEX_W-1:0] own_index = port_bank_head[own_bank*INDEX_W+:INDEX_W];
  wire [CELL_W-1:0] own_cell = {own_bank, own_index};

  // LOSSY FLOOR
  // A lossy cell that has pairs open to it and finds no bank above the floor
  // in them ends its frame. A pair passed over is not open, so that cell waits.
  wire [NUM_PAIRS-1:0] open_oh = (port_closed ? {NUM_PAIRS{1'b0}} : own_pair_oh_q) | port_borrow_oh;
  wire floor_block = h_lossy_q && (|open_oh) && !(|((above_lo_all | above_hi_all) & open_oh));

  // ADMISSION
  wire admit = |(port_admit_sop & cf_sel_sop_q) || |(port_admit_cell & cf_sel_cell_q);
  wire [REASON_W-1:0] refuse_reason = port_lossless[h_class] ? DROP_HEADROOM[REASON_W-1:0] :
                                      h_sop ? DROP_LOSSY_SOP[REASON_W-1:0] :
                                              DROP_LOSSY_MID[REASON_W-1:0];

  // ROOM DOWNSTREAM
  // The first cell of a frame reserves the end-queue entry that the frame will
  // need, so ending a frame never waits.
  wire lq_full;
  wire eq_full;
  wire lq_room = !fr_need_link || !lq_full;
  wire eq_room = !h_sop || !eq_full;
  wire can_store = (own_use || bor_use) && lq_room && eq_room;
  wire nobuf = (cf_level >= NOBUF_LEVEL);

  // DECISION
  wire try = h_valid && !fr_dropping && h_store && admit && !h_late;
  wire al_skip = h_valid && fr_dropping;
  wire al_marker = h_valid && !fr_dropping && !h_store;
  wire al_refuse = h_valid && !fr_dropping && h_store && !admit;
  wire al_late = h_valid && !fr_dropping && h_store && admit && h_late;
  wire al_floor = try && floor_block;
  wire al_store = try && !floor_block && can_store;
  wire al_nobuf = try && !floor_block && !can_store && nobuf;
  wire al_new_drop = al_marker || al_refuse || al_late || al_nobuf || al_floor;
  wire [REASON_W-1:0] al_reason = (al_refuse || al_floor) ? refuse_reason :
                                  al_nobuf  ? DROP_NOBUF[REASON_W-1:0] :
                                              h_reason;
  wire al_finish_drop = (al_new_drop || al_skip) && h_eop;
  wire [REASON_W-1:0] al_finish_reason = !al_skip ? al_reason :
                                         fr_expire ? DROP_NOBUF[REASON_W-1:0] : fr_reason_q;

  // Same as al_skip || al_new_drop || al_store, with the late admit and bank
  // terms last.
  wire pop_base = h_valid && (fr_dropping || !h_store || h_late);
  wire pop_try = h_valid && !fr_dropping && h_store && !h_late;
  assign cf_pop = pop_base || (pop_try && (!admit || floor_block || can_store || nobuf));
  assign port_bank_pop = al_store ? ({{(NUM_BANKS - 1) {1'b0}}, 1'b1} << own_bank) :
                                    {NUM_BANKS{1'b0}};

  // FRAME STATE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_drop_q   <= 1'b0;
      fr_reason_q <= {REASON_W{1'b0}};
      fr_one_q    <= 1'b0;
      fr_many_q   <= 1'b0;
      fr_bytes_q  <= {LEN_W{1'b0}};
      fr_add_q <= {CBYTES_W{1'b0}};
    end else begin
      if (cf_pop) begin
        fr_drop_q  <= !h_eop && (fr_dropping || al_new_drop);
        fr_one_q   <= al_store ? fr_none : fr_one;
        fr_many_q  <= fr_need_link || (al_store && fr_one);
        fr_bytes_q <= fr_bytes;
        fr_add_q   <= al_store ? h_bytes : {CBYTES_W{1'b0}};
        if (al_new_drop) begin
          fr_reason_q <= al_reason;
        end
      end
      if (fr_expire) begin
        fr_drop_q   <= !(cf_pop && h_eop);
        fr_reason_q <= DROP_NOBUF[REASON_W-1:0];
      end
    end
  end

  // FRAME CELLS
  // The cell stored at a decision reaches these registers a cycle later,
  // through the write register, so the store decision drives no enable here.
  reg st_none_q;  // the last store was the first cell of its frame
  reg st_one_q;  // the last store was the second

  assign fr_prev1  = port_wr_valid ? port_wr_cell : fr_prev1_q;
  assign fr_prev2  = port_wr_valid ? fr_prev1_q : fr_prev2_q;
  assign fr_first  = (port_wr_valid && st_none_q) ? port_wr_cell : fr_first_q;
  assign fr_second = (port_wr_valid && st_one_q) ? port_wr_cell : fr_second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_none_q   <= 1'b0;
      st_one_q    <= 1'b0;
      fr_first_q  <= {CELL_W{1'b0}};
      fr_second_q <= {CELL_W{1'b0}};
      fr_prev1_q  <= {CELL_W{1'b0}};
      fr_prev2_q  <= {CELL_W{1'b0}};
    end else begin
      st_none_q   <= fr_none;
      st_one_q    <= fr_one;
      fr_first_q  <= fr_first;
      fr_second_q <= fr_second;
      fr_prev1_q  <= fr_prev1;
      fr_prev2_q  <= fr_prev2;
    end
  end

  // FRAME AGE
  // The age restarts at the write of a first cell, and the limit is taken
  // from flops only. A frame that closes in the cycle the limit is reached
  // leaves fr_open_q low, which cancels the flag.
  wire fr_close = fr_expire || al_new_drop || (cf_pop && h_eop);
  wire fr_first_write = port_wr_valid && st_none_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_open_q   <= 1'b0;
      fr_expire_q <= 1'b0;
      fr_age_q    <= {AGE_W{1'b0}};
    end else begin
      fr_open_q   <= (fr_open_q && !fr_close) || (al_store && !h_eop);
      fr_expire_q <= fr_open_q && !fr_first_write && (fr_age_q == AGE_LAST);
      fr_age_q    <= fr_first_write ? {{(AGE_W - 1) {1'b0}}, 1'b1} : fr_age_q + 1'b1;
    end
  end

  // WRITE AND CHARGE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_wr_valid  <= 1'b0;
      port_wr_cell   <= {CELL_W{1'b0}};
      port_chg_valid <= 1'b0;
      port_chg_class <= {CLASS_W{1'b0}};
      port_chg_sop   <= 1'b0;
    end else begin
      port_wr_valid  <= al_store;
      port_chg_valid <= al_store;
      port_wr_cell   <= own_cell;
      port_chg_class <= h_class;
      port_chg_sop   <= h_sop;
    end
  end

  // LINK QUEUE
  wire                lq_push = al_store && fr_need_link;
  wire                lq_pop;
  wire                lq_empty;
  wire [2*CELL_W-1:0] lq_head;
  reg  [  SEQN_W-1:0] lq_pushed_q;
  reg  [  SEQN_W-1:0] lq_sent_q;

  htm_fifo #(
      .WIDTH(2 * CELL_W),
      .DEPTH(LQ_DEPTH),
      .WRITE_AHEAD(1)
  ) u_lq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (lq_push),
      .push_data({fr_prev2, own_cell}),
      .pop      (lq_pop),
      .pop_data (lq_head),
      .empty    (lq_empty),
      .full     (lq_full),
      /* verilator lint_off PINCONNECTEMPTY */
      // the full flag is enough here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire [SEQN_W-1:0] lq_pushed_next = lq_pushed_q + {{(SEQN_W - 1) {1'b0}}, lq_push};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_pushed_q <= {SEQN_W{1'b0}};
      lq_sent_q   <= {SEQN_W{1'b0}};
    end else begin
      lq_pushed_q <= lq_pushed_next;
      if (lq_pop) begin
        lq_sent_q <= lq_sent_q + 1'b1;
      end
    end
  end

  // END QUEUE
  // An entry waits until the link count reaches the one it was pushed with,
  // so a frame's enqueue follows its last link write.
  wire enq_push = al_store && h_eop;
  wire eq_push = enq_push;

  assign port_frame_end = enq_push || al_finish_drop;
  assign port_frame_enq = enq_push;
  wire eq_pop;
  wire eq_empty;
  wire [END_W-1:0] eq_head;

  wire [LEN_W-1:0] end_len = fr_bytes + {{(LEN_W - CBYTES_W) {1'b0}}, h_bytes};
  wire [CELL_W-1:0] end_first = fr_none ? own_cell : fr_first;
  wire [CELL_W-1:0] end_second = fr_one ? own_cell : fr_none ? own_cell : fr_second;
  wire [DESC_W-1:0] end_desc = {PORT_NUM, end_len, end_second, end_first};
  wire [END_W-1:0] eq_push_data = {lq_pushed_next, h_row, h_class, end_desc};

  htm_fifo #(
      .WIDTH(END_W),
      .DEPTH(EQ_DEPTH),
      .WRITE_AHEAD(1)
  ) u_eq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (eq_push),
      .push_data(eq_push_data),
      .pop      (eq_pop),
      .pop_data (eq_head),
      .empty    (eq_empty),
      .full     (eq_full),
      /* verilator lint_off PINCONNECTEMPTY */
      // the full flag is enough here
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // QUEUE MANAGER PORTS
  wire eq_go = !eq_empty && (eq_head[END_SEQ_LSB+:SEQN_W] == lq_sent_q);

  assign port_link_valid = !lq_empty && !eq_go;
  assign port_link_cell  = lq_head[CELL_W+:CELL_W];
  assign port_link_next  = lq_head[0+:CELL_W];
  assign lq_pop          = port_link_valid && port_link_ready;

  assign port_enq_valid  = eq_go;
  assign port_enq_voq    = {eq_head[END_ROW_LSB+:ROW_W], eq_head[END_CLASS_LSB+:CLASS_W]};
  assign port_enq_desc   = eq_head[END_DESC_LSB+:DESC_W];
  assign eq_pop          = port_enq_valid && port_enq_ready;

  // CELL LOG
  // A frame that stored cells is decided once: enqueued, dropped at one of
  // its entries, or dropped for its age.
  reg log_end_valid_q;
  reg log_end_discard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_end_valid_q   <= 1'b0;
      log_end_discard_q <= 1'b0;
    end else begin
      log_end_valid_q   <= enq_push || (al_new_drop && !fr_none) || fr_expire;
      log_end_discard_q <= !enq_push;
    end
  end

  htm_ing_log #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_DESTS (NUM_DESTS),
      .NUM_CELLS (NUM_CELLS),
      .NUM_BANKS (NUM_BANKS),
      .LINE_DEPTH(LINE_DEPTH)
  ) u_log (
      .clk            (clk),
      .rst_n          (rst_n),
      .log_wr_valid   (port_wr_valid),
      .log_wr_cell    (port_wr_cell),
      .log_wr_class   (port_chg_class),
      .log_wr_first   (st_none_q),
      .log_end_valid  (log_end_valid_q),
      .log_end_discard(log_end_discard_q),
      .log_ret_valid  (port_ret_valid),
      .log_ret_cell   (port_ret_cell),
      .log_ret_class  (port_ret_class),
      .log_ret_bank   (port_ret_bank)
  );

  // SPARE PAIR PREDICTION
  // Read two cycles ahead of the decision they serve. Idle is exact: no entry
  // can reach the head in time. Busy is the rest, so a cell whose last beat
  // arrives now can already ask for a pair. The class is that of the oldest
  // entry.
  wire [CLASS_W-1:0] pred_class = cf_head_valid_q ? h_class : seg_cell_class;
  assign port_pred_idle = (cf_level == {CF_CNT_W{1'b0}}) && !cf_push && !port_beat_valid;
  assign port_pred_busy = !port_pred_idle;
  assign port_pred_lossy = !port_lossless[pred_class];
  assign port_pred_shallow = (cf_level < SKIP_LEVEL) && !(fr_open_q && (fr_age_q >= PASS_AGE));

  // EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ev_rx_frame <= 1'b0;
      port_ev_rx_bytes <= {LEN_W{1'b0}};
      port_ev_drop     <= {NUM_DROPS{1'b0}};
    end else begin
      port_ev_rx_frame <= port_enq_valid && port_enq_ready;
      port_ev_rx_bytes <= (port_enq_valid && port_enq_ready) ?
          port_enq_desc[DESC_LEN_LSB+:LEN_W] : {LEN_W{1'b0}};
      port_ev_drop     <= al_finish_drop ?
          ({{(NUM_DROPS - 1) {1'b0}}, 1'b1} << al_finish_reason) : {NUM_DROPS{1'b0}};
    end
  end

endmodule
