// One uplink of the drain in one slot, with models of the queue manager and the read side, and its progress checks.
module htm_formal_drain_progress (
    clk,
    rst_n,
    env_deadline,
    env_row,
    env_tb_step,
    env_ready,
    env_down,
    env_enq,
    env_fetch,
    env_len,
    env_disp_ready,
    env_rst_ready,
    env_first_ready,
    env_beats,
    env_tready,
    env_ack_ready
);

  parameter NUM_PORTS = 2;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 4;
  parameter FETCH_BOUND = 4;  // a head or next frame is known at most this many cycles after it is pending
  parameter ACCEPT_BOUND = 8;  // a dispatch is accepted within this many cycles
  parameter RESTORE_BOUND = 4;  // a restore is accepted within this many cycles
  parameter SINK_STALL = 3;  // the sink stalls at most this many cycles in a row
  parameter ACK_BOUND = 4;  // close acknowledge after the kept frame has ended
  parameter DL_W = 32;  // the deadline is below 2^DL_W ns
  parameter STEP_MIN = 0;  // timebase step per cycle, in ns
  parameter STEP_MAX = 4;
  parameter SMALL_LENGTHS = 0;  // lengths only from 64, 65, 1500 and 9216 bytes

  // The shared layout file declares constants that this harness does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter PROGRESS_BOUND = FETCH_BOUND + 11;
  parameter IDLE_BOUND = TRUNC_LAG + ACCEPT_BOUND + 2 * (SINK_STALL + 1) + ACK_BOUND + DISP_MAX * (RESTORE_BOUND + 1) + 4;

  localparam REL_W = 34;
  localparam NUM_MULTIPLES = 16;
  localparam MULT_W = 28;
  localparam USED_CLASSES = 2;  // classes 0 and 1 carry traffic
  localparam QCNT_W = 4;
  localparam [QCNT_W-1:0] ENQ_LIMIT = 3;
  localparam WAIT_W = 8;
  localparam BCNT_W = 5;
  localparam HELD_W = SEQ_W + 1;
  localparam [27:0] TIME_PER_BYTE = 28'd5243;  // reset values of the registers
  localparam [7:0] WIRE_OVERHEAD = 8'd20;
  localparam [QUANTUM_W-1:0] QUANTUM = 16'd9216;
  localparam [REL_W-1:0] GUARD_NS = 100;
  localparam [REL_W-1:0] START_LAG_NS = 8;
  localparam [REL_W-1:0] DISPATCH_NS = 48;
  localparam [LEN_W-1:0] LEN_MAX = MAX_FRAME;

  input wire clk;
  // The checks are gated by the reset level in a clocked block.
  /* verilator lint_off SYNCASYNCNET */
  input wire rst_n;
  /* verilator lint_on SYNCASYNCNET */
  // only the low DL_W bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REL_W-1:0] env_deadline;  // constant
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ROW_W-1:0] env_row;  // constant
  input wire [2:0] env_tb_step;
  input wire env_ready;
  input wire env_down;
  input wire [USED_CLASSES-1:0] env_enq;
  input wire [USED_CLASSES-1:0] env_fetch;
  input wire [LEN_W-1:0] env_len;
  input wire env_disp_ready;
  input wire env_rst_ready;
  input wire env_first_ready;
  input wire [BCNT_W-1:0] env_beats;
  input wire env_tready;
  input wire env_ack_ready;

  function [LEN_W-1:0] legal_len;
    input [LEN_W-1:0] len;
    begin
      if (SMALL_LENGTHS != 0) begin
        case (len[1:0])
          2'd0: legal_len = 14'd64;
          2'd1: legal_len = 14'd65;
          2'd2: legal_len = 14'd1500;
          default: legal_len = LEN_MAX;
        endcase
      end else begin
        legal_len = ((len == {LEN_W{1'b0}}) || (len > LEN_MAX)) ? LEN_MAX : len;
      end
    end
  endfunction

  // ceil((len + overhead) x time per byte / 2^16), written from the specification
  function [REL_W-1:0] wire_ns;
    input [LEN_W-1:0] len;
    reg [REL_W-1:0] bytes;
    reg [REL_W-1:0] product;
    integer b;
    begin
      bytes   = {{(REL_W - LEN_W) {1'b0}}, len} + {{(REL_W - 8) {1'b0}}, WIRE_OVERHEAD};
      product = {REL_W{1'b0}};
      for (b = 0; b < 28; b = b + 1) begin
        if (TIME_PER_BYTE[b]) begin
          product = product + (bytes << b);
        end
      end
      wire_ns = (product + 34'd65535) >> 16;
    end
  endfunction

  integer c;

  // TIMEBASE AND SLOT
  reg [REL_W-1:0] tb_q;  // timebase_ns as the block samples it
  reg [REL_W-1:0] tb_reg_q;  // the drain's own register of it
  reg [REL_W-1:0] tb_hist_q[1:4];
  reg slot_over_q;
  reg sched_boundary_q;  // the slot timer reports the boundary a cycle late, with the new slot
  reg sched_over_q;

  wire [REL_W-1:0] deadline = {{(REL_W - DL_W) {1'b0}}, env_deadline[DL_W-1:0]};
  wire [REL_W-1:0] slot_end = deadline + GUARD_NS;
  localparam [2:0] STEP_LOW = STEP_MIN;
  localparam [2:0] STEP_HIGH = STEP_MAX;
  // STEP_MIN may be zero
  /* verilator lint_off UNSIGNED */
  wire [2:0] tb_step = (env_tb_step < STEP_LOW) ? STEP_LOW : (env_tb_step > STEP_HIGH) ? STEP_HIGH : env_tb_step;
  /* verilator lint_on UNSIGNED */
  wire boundary = !slot_over_q && (tb_q >= slot_end);
  wire slot_valid = !slot_over_q && !boundary;
  wire dl_reached = (tb_q >= deadline);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_q <= {REL_W{1'b0}};
      tb_reg_q <= {REL_W{1'b0}};
      for (c = 1; c <= 4; c = c + 1) begin
        tb_hist_q[c] <= {REL_W{1'b0}};
      end
      slot_over_q <= 1'b0;
      sched_boundary_q <= 1'b0;
      sched_over_q <= 1'b0;
    end else begin
      tb_q <= tb_q + {{(REL_W - 3) {1'b0}}, tb_step};
      tb_reg_q <= tb_q;
      tb_hist_q[1] <= tb_q;
      for (c = 2; c <= 4; c = c + 1) begin
        tb_hist_q[c] <= tb_hist_q[c-1];
      end
      slot_over_q <= slot_over_q || boundary;
      sched_boundary_q <= boundary;
      sched_over_q <= slot_over_q || boundary;
    end
  end

  // CIRCUIT EVENTS
  // The drain registers circuit_ready and circuit_down once.
  reg  ready_q;
  reg  down_q;
  reg  win_ready_q;  // the uplink opened in this slot
  reg  win_down_q;  // and closed on a down

  wire ready_taken = env_ready && slot_valid && !win_ready_q;
  wire down_taken = env_down && slot_valid && (win_ready_q || ready_taken) && !win_down_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      down_q <= 1'b0;
      win_ready_q <= 1'b0;
      win_down_q <= 1'b0;
    end else begin
      ready_q <= env_ready;
      down_q <= env_down;
      win_ready_q <= win_ready_q || ready_taken;
      win_down_q <= win_down_q || down_taken;
    end
  end

  wire window_open = win_ready_q && !win_down_q && slot_valid && !dl_reached;
  // D of the interface specification: the deadline reached, or the cycle after the down
  wire window_shut = dl_reached || win_down_q || !slot_valid;

  // WIRE TIME TABLE
  wire [NUM_MULTIPLES*MULT_W-1:0] wire_table;

  genvar g;
  generate
    for (g = 0; g < NUM_MULTIPLES; g = g + 1) begin : g_multiple
      assign wire_table[g*MULT_W+:MULT_W] = g * TIME_PER_BYTE;
    end
  endgenerate

  // DESIGN
  reg [USED_CLASSES-1:0] view_head_valid_q;
  reg [USED_CLASSES*LEN_W-1:0] view_head_len_q;
  reg [USED_CLASSES-1:0] view_head_ready_q;
  reg [USED_CLASSES-1:0] view_next_valid_q;
  reg [USED_CLASSES*LEN_W-1:0] view_next_len_q;
  reg rst_valid_q;
  reg rd_start_q;
  reg rd_retire_q;
  reg rd_stall_q;
  reg rd_ack_q;
  wire disp_ready;
  wire rew_pop;
  wire [ROW_W-1:0] upl_view_row;
  wire upl_disp_valid;
  wire [VOQ_W-1:0] upl_disp_voq;
  // the sequence numbers are the list's business
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SEQ_W-1:0] upl_disp_seq;
  wire upl_ctx_active;
  wire [ROW_W-1:0] upl_ctx_row;
  wire [NUM_CLASSES-1:0] upl_held;
  wire [VOQ_W-1:0] upl_rew_voq;
  wire [DESC_W-1:0] upl_rew_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire upl_close_req;
  wire upl_close_trunc;
  wire upl_rd_down;
  wire upl_start_ok;
  wire [SEQ_W-1:0] upl_start_ok_seq;
  wire upl_rew_valid;
  wire [DESC_W-1:0] disp_desc;

  htm_drain_uplink #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_uplink (
      .clk                  (clk),
      .rst_n                (rst_n),
      .upl_tb               (tb_q),
      .upl_tb_q             (tb_reg_q),
      .sched_drn_running    (1'b1),
      .sched_drn_boundary   (sched_boundary_q),
      .upl_cur_valid        (!sched_over_q),
      .upl_cur_row          (env_row),
      .upl_cur_deadline     (deadline),
      .sched_drn_next_locked(1'b0),
      .upl_next_valid       (1'b0),
      .upl_next_row         ({ROW_W{1'b0}}),
      .upl_next_start       ({REL_W{1'b0}}),
      .upl_next_deadline    ({REL_W{1'b0}}),
      .upl_ready            (ready_q),
      .upl_down             (down_q),
      .upl_down_now         (env_down),
      .upl_wire_table       (wire_table),
      .upl_wire_overhead    (WIRE_OVERHEAD),
      .upl_wire_flush       (1'b0),
      .csr_prio             ({3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0}),
      .csr_quantum          ({NUM_CLASSES{QUANTUM}}),
      .upl_blocked          ({NUM_CLASSES{1'b0}}),
      .upl_view_row         (upl_view_row),
      .upl_view_head_valid  ({{(NUM_CLASSES - USED_CLASSES) {1'b0}}, view_head_valid_q}),
      .upl_view_head_len    ({{((NUM_CLASSES - USED_CLASSES) * LEN_W) {1'b0}}, view_head_len_q}),
      .upl_view_head_ready  ({{(NUM_CLASSES - USED_CLASSES) {1'b0}}, view_head_ready_q}),
      .upl_view_next_valid  ({{(NUM_CLASSES - USED_CLASSES) {1'b0}}, view_next_valid_q}),
      .upl_view_next_len    ({{((NUM_CLASSES - USED_CLASSES) * LEN_W) {1'b0}}, view_next_len_q}),
      .upl_disp_valid       (upl_disp_valid),
      .upl_disp_voq         (upl_disp_voq),
      .upl_disp_seq         (upl_disp_seq),
      .upl_disp_ready       (disp_ready),
      .upl_disp_desc        (disp_desc),
      .upl_start            (rd_start_q),
      .upl_retire           (rd_retire_q),
      .upl_stall            (rd_stall_q),
      .upl_close_ack        (rd_ack_q && upl_close_req),
      .upl_close_req        (upl_close_req),
      .upl_close_trunc      (upl_close_trunc),
      .upl_rd_down          (upl_rd_down),
      .upl_start_ok         (upl_start_ok),
      .upl_start_ok_seq     (upl_start_ok_seq),
      .upl_rew_valid        (upl_rew_valid),
      .upl_rew_voq          (upl_rew_voq),
      .upl_rew_desc         (upl_rew_desc),
      .upl_rew_pop          (rew_pop),
      .upl_ctx_active       (upl_ctx_active),
      .upl_ctx_row          (upl_ctx_row),
      .upl_held             (upl_held)
  );

  // QUEUE MANAGER: TABLE OF THE ROW
  // Per class the count, the head and the frame behind it. A length is chosen when its frame becomes known.
  reg [QCNT_W-1:0] tbl_count_q[0:USED_CLASSES-1];
  reg [USED_CLASSES-1:0] tbl_head_ready_q;
  reg [LEN_W-1:0] tbl_head_len_q[0:USED_CLASSES-1];
  reg [USED_CLASSES-1:0] tbl_next_known_q;
  reg [LEN_W-1:0] tbl_next_len_q[0:USED_CLASSES-1];
  reg [WAIT_W-1:0] fetch_wait_q[0:USED_CLASSES-1];
  reg [WAIT_W-1:0] disp_wait_q;
  reg [WAIT_W-1:0] rst_wait_q;
  reg rst_class_q;
  reg [LEN_W-1:0] rst_len_q;

  wire [CLASS_W-1:0] disp_class = upl_disp_voq[CLASS_W-1:0];
  wire disp_used = (disp_class < USED_CLASSES);
  assign disp_ready = env_disp_ready || (disp_wait_q == ACCEPT_BOUND - 1);
  wire disp_xfer = upl_disp_valid && disp_ready;
  wire rst_pick = !rst_valid_q && upl_rew_valid;
  assign rew_pop = rst_valid_q && (env_rst_ready || (rst_wait_q == RESTORE_BOUND - 1));
  wire [LEN_W-1:0] new_len = legal_len(env_len);

  reg [USED_CLASSES-1:0] tbl_fetch_pending;
  reg [USED_CLASSES-1:0] tbl_fetch;
  reg [USED_CLASSES-1:0] tbl_disp;
  reg [USED_CLASSES-1:0] tbl_rst;
  reg [USED_CLASSES-1:0] tbl_enq;
  reg [USED_CLASSES-1:0] head_here;  // a head exists and is ready
  reg [LEN_W-1:0] disp_len;

  always @* begin
    disp_len = {LEN_W{1'b0}};
    for (c = 0; c < USED_CLASSES; c = c + 1) begin
      head_here[c] = (tbl_count_q[c] != {QCNT_W{1'b0}}) && tbl_head_ready_q[c];
      tbl_fetch_pending[c] = ((tbl_count_q[c] != {QCNT_W{1'b0}}) && !tbl_head_ready_q[c]) ||
          ((tbl_count_q[c] > {{(QCNT_W - 1) {1'b0}}, 1'b1}) && !tbl_next_known_q[c]);
      tbl_disp[c] = disp_xfer && (disp_class == c[CLASS_W-1:0]) && (tbl_count_q[c] != {QCNT_W{1'b0}});
      tbl_rst[c] = rew_pop && (rst_class_q == c[0]);
      tbl_fetch[c] = tbl_fetch_pending[c] && !tbl_disp[c] && !tbl_rst[c] &&
          (env_fetch[c] || (fetch_wait_q[c] >= FETCH_BOUND - 1));
      tbl_enq[c] = env_enq[c] && (tbl_count_q[c] < ENQ_LIMIT) && !tbl_disp[c] && !tbl_rst[c] && !tbl_fetch[c];
      if (disp_class == c[CLASS_W-1:0]) begin
        disp_len = tbl_head_len_q[c];
      end
    end
  end

  assign disp_desc = {{(DESC_W - DESC_LEN_LSB - LEN_W) {1'b0}}, disp_len, {DESC_LEN_LSB{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < USED_CLASSES; c = c + 1) begin
        tbl_count_q[c] <= {QCNT_W{1'b0}};
        tbl_head_len_q[c] <= {LEN_W{1'b0}};
        tbl_next_len_q[c] <= {LEN_W{1'b0}};
        fetch_wait_q[c] <= {WAIT_W{1'b0}};
      end
      tbl_head_ready_q <= {USED_CLASSES{1'b0}};
      tbl_next_known_q <= {USED_CLASSES{1'b0}};
      disp_wait_q <= {WAIT_W{1'b0}};
      rst_wait_q <= {WAIT_W{1'b0}};
      rst_valid_q <= 1'b0;
      rst_class_q <= 1'b0;
      rst_len_q <= {LEN_W{1'b0}};
    end else begin
      for (c = 0; c < USED_CLASSES; c = c + 1) begin
        fetch_wait_q[c] <= (tbl_fetch_pending[c] && !tbl_fetch[c]) ? fetch_wait_q[c] + 1'b1 : {WAIT_W{1'b0}};
        if (tbl_disp[c]) begin
          // the frame behind becomes the head, ready if it was known
          tbl_count_q[c] <= tbl_count_q[c] - 1'b1;
          tbl_head_ready_q[c] <= (tbl_count_q[c] > {{(QCNT_W - 1) {1'b0}}, 1'b1}) && tbl_next_known_q[c];
          tbl_head_len_q[c] <= tbl_next_len_q[c];
          tbl_next_known_q[c] <= 1'b0;
        end else if (tbl_rst[c]) begin
          // the restored frame goes in front of the head, with its descriptor
          tbl_count_q[c] <= tbl_count_q[c] + 1'b1;
          tbl_head_ready_q[c] <= 1'b1;
          tbl_head_len_q[c] <= rst_len_q;
          tbl_next_known_q[c] <= (tbl_count_q[c] != {QCNT_W{1'b0}}) && tbl_head_ready_q[c];
          tbl_next_len_q[c] <= tbl_head_len_q[c];
        end else if (tbl_fetch[c]) begin
          if (!tbl_head_ready_q[c]) begin
            tbl_head_ready_q[c] <= 1'b1;
            tbl_head_len_q[c]   <= new_len;
          end else begin
            tbl_next_known_q[c] <= 1'b1;
            tbl_next_len_q[c]   <= new_len;
          end
        end else if (tbl_enq[c]) begin
          tbl_count_q[c] <= tbl_count_q[c] + 1'b1;
          if (tbl_count_q[c] == {QCNT_W{1'b0}}) begin
            tbl_head_ready_q[c] <= 1'b0;
          end
          if (tbl_count_q[c] == {{(QCNT_W - 1) {1'b0}}, 1'b1}) begin
            tbl_next_known_q[c] <= 1'b0;
          end
        end
      end
      disp_wait_q <= (upl_disp_valid && !disp_ready) ? disp_wait_q + 1'b1 : {WAIT_W{1'b0}};
      rst_wait_q  <= (rst_valid_q && !rew_pop) ? rst_wait_q + 1'b1 : {WAIT_W{1'b0}};
      if (rew_pop) begin
        rst_valid_q <= 1'b0;
      end
      // the restore port takes the newest unstarted frame as htm_drain's arbiter does
      if (rst_pick) begin
        rst_valid_q <= 1'b1;
        rst_class_q <= upl_rew_voq[0];
        rst_len_q   <= upl_rew_desc[DESC_LEN_LSB+:LEN_W];
      end
    end
  end

  // QUEUE MANAGER: VIEW
  // The view of cycle t shows the row named in t-2 with the table of the end of t-2.
  reg [ROW_W-1:0] view_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_row_q <= {ROW_W{1'b0}};
      view_head_valid_q <= {USED_CLASSES{1'b0}};
      view_head_len_q <= {(USED_CLASSES * LEN_W) {1'b0}};
      view_head_ready_q <= {USED_CLASSES{1'b0}};
      view_next_valid_q <= {USED_CLASSES{1'b0}};
      view_next_len_q <= {(USED_CLASSES * LEN_W) {1'b0}};
    end else begin
      view_row_q <= upl_view_row;
      for (c = 0; c < USED_CLASSES; c = c + 1) begin
        view_head_valid_q[c] <= (view_row_q == env_row) && (tbl_count_q[c] != {QCNT_W{1'b0}});
        // a head still in its fetch shows any length
        view_head_len_q[c*LEN_W+:LEN_W] <= tbl_head_ready_q[c] ? tbl_head_len_q[c] : new_len;
        view_head_ready_q[c] <= (view_row_q == env_row) && head_here[c];
        view_next_valid_q[c] <= (view_row_q == env_row) && (tbl_count_q[c] > {{(QCNT_W - 1) {1'b0}}, 1'b1}) &&
            tbl_next_known_q[c];
        view_next_len_q[c*LEN_W+:LEN_W] <= tbl_next_len_q[c];
      end
    end
  end

  // READ SIDE AND SINK
  // A first beat is loaded under the start permission and offered from the next cycle. A beat offered stays
  // offered until the sink takes it, and a truncation ends the frame with the beat after the one offered.
  reg rd_offer_q;  // first beat offered
  reg rd_busy_q;  // frame in progress after its first beat
  reg [BCNT_W-1:0] rd_beats_q;  // beats left, the offered one included
  reg rd_trunc_q;  // the drain asked for the truncation of this frame
  reg rd_block_q;  // after a down, no start until the close ends
  reg [SEQ_W-1:0] rd_seq_q;  // sequence number of the next frame to start
  reg [WAIT_W-1:0] stall_run_q;
  reg [WAIT_W-1:0] ack_wait_q;

  wire rd_active = rd_offer_q || rd_busy_q;
  wire sink_take = rd_active && (env_tready || (stall_run_q >= SINK_STALL));
  wire rd_first_take = rd_offer_q && sink_take;
  wire rd_end = sink_take && ((rd_beats_q == {{(BCNT_W - 1) {1'b0}}, 1'b1}) || (rd_busy_q && rd_trunc_q));
  wire rd_load = !rd_active && upl_start_ok && (upl_start_ok_seq == rd_seq_q) && !upl_close_req && !rd_block_q &&
      env_first_ready;
  wire rd_cut = ((upl_close_req && upl_close_trunc) || upl_rd_down) && rd_active;
  wire rd_ack_next = upl_close_req && !rd_active && !rd_retire_q && (env_ack_ready || (ack_wait_q >= ACK_BOUND - 1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_offer_q <= 1'b0;
      rd_busy_q <= 1'b0;
      rd_beats_q <= {BCNT_W{1'b0}};
      rd_trunc_q <= 1'b0;
      rd_block_q <= 1'b0;
      rd_seq_q <= {SEQ_W{1'b0}};
      stall_run_q <= {WAIT_W{1'b0}};
      ack_wait_q <= {WAIT_W{1'b0}};
      rd_start_q <= 1'b0;
      rd_retire_q <= 1'b0;
      rd_stall_q <= 1'b0;
      rd_ack_q <= 1'b0;
    end else begin
      rd_start_q <= rd_first_take;
      rd_retire_q <= rd_end;
      rd_stall_q <= rd_busy_q && !sink_take;
      rd_ack_q <= rd_ack_next;
      stall_run_q <= (rd_active && !sink_take) ? stall_run_q + 1'b1 : {WAIT_W{1'b0}};
      ack_wait_q <= (upl_close_req && !rd_active && !rd_ack_next) ? ack_wait_q + 1'b1 : {WAIT_W{1'b0}};
      if (rd_load) begin
        rd_offer_q <= 1'b1;
        rd_beats_q <= (env_beats == {BCNT_W{1'b0}}) ? {{(BCNT_W - 1) {1'b0}}, 1'b1} : env_beats;
      end
      if (rd_first_take) begin
        rd_offer_q <= 1'b0;
        rd_busy_q  <= !rd_end;
        rd_seq_q   <= rd_seq_q + 1'b1;
      end
      if (sink_take) begin
        rd_beats_q <= rd_beats_q - 1'b1;
      end
      if (rd_end) begin
        rd_busy_q  <= 1'b0;
        rd_trunc_q <= 1'b0;
      end else if (rd_cut) begin
        rd_trunc_q <= 1'b1;
      end
      if (upl_rd_down) begin
        rd_block_q <= 1'b1;
      end else if (rd_ack_q && upl_close_req) begin
        rd_block_q <= 1'b0;
      end
    end
  end

  // OBSERVED FRAMES
  reg [HELD_W-1:0] held_q;  // dispatched and not retired or restored
  reg disp_valid_q;
  reg slot_disp_q;  // a dispatch was raised in this slot
  reg [WAIT_W-1:0] progress_wait_q[0:USED_CLASSES-1];
  reg [WAIT_W-1:0] shut_age_q;
  reg shut_seen_q;

  wire disp_raise = upl_disp_valid && !disp_valid_q;
  reg [USED_CLASSES-1:0] progress_wait;  // per class, a ready head that fits waits for the first dispatch of the slot
  reg [USED_CLASSES-1:0] head_here_q;
  // A ready head of a higher class holds the lower ones back until its own wire time is known, so the wait of a
  // class starts again when one appears. The higher class has a bound of its own.
  reg [USED_CLASSES-1:0] higher_new;

  always @* begin : higher_heads
    integer d;
    for (c = 0; c < USED_CLASSES; c = c + 1) begin
      higher_new[c] = 1'b0;
      for (d = c + 1; d < USED_CLASSES; d = d + 1) begin
        higher_new[c] = higher_new[c] || (head_here[d] && !head_here_q[d]);
      end
    end
  end

  always @* begin
    for (c = 0; c < USED_CLASSES; c = c + 1) begin
      progress_wait[c] = head_here[c] &&
          (tb_q + DISPATCH_NS + START_LAG_NS + wire_ns(tbl_head_len_q[c]) <= deadline) &&
          !slot_disp_q && !window_shut && !disp_raise && !higher_new[c];
    end
  end

  wire disp_head_ok = disp_used && head_here[disp_class[0]] && (upl_disp_voq[VOQ_W-1:CLASS_W] == env_row);
  // the fit check with the timebase the drain sampled four cycles earlier
  wire disp_fit_ok = tb_hist_q[4] + DISPATCH_NS + wire_ns(disp_len) <= deadline - START_LAG_NS;
  wire shut_start = window_shut && !shut_seen_q;
  wire start_ok_legal = !upl_start_ok || window_open;
  wire trunc_due = shut_seen_q && (shut_age_q >= TRUNC_LAG) && rd_active;
  wire uplink_idle = (held_q == {HELD_W{1'b0}}) && !upl_close_req && !upl_rew_valid && !rst_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {HELD_W{1'b0}};
      head_here_q <= {USED_CLASSES{1'b0}};
      disp_valid_q <= 1'b0;
      slot_disp_q <= 1'b0;
      for (c = 0; c < USED_CLASSES; c = c + 1) begin
        progress_wait_q[c] <= {WAIT_W{1'b0}};
      end
      shut_age_q  <= {WAIT_W{1'b0}};
      shut_seen_q <= 1'b0;
    end else begin
      held_q <= held_q + {{(HELD_W - 1) {1'b0}}, disp_xfer} - {{(HELD_W - 1) {1'b0}}, rd_retire_q} -
          {{(HELD_W - 1) {1'b0}}, rew_pop};
      disp_valid_q <= upl_disp_valid;
      head_here_q <= head_here;
      slot_disp_q <= slot_disp_q || disp_raise;
      for (c = 0; c < USED_CLASSES; c = c + 1) begin
        progress_wait_q[c] <= progress_wait[c] ? progress_wait_q[c] + 1'b1 : {WAIT_W{1'b0}};
      end
      shut_seen_q <= shut_seen_q || shut_start;
      if (shut_seen_q && (shut_age_q != {WAIT_W{1'b1}})) begin
        shut_age_q <= shut_age_q + 1'b1;
      end
    end
  end

`ifdef FORMAL
  // FORMAL RESET AND CONSTANTS
  reg formal_started = 1'b0;
  reg [REL_W-1:0] formal_deadline_q;
  reg [ROW_W-1:0] formal_row_q;

  always @(posedge clk) begin
    formal_started <= 1'b1;
    formal_deadline_q <= env_deadline;
    formal_row_q <= env_row;
  end

  always @* begin
    if (!formal_started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (env_deadline == formal_deadline_q);
      assume (env_row == formal_row_q);
    end
  end
`endif

  // CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      // a dispatch names a ready head of the slot's row
      if (disp_raise) begin
        assert (disp_head_ok);
        assert (disp_fit_ok);
      end
      // a fitting ready head is dispatched within the bound
      for (c = 0; c < USED_CLASSES; c = c + 1) begin
        assert (progress_wait_q[c] < PROGRESS_BOUND);
      end
      // the start permission only while the window is open
      assert (start_ok_legal);
      // a frame still in progress TRUNC_LAG cycles after D has been told to truncate
      if (trunc_due) begin
        assert (rd_trunc_q);
      end
      // the uplink holds nothing within the bound after D
      if (shut_seen_q && (shut_age_q >= IDLE_BOUND)) begin
        assert (uplink_idle);
      end
      assert (held_q <= DISP_MAX);
    end
  end

endmodule
