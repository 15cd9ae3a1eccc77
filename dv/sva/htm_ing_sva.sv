module htm_ing_sva (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    ing_adm_chg_valid,
    ing_adm_chg_class,
    ing_adm_chg_sop,
    ing_buf_wr_valid,
    ing_buf_wr_cell,
    ing_bank_wr_mask,
    ing_qm_link_valid,
    ing_qm_link_cell,
    ing_qm_link_next,
    qm_ing_link_ready,
    ing_qm_enq_valid,
    ing_qm_enq_voq,
    ing_qm_enq_desc,
    qm_ing_enq_ready,
    rd_free_valid,
    rd_free_cell,
    rd_free_port,
    rd_free_class,
    ing_rd_free_ready,
    ing_adm_ref_valid,
    ing_adm_ref_port,
    ing_adm_ref_class,
    ing_free_count,
    ing_ev_rx_frame,
    ing_ev_rx_bytes,
    ing_ev_drop,
    free_bank_pop,
    free_bank_avail,
    free_bank_push,
    free_ram_wr,
    free_ram_rd,
    free_ram_count,
    port_cf_full,
    log_ret_valid,
    log_ret_cell,
    log_ret_class,
    s_axis_tlast,
    port_frame_end,
    port_frame_enq,
    spare_closed,
    spare_passed
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;
  parameter LOG_DELAY = 384;

  `include "htm_defs.vh"

  localparam int P = NUM_PORTS;
  localparam int ListW = INDEX_W + 1;
  localparam int LagRing = 32;
  localparam int LagRingW = 5;

  input wire clk;
  input wire rst_n;
  input wire [P-1:0] s_axis_tvalid;
  input wire [P-1:0] s_axis_tready;
  input wire [P-1:0] ing_adm_chg_valid;
  input wire [P*CLASS_W-1:0] ing_adm_chg_class;
  input wire [P-1:0] ing_adm_chg_sop;
  input wire [P-1:0] ing_buf_wr_valid;
  input wire [P*CELL_W-1:0] ing_buf_wr_cell;
  input wire [NUM_BANKS-1:0] ing_bank_wr_mask;
  input wire [P-1:0] ing_qm_link_valid;
  input wire [P*CELL_W-1:0] ing_qm_link_cell;
  input wire [P*CELL_W-1:0] ing_qm_link_next;
  input wire [P-1:0] qm_ing_link_ready;
  input wire [P-1:0] ing_qm_enq_valid;
  input wire [P*VOQ_W-1:0] ing_qm_enq_voq;
  input wire [P*DESC_W-1:0] ing_qm_enq_desc;
  input wire [P-1:0] qm_ing_enq_ready;
  input wire [NUM_OUTPUTS-1:0] rd_free_valid;
  input wire [NUM_OUTPUTS*CELL_W-1:0] rd_free_cell;
  input wire [NUM_OUTPUTS*PORT_W-1:0] rd_free_port;
  input wire [NUM_OUTPUTS*CLASS_W-1:0] rd_free_class;
  input wire [NUM_OUTPUTS-1:0] ing_rd_free_ready;
  input wire [REF_LANES-1:0] ing_adm_ref_valid;
  input wire [REF_LANES*PORT_W-1:0] ing_adm_ref_port;
  input wire [REF_LANES*CLASS_W-1:0] ing_adm_ref_class;
  input wire [CNT_W-1:0] ing_free_count;
  input wire [P-1:0] ing_ev_rx_frame;
  input wire [P*LEN_W-1:0] ing_ev_rx_bytes;
  input wire [P*NUM_DROPS-1:0] ing_ev_drop;
  input wire [NUM_BANKS-1:0] free_bank_pop;
  input wire [NUM_BANKS-1:0] free_bank_avail;
  input wire [2*NUM_BANKS-1:0] free_bank_push;
  input wire [NUM_BANKS-1:0] free_ram_wr;
  input wire [NUM_BANKS-1:0] free_ram_rd;
  input wire [NUM_BANKS*ListW-1:0] free_ram_count;
  input wire [P-1:0] port_cf_full;
  input wire [P-1:0] log_ret_valid;
  input wire [P*CELL_W-1:0] log_ret_cell;
  input wire [P*CLASS_W-1:0] log_ret_class;
  input wire [P-1:0] s_axis_tlast;
  input wire [P-1:0] port_frame_end;
  input wire [P-1:0] port_frame_enq;
  input wire [P-1:0] spare_closed;
  input wire [P-1:0] spare_passed;

  // CYCLE COUNT
  // t of the pair rotation, zero in the first cycle out of reset
  logic [PAIR_W-1:0] cycle_q;
  logic [31:0] now_q;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) cycle_q <= '0;
    else cycle_q <= cycle_q + 1'b1;

  // READY
  a_tready :
  assert property (@(posedge clk) s_axis_tready == {P{rst_n}});

  // FREE COUNT
  a_free_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) ing_free_count <= NUM_CELLS);
  a_free_count_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> ing_free_count == NUM_CELLS);

  // BANK WRITES
  logic [NUM_BANKS-1:0] wr_mask_expect;
  logic wr_conflict;

  always_comb begin
    wr_mask_expect = '0;
    wr_conflict = 1'b0;
    for (int p = 0; p < P; p++) begin
      if (ing_buf_wr_valid[p]) begin
        if (wr_mask_expect[ing_buf_wr_cell[p*CELL_W+INDEX_W+:BANK_W]]) wr_conflict = 1'b1;
        wr_mask_expect[ing_buf_wr_cell[p*CELL_W+INDEX_W+:BANK_W]] = 1'b1;
      end
    end
  end

  a_no_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_conflict);
  a_wr_mask :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bank_wr_mask == wr_mask_expect);

  // PAIRS
  // A port writes its owned pair or a pair that another port owns and leaves
  // unused in that cycle. Pairs that no port owns are never written.
  logic [NUM_PAIRS-1:0] pair_written;
  logic pair_twice;
  logic [P-1:0] pair_spare;
  logic [P-1:0] pair_unowned;

  always_comb begin
    pair_written = '0;
    pair_twice   = 1'b0;
    pair_spare   = '0;
    pair_unowned = '0;
    for (int p = 0; p < P; p++) begin
      logic [PAIR_W-1:0] pair;
      logic [PAIR_W-1:0] owner;
      pair  = ing_buf_wr_cell[p*CELL_W+INDEX_W+1+:PAIR_W];
      owner = PAIR_W'(pair - cycle_q);
      if (ing_buf_wr_valid[p]) begin
        if (pair_written[pair]) pair_twice = 1'b1;
        pair_written[pair] = 1'b1;
        pair_spare[p] = (pair != PAIR_W'(PAIR_W'(p) + cycle_q));
        pair_unowned[p] = (int'(owner) >= P);
      end
    end
  end

  a_pair_once :
  assert property (@(posedge clk) disable iff (!rst_n) !pair_twice);
  a_pair_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pair_unowned == '0);

  // PER PORT
  for (genvar p = 0; p < P; p++) begin : gen_port

    a_charge_with_write :
    assert property (@(posedge clk) disable iff (!rst_n) ing_adm_chg_valid[p] == ing_buf_wr_valid[p]);

    // An owned pair that is lent or passed over at the decision is not written
    // by its owner in the next cycle.
    a_closed_unused :
    assert property (@(posedge clk) disable iff (!rst_n) ing_buf_wr_valid[p] && $past(
        spare_closed[p]
    ) |-> pair_spare[p]);

    a_link_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_qm_link_valid[p] && !qm_ing_link_ready[p] |=> ing_qm_link_valid[p] &&
        $stable(
        ing_qm_link_cell[p*CELL_W+:CELL_W]
    ) && $stable(
        ing_qm_link_next[p*CELL_W+:CELL_W]
    ));

    a_enq_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_qm_enq_valid[p] && !qm_ing_enq_ready[p] |=> ing_qm_enq_valid[p] &&
        $stable(
        ing_qm_enq_voq[p*VOQ_W+:VOQ_W]
    ) && $stable(
        ing_qm_enq_desc[p*DESC_W+:DESC_W]
    ));

    a_enq_desc :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_qm_enq_valid[p] |->
        ing_qm_enq_desc[p*DESC_W+DESC_PORT_LSB+:PORT_W] == PORT_W'(p) &&
        ing_qm_enq_desc[p*DESC_W+DESC_LEN_LSB+:LEN_W] >= MIN_FRAME &&
        ing_qm_enq_desc[p*DESC_W+DESC_LEN_LSB+:LEN_W] <= MAX_FRAME);

    a_one_at_a_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(ing_qm_link_valid[p] && ing_qm_enq_valid[p]));

    // DELAY LINE
    // A cell the log returns was written by this port exactly LOG_DELAY
    // cycles before its refund, with the class it was charged to.
    logic [LOG_DELAY-1:0] wr_line_valid;
    logic [CELL_W-1:0] wr_line_cell[LOG_DELAY];
    logic [CLASS_W-1:0] wr_line_class[LOG_DELAY];

    always @(posedge clk or negedge rst_n)
      if (!rst_n) wr_line_valid <= '0;
      else begin
        wr_line_valid <= {wr_line_valid[LOG_DELAY-2:0], ing_buf_wr_valid[p]};
        wr_line_cell[0] <= ing_buf_wr_cell[p*CELL_W+:CELL_W];
        wr_line_class[0] <= ing_adm_chg_class[p*CLASS_W+:CLASS_W];
        for (int d = 1; d < LOG_DELAY; d++) begin
          wr_line_cell[d]  <= wr_line_cell[d-1];
          wr_line_class[d] <= wr_line_class[d-1];
        end
      end

    logic [CELL_W-1:0] ret_cell_q;
    always @(posedge clk) ret_cell_q <= log_ret_cell[p*CELL_W+:CELL_W];

    a_log_delay :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_adm_ref_valid[NUM_OUTPUTS+p] |->
        wr_line_valid[LOG_DELAY-1] && ret_cell_q == wr_line_cell[LOG_DELAY-1] &&
        ing_adm_ref_port[(NUM_OUTPUTS+p)*PORT_W+:PORT_W] == PORT_W'(p) &&
        ing_adm_ref_class[(NUM_OUTPUTS+p)*CLASS_W+:CLASS_W] == wr_line_class[LOG_DELAY-1]);

    // FRAME OUTCOME
    // Every stored cell is returned at its exit from the log exactly when its
    // frame was not enqueued by then. A frame still open at that exit can only
    // be discarded, so it must not be enqueued later.
    localparam int FrameRing = 1024;
    localparam int FrameRingW = 10;
    logic [FrameRingW-1:0] frame_ends_q;  // frames ended before this cycle
    logic [FrameRingW-1:0] frame_at_store_q;
    logic [FrameRing-1:0] frame_known_q;
    logic [FrameRing-1:0] frame_enq_q;
    logic [FrameRing-1:0] frame_returned_q;
    logic [FrameRingW-1:0] wr_line_frame[LOG_DELAY];
    logic [FrameRingW-1:0] exit_frame;
    logic exit_kept;

    assign exit_frame = wr_line_frame[LOG_DELAY-1];
    assign exit_kept  = frame_known_q[exit_frame] && frame_enq_q[exit_frame];

    always @(posedge clk) begin
      frame_at_store_q <= frame_ends_q;
      wr_line_frame[0] <= frame_at_store_q;
      for (int d = 1; d < LOG_DELAY; d++) wr_line_frame[d] <= wr_line_frame[d-1];
    end

    always @(posedge clk or negedge rst_n)
      if (!rst_n) begin
        frame_ends_q     <= '0;
        frame_known_q    <= '0;
        frame_enq_q      <= '0;
        frame_returned_q <= '0;
      end else begin
        if (wr_line_valid[LOG_DELAY-1] && ing_adm_ref_valid[NUM_OUTPUTS+p])
          frame_returned_q[exit_frame] <= 1'b1;
        if (port_frame_end[p]) begin
          frame_known_q[frame_ends_q] <= 1'b1;
          frame_enq_q[frame_ends_q] <= port_frame_enq[p];
          frame_known_q[frame_ends_q+FrameRingW'(FrameRing/2)] <= 1'b0;
          frame_returned_q[frame_ends_q+FrameRingW'(FrameRing/2)] <= 1'b0;
          frame_ends_q <= frame_ends_q + 1'b1;
        end
      end

    a_log_outcome :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_line_valid[LOG_DELAY-1] |-> ing_adm_ref_valid[NUM_OUTPUTS+p] == !exit_kept);

    a_enq_not_returned :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_frame_enq[p] |-> !frame_returned_q[frame_ends_q]);

    a_log_push :
    assert property (@(posedge clk) disable iff (!rst_n)
        log_ret_valid[p] |=> free_bank_push[2*ret_cell_q[INDEX_W+:BANK_W]]);

    a_one_reason :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        ing_ev_drop[p*NUM_DROPS+:NUM_DROPS]
    ));

    a_rx_bytes :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_ev_rx_frame[p] |-> ing_ev_rx_bytes[p*LEN_W+:LEN_W] >= MIN_FRAME);

    a_cell_fifo_room :
    assert property (@(posedge clk) disable iff (!rst_n) !port_cf_full[p]);

    // FIGURES FOR THE UNIT NOTE
    // Lag from the last beat to the enqueue, not bounded by the design, the
    // writes to a pair lent by its owner and the low pairs passed over.
    logic [31:0] last_beat_q[LagRing];
    logic [31:0] enq_beat_q[LagRing];
    logic [LagRingW-1:0] beats_q;
    logic [LagRingW-1:0] ends_q;
    logic [LagRingW-1:0] enq_in_q;
    logic [LagRingW-1:0] enq_out_q;
    logic [31:0] enq_lag;

    always @(posedge clk or negedge rst_n)
      if (!rst_n) begin
        beats_q   <= '0;
        ends_q    <= '0;
        enq_in_q  <= '0;
        enq_out_q <= '0;
      end else begin
        if (s_axis_tvalid[p] && s_axis_tready[p] && s_axis_tlast[p]) begin
          last_beat_q[beats_q] <= now_q;
          beats_q <= beats_q + 1'b1;
        end
        if (port_frame_end[p]) ends_q <= ends_q + 1'b1;
        if (port_frame_enq[p]) begin
          enq_beat_q[enq_in_q] <= last_beat_q[ends_q];
          enq_in_q <= enq_in_q + 1'b1;
        end
        if (ing_qm_enq_valid[p] && qm_ing_enq_ready[p]) enq_out_q <= enq_out_q + 1'b1;
      end

    assign enq_lag = now_q - enq_beat_q[enq_out_q];

    int lag_min = 0;
    int lag_max = 0;
    longint spare_writes = 0;
    longint log_returns = 0;
    longint passes = 0;
    always @(posedge clk)
      if (rst_n) begin
        if (ing_qm_enq_valid[p] && qm_ing_enq_ready[p]) begin
          if (lag_min == 0 || int'(enq_lag) < lag_min) lag_min = int'(enq_lag);
          if (int'(enq_lag) > lag_max) lag_max = int'(enq_lag);
        end
        if (pair_spare[p]) spare_writes++;
        if (log_ret_valid[p]) log_returns++;
        if (spare_passed[p]) passes++;
      end
    final
      $display(
          "ingress port %0d: enqueue lag %0d to %0d cycles, %0d spare-pair writes, %0d log returns, %0d low pairs passed over",
          p,
          lag_min,
          lag_max,
          spare_writes,
          log_returns,
          passes
      );
  end

  // FREE PORTS
  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : gen_free
    a_free_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_free_valid[o] && !ing_rd_free_ready[o] |=> rd_free_valid[o] &&
        $stable(
        rd_free_cell[o*CELL_W+:CELL_W]
    ) && $stable(
        rd_free_port[o*PORT_W+:PORT_W]
    ) && $stable(
        rd_free_class[o*CLASS_W+:CLASS_W]
    ));
  end

  // OUTPUT FREES
  // A full output free queue has room again within NUM_OUTPUTS - 1 cycles.
  logic [7:0] out_full_q[NUM_OUTPUTS];

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      for (int o = 0; o < NUM_OUTPUTS; o++) out_full_q[o] <= '0;
    end else begin
      for (int o = 0; o < NUM_OUTPUTS; o++)
      out_full_q[o] <= ing_rd_free_ready[o] ? '0 : out_full_q[o] + 1'b1;
    end

  for (genvar o = 0; o < NUM_OUTPUTS; o++) begin : gen_out_arb
    a_out_full_wait :
    assert property (@(posedge clk) disable iff (!rst_n) out_full_q[o] < NUM_OUTPUTS);
  end

  // REFUNDS
  // One refund a cycle for every index pushed onto a free list, in the same cycle.
  a_refund_with_push :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      ing_adm_ref_valid
  ) == $countones(
      free_bank_push
  ));

  // FREE LISTS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    a_list_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_ram_wr[b] |-> free_ram_count[b*ListW+:ListW] < BANK_DEPTH / 2);

    a_list_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_ram_rd[b] |-> free_ram_count[b*ListW+:ListW] != '0);

    a_list_one_op :
    assert property (@(posedge clk) disable iff (!rst_n) !(free_ram_wr[b] && free_ram_rd[b]));

    a_pop_available :
    assert property (@(posedge clk) disable iff (!rst_n) free_bank_pop[b] |-> free_bank_avail[b]);
  end

`ifdef HTM_SVA_DEEP
  // SHADOW OF FREE CELLS
  // A cell is marked free on the transfer of its free and used on its write.
  logic [NUM_CELLS-1:0] shadow_free_q;
  logic double_free;
  logic alloc_used;

  always_comb begin
    double_free = 1'b0;
    alloc_used  = 1'b0;
    for (int o = 0; o < NUM_OUTPUTS; o++)
    if (rd_free_valid[o] && ing_rd_free_ready[o] && shadow_free_q[rd_free_cell[o*CELL_W+:CELL_W]])
      double_free = 1'b1;
    for (int p = 0; p < P; p++)
    if (log_ret_valid[p] && shadow_free_q[log_ret_cell[p*CELL_W+:CELL_W]]) double_free = 1'b1;
    for (int p = 0; p < P; p++)
    if (ing_buf_wr_valid[p] && !shadow_free_q[ing_buf_wr_cell[p*CELL_W+:CELL_W]]) alloc_used = 1'b1;
  end

  always @(posedge clk or negedge rst_n)
    if (!rst_n) shadow_free_q <= '1;
    else begin
      for (int p = 0; p < P; p++)
      if (ing_buf_wr_valid[p]) shadow_free_q[ing_buf_wr_cell[p*CELL_W+:CELL_W]] <= 1'b0;
      for (int o = 0; o < NUM_OUTPUTS; o++)
      if (rd_free_valid[o] && ing_rd_free_ready[o])
        shadow_free_q[rd_free_cell[o*CELL_W+:CELL_W]] <= 1'b1;
      for (int p = 0; p < P; p++)
      if (log_ret_valid[p]) shadow_free_q[log_ret_cell[p*CELL_W+:CELL_W]] <= 1'b1;
    end

  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n) !double_free);
  a_alloc_free_cell :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_used);
`endif

endmodule

bind htm_ing htm_ing_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DESTS(NUM_DESTS),
    .NUM_CELLS(NUM_CELLS),
    .NUM_BANKS(NUM_BANKS),
    .LOG_DELAY(LOG_DELAY)
) u_ing_sva (.*);
