// Cell walkers with every output busy, and the first-request and gap bounds of output 0.
module htm_formal_walk_progress (
    clk,
    rst_n,
    env_disp,
    env_disp_desc,
    env_req_ready
);

  parameter NUM_PORTS = 2;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 4;

  `include "htm_defs.vh"

  localparam P = NUM_PORTS;
  localparam O = NUM_OUTPUTS;
  localparam FCNT_W = 5;
  localparam WAIT_W = 5;
  localparam [FCNT_W-1:0] FRAMES_MAX = DISP_MAX;
  parameter FIRST_BOUND = 5;  // dispatch to first request of a frame on an idle walker
  parameter GAP_BOUND = 16;  // longest run without a request while frames wait
  localparam [LEN_W-1:0] LEN_MAX = MAX_FRAME;

  input wire clk;
  // The checks are gated by the reset level in a clocked block.
  /* verilator lint_off SYNCASYNCNET */
  input wire rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input wire [O-1:0] env_disp;
  input wire [O*DESC_W-1:0] env_disp_desc;
  // Output 0 always takes its requests.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [O-1:0] env_req_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // LEGAL LENGTHS
  function [DESC_W-1:0] legal_desc;
    input [DESC_W-1:0] desc;
    begin
      legal_desc = desc;
      if (desc[DESC_SECOND_LSB+:CELL_W] == desc[DESC_FIRST_LSB+:CELL_W]) begin
        legal_desc[DESC_SECOND_LSB] = !desc[DESC_SECOND_LSB];
      end
      if ((desc[DESC_LEN_LSB+:LEN_W] == {LEN_W{1'b0}}) || (desc[DESC_LEN_LSB+:LEN_W] > LEN_MAX)) begin
        legal_desc[DESC_LEN_LSB+:LEN_W] = LEN_MAX;
      end
    end
  endfunction

  // DESIGN
  wire [O-1:0] tbl_walk_valid;
  wire [O*DESC_W-1:0] tbl_walk_desc;
  wire [O-1:0] qm_rd_req_valid;
  wire [O*META_W-1:0] qm_rd_req_meta;
  wire [O-1:0] rd_qm_req_ready = {env_req_ready[O-1:1], 1'b1};

  /* verilator lint_off PINCONNECTEMPTY */
  // link writes, closes, cuts and the cell fields are outside this proof
  htm_qm_walk #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .ing_qm_link_valid({P{1'b0}}),
      .ing_qm_link_cell ({(P * CELL_W) {1'b0}}),
      .ing_qm_link_next ({(P * CELL_W) {1'b0}}),
      .qm_ing_link_ready(),
      .tbl_walk_valid   (tbl_walk_valid),
      .tbl_walk_desc    (tbl_walk_desc),
      .tbl_walk_voq     ({(O * VOQ_W) {1'b0}}),
      .tbl_walk_seq     ({(O * SEQ_W) {1'b0}}),
      .drn_close_req    ({O{1'b0}}),
      .qm_close_ack     (),
      .qm_rd_req_valid  (qm_rd_req_valid),
      .qm_rd_req_cell   (),
      .qm_rd_req_meta   (qm_rd_req_meta),
      .rd_qm_req_ready  (rd_qm_req_ready),
      .qm_rd_first_valid(),
      .qm_rd_first_bank (),
      .rd_qm_busy_valid ({O{1'b0}}),
      .rd_qm_busy_seq   ({(O * SEQ_W) {1'b0}}),
      .rd_qm_cut_valid  ({O{1'b0}}),
      .rd_qm_cut_seq    ({(O * SEQ_W) {1'b0}}),
      .qm_rd_cut_ready  (),
      .qm_rd_tail_valid (),
      .qm_rd_tail_cell  (),
      .qm_rd_tail_port  (),
      .qm_rd_tail_class (),
      .rd_qm_tail_ready ({O{1'b1}})
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // DISPATCHES
  // An output has at most DISP_MAX frames dispatched and not fully requested.
  reg [FCNT_W-1:0] frames_q[0:O-1];
  wire [O-1:0] req_take = qm_rd_req_valid & rd_qm_req_ready;
  reg [O-1:0] req_last;
  integer i;

  always @* begin
    for (i = 0; i < O; i = i + 1) begin
      req_last[i] = req_take[i] && qm_rd_req_meta[i*META_W+META_EOP];
    end
  end

  genvar g;
  generate
    for (g = 0; g < O; g = g + 1) begin : g_disp
      assign tbl_walk_valid[g] = env_disp[g] && (frames_q[g] != FRAMES_MAX) && rst_n;
      assign tbl_walk_desc[g*DESC_W+:DESC_W] = legal_desc(env_disp_desc[g*DESC_W+:DESC_W]);
    end
  endgenerate

  // PROGRESS OF OUTPUT 0
  // first_wait counts from a dispatch into an idle walker to its first
  // request. It is armed only while the other walkers have had no work since
  // the dispatch, so that no link read competes.
  reg first_armed_q;
  reg others_busy;
  reg [WAIT_W-1:0] first_wait_q;
  reg [WAIT_W-1:0] gap_q;

  wire walker_idle = (frames_q[0] == {FCNT_W{1'b0}});
  wire first_arm = tbl_walk_valid[0] && walker_idle && !others_busy;
  wire gap_run = !walker_idle && !req_take[0];

  always @* begin
    others_busy = 1'b0;
    for (i = 1; i < O; i = i + 1) begin
      others_busy = others_busy || (frames_q[i] != {FCNT_W{1'b0}}) || tbl_walk_valid[i];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < O; i = i + 1) begin
        frames_q[i] <= {FCNT_W{1'b0}};
      end
      first_armed_q <= 1'b0;
      first_wait_q  <= {WAIT_W{1'b0}};
      gap_q         <= {WAIT_W{1'b0}};
    end else begin
      for (i = 0; i < O; i = i + 1) begin
        frames_q[i] <= frames_q[i] + {{(FCNT_W - 1) {1'b0}}, tbl_walk_valid[i]} -
            {{(FCNT_W - 1) {1'b0}}, req_last[i]};
      end
      if (first_arm) begin
        first_armed_q <= 1'b1;
        first_wait_q  <= {WAIT_W{1'b0}};
      end else if (req_take[0] || others_busy) begin
        first_armed_q <= 1'b0;
      end else if (first_armed_q) begin
        first_wait_q <= first_wait_q + 1'b1;
      end
      if (gap_run) begin
        gap_q <= gap_q + 1'b1;
      end else begin
        gap_q <= {WAIT_W{1'b0}};
      end
    end
  end

`ifdef FORMAL
  // FORMAL RESET
  reg formal_started = 1'b0;

  always @(posedge clk) begin
    formal_started <= 1'b1;
  end

  always @* begin
    if (!formal_started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end
`endif

  // CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      // the first request of a frame on an idle walker
      if (first_armed_q) begin
        assert (first_wait_q < FIRST_BOUND);
      end
      // a walker with frames keeps issuing
      assert (gap_q < GAP_BOUND);
      // the request in the cycle after a dispatch into an idle walker is its first cell
      if (first_armed_q && req_take[0]) begin
        assert (qm_rd_req_meta[META_SOP]);
      end
    end
  end

endmodule
