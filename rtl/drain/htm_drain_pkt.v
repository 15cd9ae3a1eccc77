// Packet-path selection, deficit round robin over classes and round robin over rows.
module htm_drain_pkt (
    clk,
    rst_n,
    csr_quantum,
    pkt_elig,
    pkt_hb_close,
    pkt_view_row,
    pkt_view_head_valid,
    pkt_view_head_len,
    pkt_disp_valid,
    pkt_disp_voq,
    pkt_disp_seq,
    pkt_disp_ready,
    pkt_disp_desc,
    pkt_start,
    pkt_retire,
    pkt_close_ack,
    pkt_close_req,
    pkt_start_ok,
    pkt_start_ok_seq,
    pkt_rew_valid,
    pkt_rew_voq,
    pkt_rew_desc,
    pkt_rew_pop,
    pkt_probe_active,
    pkt_probe_row,
    pkt_entry_valid,
    pkt_entry_voq,
    pkt_entry_unstarted
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  // The shared layout file declares constants that this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_ENTRIES = 1 << SEQ_W;
  localparam REL_W = 34;
  localparam WIRE_W = 24;
  localparam DEF_W = 18;
  localparam LCNT_W = SEQ_W + 1;
  localparam [LCNT_W-1:0] DISP_LIMIT = DISP_MAX[LCNT_W-1:0];

  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_SELECT = 3'd0;
  localparam [ST_W-1:0] ST_VIEW = 3'd1;  // waiting for the view of the probed row
  localparam [ST_W-1:0] ST_LOOK = 3'd2;
  localparam [ST_W-1:0] ST_DISP = 3'd3;
  localparam [ST_W-1:0] ST_CLOSE = 3'd4;
  localparam [ST_W-1:0] ST_REWIND = 3'd5;
  localparam [ST_W-1:0] ST_SETTLE = 3'd6;  // restores reach the view

  input wire clk;
  input wire rst_n;
  input wire [NUM_CLASSES*QUANTUM_W-1:0] csr_quantum;
  input wire [NUM_VOQS-1:0] pkt_elig;  // nonempty, on the packet path, row not blocked
  input wire pkt_hb_close;  // unstarted frames of a row being handed back
  output reg [ROW_W-1:0] pkt_view_row;
  input wire [NUM_CLASSES-1:0] pkt_view_head_valid;
  input wire [NUM_CLASSES*LEN_W-1:0] pkt_view_head_len;
  output reg pkt_disp_valid;
  output wire [VOQ_W-1:0] pkt_disp_voq;
  output wire [SEQ_W-1:0] pkt_disp_seq;
  input wire pkt_disp_ready;
  input wire [DESC_W-1:0] pkt_disp_desc;
  input wire pkt_start;
  input wire pkt_retire;
  input wire pkt_close_ack;
  output wire pkt_close_req;
  output reg pkt_start_ok;
  output reg [SEQ_W-1:0] pkt_start_ok_seq;
  output wire pkt_rew_valid;
  output wire [VOQ_W-1:0] pkt_rew_voq;
  output wire [DESC_W-1:0] pkt_rew_desc;
  input wire pkt_rew_pop;
  output wire pkt_probe_active;
  output wire [ROW_W-1:0] pkt_probe_row;
  output wire [NUM_ENTRIES-1:0] pkt_entry_valid;
  output wire [NUM_ENTRIES*VOQ_W-1:0] pkt_entry_voq;
  output wire [NUM_ENTRIES-1:0] pkt_entry_unstarted;

  reg [ST_W-1:0] pkt_state_q;
  reg [1:0] pkt_wait_q;
  reg [CLASS_W-1:0] pkt_class_q;
  reg pkt_turn_q;  // the class has had its quantum for this turn
  reg [DEF_W-1:0] pkt_deficit_q[0:NUM_CLASSES-1];
  reg [ROW_W-1:0] pkt_rr_row_q[0:NUM_CLASSES-1];

  // ROW PICK PER CLASS
  reg [NUM_CLASSES-1:0] pkt_any_q;
  reg [ROW_W-1:0] pkt_row_pick_q[0:NUM_CLASSES-1];

  // LIST
  wire [SEQ_W-1:0] lst_tail_seq;
  wire [LCNT_W-1:0] lst_count;
  wire [LCNT_W-1:0] lst_unstarted;
  wire lst_oldest_valid;
  wire [SEQ_W-1:0] lst_oldest_seq;
  // No deadline on the packet path, so the wire and latest fields are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire lst_in_progress;
  wire [WIRE_W-1:0] lst_oldest_wire;
  wire [REL_W-1:0] lst_oldest_latest;
  wire [REL_W-1:0] lst_pend_wire;
  wire [NUM_CLASSES-1:0] lst_class_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  wire pkt_xfer = pkt_disp_valid && pkt_disp_ready;
  wire [LEN_W-1:0] pkt_head_len = pkt_view_head_len[pkt_class_q*LEN_W+:LEN_W];
  wire [VOQ_W-1:0] pkt_probe_voq = {pkt_view_row, pkt_class_q};
  wire pkt_closing = (pkt_state_q == ST_CLOSE) || (pkt_state_q == ST_REWIND) || (pkt_state_q == ST_SETTLE);

  integer c;
  integer r;

  // ROUND ROBIN OVER ROWS
  // First eligible row at or after the class's pointer, else the lowest.
  always @(posedge clk or negedge rst_n) begin : row_pick
    reg found;
    reg wrap_found;
    reg [ROW_W-1:0] pick;
    reg [ROW_W-1:0] wrap_pick;
    if (!rst_n) begin
      pkt_any_q <= {NUM_CLASSES{1'b0}};
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        pkt_row_pick_q[c] <= {ROW_W{1'b0}};
      end
    end else begin
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        found = 1'b0;
        wrap_found = 1'b0;
        pick = {ROW_W{1'b0}};
        wrap_pick = {ROW_W{1'b0}};
        for (r = NUM_DESTS - 1; r >= 0; r = r - 1) begin
          if (pkt_elig[r*NUM_CLASSES+c]) begin
            wrap_pick  = r[ROW_W-1:0];
            wrap_found = 1'b1;
            if (r[ROW_W-1:0] >= pkt_rr_row_q[c]) begin
              pick  = r[ROW_W-1:0];
              found = 1'b1;
            end
          end
        end
        pkt_any_q[c] <= wrap_found;
        pkt_row_pick_q[c] <= found ? pick : wrap_pick;
      end
    end
  end

  // DEFICIT ROUND ROBIN OVER CLASSES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_state_q <= ST_SELECT;
      pkt_wait_q <= 2'd0;
      pkt_class_q <= {CLASS_W{1'b0}};
      pkt_turn_q <= 1'b0;
      pkt_view_row <= {ROW_W{1'b0}};
      pkt_disp_valid <= 1'b0;
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        pkt_deficit_q[c] <= {DEF_W{1'b0}};
        pkt_rr_row_q[c]  <= {ROW_W{1'b0}};
      end
    end else begin
      if (pkt_xfer) begin
        pkt_disp_valid <= 1'b0;
      end
      case (pkt_state_q)
        ST_SELECT: begin
          if (pkt_hb_close) begin
            pkt_state_q <= ST_CLOSE;
          end else if (!pkt_any_q[pkt_class_q]) begin
            pkt_deficit_q[pkt_class_q] <= {DEF_W{1'b0}};
            pkt_turn_q <= 1'b0;
            pkt_class_q <= pkt_class_q + 1'b1;
          end else if (!pkt_turn_q) begin
            pkt_deficit_q[pkt_class_q] <= pkt_deficit_q[pkt_class_q] +
                {{(DEF_W - QUANTUM_W) {1'b0}}, csr_quantum[pkt_class_q*QUANTUM_W+:QUANTUM_W]};
            pkt_turn_q <= 1'b1;
          end else if (lst_count < DISP_LIMIT) begin
            pkt_view_row <= pkt_row_pick_q[pkt_class_q];
            pkt_wait_q   <= 2'd0;
            pkt_state_q  <= ST_VIEW;
          end
        end
        ST_VIEW: begin
          pkt_wait_q <= pkt_wait_q + 1'b1;
          if (pkt_wait_q == 2'd1) begin
            pkt_state_q <= ST_LOOK;
          end
        end
        ST_LOOK: begin
          pkt_rr_row_q[pkt_class_q] <= pkt_view_row + 1'b1;
          if (pkt_hb_close || !pkt_elig[pkt_probe_voq] || !pkt_view_head_valid[pkt_class_q]) begin
            pkt_state_q <= ST_SELECT;
          end else if (pkt_deficit_q[pkt_class_q] >= {{(DEF_W - LEN_W) {1'b0}}, pkt_head_len}) begin
            pkt_deficit_q[pkt_class_q] <= pkt_deficit_q[pkt_class_q] -
                {{(DEF_W - LEN_W) {1'b0}}, pkt_head_len};
            pkt_disp_valid <= 1'b1;
            pkt_state_q <= ST_DISP;
          end else begin
            pkt_turn_q  <= 1'b0;
            pkt_class_q <= pkt_class_q + 1'b1;
            pkt_state_q <= ST_SELECT;
          end
        end
        ST_DISP: begin
          if (pkt_xfer) begin
            pkt_state_q <= ST_SELECT;
          end
        end
        ST_CLOSE: begin
          if (pkt_close_ack) begin
            pkt_state_q <= ST_REWIND;
          end
        end
        ST_REWIND: begin
          if (lst_unstarted == {LCNT_W{1'b0}}) begin
            pkt_wait_q  <= 2'd0;
            pkt_state_q <= ST_SETTLE;
          end
        end
        ST_SETTLE: begin
          pkt_wait_q <= pkt_wait_q + 1'b1;
          if (pkt_wait_q == 2'd2) begin
            pkt_state_q <= ST_SELECT;
          end
        end
        default: pkt_state_q <= ST_SELECT;
      endcase
    end
  end

  // START PERMISSION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_start_ok <= 1'b0;
      pkt_start_ok_seq <= {SEQ_W{1'b0}};
    end else begin
      pkt_start_ok <= !pkt_closing && !((pkt_state_q == ST_SELECT) && pkt_hb_close) && lst_oldest_valid;
      pkt_start_ok_seq <= lst_oldest_seq;
    end
  end

  // DISPATCH LIST
  htm_drain_list #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_list (
      .clk                (clk),
      .rst_n              (rst_n),
      .lst_push           (pkt_xfer),
      .lst_push_voq       (pkt_probe_voq),
      .lst_push_desc      (pkt_disp_desc),
      .lst_push_wire      ({WIRE_W{1'b0}}),
      .lst_push_latest    ({REL_W{1'b0}}),
      .lst_start          (pkt_start),
      .lst_retire         (pkt_retire),
      .lst_rew_pop        (pkt_rew_pop),
      .lst_tail_seq       (lst_tail_seq),
      .lst_count          (lst_count),
      .lst_unstarted      (lst_unstarted),
      .lst_in_progress    (lst_in_progress),
      .lst_oldest_valid   (lst_oldest_valid),
      .lst_oldest_seq     (lst_oldest_seq),
      .lst_oldest_wire    (lst_oldest_wire),
      .lst_oldest_latest  (lst_oldest_latest),
      .lst_pend_wire      (lst_pend_wire),
      .lst_class_mask     (lst_class_mask),
      .lst_entry_valid    (pkt_entry_valid),
      .lst_entry_voq      (pkt_entry_voq),
      .lst_entry_unstarted(pkt_entry_unstarted),
      .lst_rew_voq        (pkt_rew_voq),
      .lst_rew_desc       (pkt_rew_desc)
  );

  // OUTPUTS
  assign pkt_disp_voq = pkt_probe_voq;
  assign pkt_disp_seq = lst_tail_seq;
  assign pkt_close_req = (pkt_state_q == ST_CLOSE);
  assign pkt_rew_valid = (pkt_state_q == ST_REWIND) && (lst_unstarted != {LCNT_W{1'b0}});
  assign pkt_probe_active = (pkt_state_q == ST_VIEW) || (pkt_state_q == ST_LOOK) || (pkt_state_q == ST_DISP);
  assign pkt_probe_row = pkt_view_row;

endmodule
