// Uplink of the drain with its start sequence number shown only while the start permission is set.
module htm_mutant_m30 (
    clk,
    rst_n,
    upl_tb,
    upl_tb_q,
    sched_drn_running,
    sched_drn_boundary,
    upl_cur_valid,
    upl_cur_row,
    upl_cur_deadline,
    sched_drn_next_locked,
    upl_next_valid,
    upl_next_row,
    upl_next_start,
    upl_next_deadline,
    upl_ready,
    upl_down,
    upl_down_now,
    upl_wire_table,
    upl_wire_overhead,
    upl_wire_flush,
    csr_prio,
    csr_quantum,
    upl_blocked,
    upl_view_row,
    upl_view_head_valid,
    upl_view_head_len,
    upl_view_head_ready,
    upl_view_next_valid,
    upl_view_next_len,
    upl_disp_valid,
    upl_disp_voq,
    upl_disp_seq,
    upl_disp_ready,
    upl_disp_desc,
    upl_start,
    upl_retire,
    upl_stall,
    upl_close_ack,
    upl_close_req,
    upl_close_trunc,
    upl_rd_down,
    upl_start_ok,
    upl_start_ok_seq,
    upl_rew_valid,
    upl_rew_voq,
    upl_rew_desc,
    upl_rew_pop,
    upl_ctx_active,
    upl_ctx_row,
    upl_held
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REL_W = 34;
  localparam NUM_MULTIPLES = 16;
  localparam MULT_W = 28;

  input wire clk;
  input wire rst_n;
  input wire [REL_W-1:0] upl_tb;
  input wire [REL_W-1:0] upl_tb_q;
  input wire sched_drn_running;
  input wire sched_drn_boundary;
  input wire upl_cur_valid;
  input wire [ROW_W-1:0] upl_cur_row;
  input wire [REL_W-1:0] upl_cur_deadline;
  input wire sched_drn_next_locked;
  input wire upl_next_valid;
  input wire [ROW_W-1:0] upl_next_row;
  input wire [REL_W-1:0] upl_next_start;
  input wire [REL_W-1:0] upl_next_deadline;
  input wire upl_ready;
  input wire upl_down;
  input wire upl_down_now;
  input wire [NUM_MULTIPLES*MULT_W-1:0] upl_wire_table;
  input wire [7:0] upl_wire_overhead;
  input wire upl_wire_flush;
  input wire [NUM_CLASSES*PRIO_W-1:0] csr_prio;
  input wire [NUM_CLASSES*QUANTUM_W-1:0] csr_quantum;
  input wire [NUM_CLASSES-1:0] upl_blocked;
  output wire [ROW_W-1:0] upl_view_row;
  input wire [NUM_CLASSES-1:0] upl_view_head_valid;
  input wire [NUM_CLASSES*LEN_W-1:0] upl_view_head_len;
  input wire [NUM_CLASSES-1:0] upl_view_head_ready;
  input wire [NUM_CLASSES-1:0] upl_view_next_valid;
  input wire [NUM_CLASSES*LEN_W-1:0] upl_view_next_len;
  output wire upl_disp_valid;
  output wire [VOQ_W-1:0] upl_disp_voq;
  output wire [SEQ_W-1:0] upl_disp_seq;
  input wire upl_disp_ready;
  input wire [DESC_W-1:0] upl_disp_desc;
  input wire upl_start;
  input wire upl_retire;
  input wire upl_stall;
  input wire upl_close_ack;
  output wire upl_close_req;
  output wire upl_close_trunc;
  output wire upl_rd_down;
  output wire upl_start_ok;
  output wire [SEQ_W-1:0] upl_start_ok_seq;
  output wire upl_rew_valid;
  output wire [VOQ_W-1:0] upl_rew_voq;
  output wire [DESC_W-1:0] upl_rew_desc;
  input wire upl_rew_pop;
  output wire upl_ctx_active;
  output wire [ROW_W-1:0] upl_ctx_row;
  output wire [NUM_CLASSES-1:0] upl_held;

  wire [SEQ_W-1:0] start_ok_seq;

  htm_drain_uplink #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_uplink (
      .clk                  (clk),
      .rst_n                (rst_n),
      .upl_tb               (upl_tb),
      .upl_tb_q             (upl_tb_q),
      .sched_drn_running    (sched_drn_running),
      .sched_drn_boundary   (sched_drn_boundary),
      .upl_cur_valid        (upl_cur_valid),
      .upl_cur_row          (upl_cur_row),
      .upl_cur_deadline     (upl_cur_deadline),
      .sched_drn_next_locked(sched_drn_next_locked),
      .upl_next_valid       (upl_next_valid),
      .upl_next_row         (upl_next_row),
      .upl_next_start       (upl_next_start),
      .upl_next_deadline    (upl_next_deadline),
      .upl_ready            (upl_ready),
      .upl_down             (upl_down),
      .upl_down_now         (upl_down_now),
      .upl_wire_table       (upl_wire_table),
      .upl_wire_overhead    (upl_wire_overhead),
      .upl_wire_flush       (upl_wire_flush),
      .csr_prio             (csr_prio),
      .csr_quantum          (csr_quantum),
      .upl_blocked          (upl_blocked),
      .upl_view_row         (upl_view_row),
      .upl_view_head_valid  (upl_view_head_valid),
      .upl_view_head_len    (upl_view_head_len),
      .upl_view_head_ready  (upl_view_head_ready),
      .upl_view_next_valid  (upl_view_next_valid),
      .upl_view_next_len    (upl_view_next_len),
      .upl_disp_valid       (upl_disp_valid),
      .upl_disp_voq         (upl_disp_voq),
      .upl_disp_seq         (upl_disp_seq),
      .upl_disp_ready       (upl_disp_ready),
      .upl_disp_desc        (upl_disp_desc),
      .upl_start            (upl_start),
      .upl_retire           (upl_retire),
      .upl_stall            (upl_stall),
      .upl_close_ack        (upl_close_ack),
      .upl_close_req        (upl_close_req),
      .upl_close_trunc      (upl_close_trunc),
      .upl_rd_down          (upl_rd_down),
      .upl_start_ok         (upl_start_ok),
      .upl_start_ok_seq     (start_ok_seq),
      .upl_rew_valid        (upl_rew_valid),
      .upl_rew_voq          (upl_rew_voq),
      .upl_rew_desc         (upl_rew_desc),
      .upl_rew_pop          (upl_rew_pop),
      .upl_ctx_active       (upl_ctx_active),
      .upl_ctx_row          (upl_ctx_row),
      .upl_held             (upl_held)
  );

  // MASKED SEQUENCE NUMBER
  // The read path compares the number only while upl_start_ok is set, so it is shown only then.
`ifdef UNMASKED
  assign upl_start_ok_seq = start_ok_seq;
`else
  assign upl_start_ok_seq = upl_start_ok ? start_ok_seq : {SEQ_W{1'b0}};
`endif

endmodule
