module htm_drain_sva (
    clk,
    rst_n,
    circuit_down,
    drn_qm_disp_valid,
    drn_qm_disp_voq,
    drn_qm_disp_seq,
    qm_drn_disp_ready,
    drn_qm_view_row,
    drn_qm_scan_voq,
    drn_qm_rst_valid,
    drn_qm_rst_voq,
    drn_qm_rst_desc,
    qm_drn_rst_ready,
    drn_close_req,
    drn_close_trunc,
    drn_rd_down,
    drn_rd_start_ok,
    rd_drn_start,
    rd_drn_retire,
    rd_close_ack,
    drn_ev_rewind
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam O = NUM_OUTPUTS;
  localparam P = NUM_PORTS;

  input wire clk;
  input wire rst_n;
  input wire [P-1:0] circuit_down;
  input wire [O-1:0] drn_qm_disp_valid;
  input wire [O*VOQ_W-1:0] drn_qm_disp_voq;
  input wire [O*SEQ_W-1:0] drn_qm_disp_seq;
  input wire [O-1:0] qm_drn_disp_ready;
  input wire [O*ROW_W-1:0] drn_qm_view_row;
  input wire [VOQ_W-1:0] drn_qm_scan_voq;
  input wire drn_qm_rst_valid;
  input wire [VOQ_W-1:0] drn_qm_rst_voq;
  input wire [DESC_W-1:0] drn_qm_rst_desc;
  input wire qm_drn_rst_ready;
  input wire [O-1:0] drn_close_req;
  input wire [O-1:0] drn_close_trunc;
  input wire [P-1:0] drn_rd_down;
  input wire [O-1:0] drn_rd_start_ok;
  input wire [O-1:0] rd_drn_start;
  input wire [O-1:0] rd_drn_retire;
  input wire [O-1:0] rd_close_ack;
  input wire [O-1:0] drn_ev_rewind;

  // OUTSTANDING FRAMES PER OUTPUT
  int outstanding[O];
  int unstarted  [O];  // may run one high for a cycle, the rewind event trails its restore

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int o = 0; o < O; o++) begin
        outstanding[o] <= 0;
        unstarted[o]   <= 0;
      end
    end else begin
      for (int o = 0; o < O; o++) begin
        outstanding[o] <= outstanding[o] + int'(drn_qm_disp_valid[o] && qm_drn_disp_ready[o]) -
            int'(rd_drn_retire[o]) - int'(drn_ev_rewind[o]);
        unstarted[o] <= unstarted[o] + int'(drn_qm_disp_valid[o] && qm_drn_disp_ready[o]) - int'(rd_drn_start[o]) -
            int'(drn_ev_rewind[o]);
      end
    end
  end

  // RESTORE HANDSHAKE
  a_rst_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (drn_qm_rst_valid && !qm_drn_rst_ready) |=>
      (drn_qm_rst_valid && $stable(
      drn_qm_rst_voq
  ) && $stable(
      drn_qm_rst_desc
  )));
  a_rewind_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(drn_ev_rewind));
  a_rewind_after_restore :
  assert property (@(posedge clk) disable iff (!rst_n) (|drn_ev_rewind) |-> $past(
      drn_qm_rst_valid && qm_drn_rst_ready
  ));

  // STARVATION SCAN
  // The first edge after a synchronous release still sees reset, so the step starts one cycle later
  a_scan_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> drn_qm_scan_voq == VOQ_W'($past(
      drn_qm_scan_voq
  ) + 1'b1));

  a_pkt_no_trunc :
  assert property (@(posedge clk) disable iff (!rst_n) !drn_close_trunc[PKT_OUTPUT]);

  genvar o;
  genvar p;
  generate
    for (o = 0; o < O; o = o + 1) begin : g_out
      // DISPATCH HANDSHAKE
      a_disp_hold :
      assert property (@(posedge clk) disable iff (!rst_n) (drn_qm_disp_valid[o] && !qm_drn_disp_ready[o]) |=>
          (drn_qm_disp_valid[o] && $stable(
          drn_qm_disp_voq[o*VOQ_W+:VOQ_W]
      ) && $stable(
          drn_qm_disp_seq[o*SEQ_W+:SEQ_W]
      )));
      if (o < PKT_OUTPUT) begin : g_upl_row
        a_disp_row :
        assert property (@(posedge clk) disable iff (!rst_n) drn_qm_disp_valid[o] |->
            (drn_qm_disp_voq[o*VOQ_W+CLASS_W+:ROW_W] == drn_qm_view_row[o*ROW_W+:ROW_W]));
      end else begin : g_pkt_row
        // the packet path names the next row while a dispatch waits, so the row is checked when it is raised
        a_disp_row :
        assert property (@(posedge clk) disable iff (!rst_n) (drn_qm_disp_valid[o] && !$past(
            drn_qm_disp_valid[o] && !qm_drn_disp_ready[o]
        )) |-> (drn_qm_disp_voq[o*VOQ_W+CLASS_W+:ROW_W] == $past(
            drn_qm_view_row[o*ROW_W+:ROW_W]
        )));
      end
      a_disp_bound :
      assert property (@(posedge clk) disable iff (!rst_n) outstanding[o] <= DISP_MAX);
      // the read side starts only dispatched frames
      a_start_dispatched :
      assert property (@(posedge clk) disable iff (!rst_n) rd_drn_start[o] |-> (unstarted[o] > 0));
      a_disp_not_closing :
      assert property (@(posedge clk) disable iff (!rst_n) drn_close_req[o] |-> !drn_qm_disp_valid[o]);

      // CLOSE HANDSHAKE
      a_close_hold :
      assert property (@(posedge clk) disable iff (!rst_n) (drn_close_req[o] && !rd_close_ack[o]) |=>
          drn_close_req[o]);
      a_trunc_with_close :
      assert property (@(posedge clk) disable iff (!rst_n) drn_close_trunc[o] |-> drn_close_req[o]);
      if (o < P) begin : g_down
        a_no_start_after_down :
        assert property (@(posedge clk) disable iff (!rst_n) circuit_down[o] |=> !drn_rd_start_ok[o]);
        a_rd_down_after_down :
        assert property (@(posedge clk) disable iff (!rst_n) drn_rd_down[o] |-> $past(circuit_down[o]));
      end
      // The close at the deadline is raised in the cycle that first sees it, while the permission
      // is a flop, so an uplink may show both in the first cycle of a close. The read path takes no
      // start while the close is raised, and the permission is withdrawn from the next cycle on.
      if (o < P) begin : g_close_upl
        a_no_start_closing :
        assert property (@(posedge clk) disable iff (!rst_n)
            drn_close_req[o] && $past(drn_close_req[o]) |-> !drn_rd_start_ok[o]);
      end else begin : g_close_pkt
        a_no_start_closing :
        assert property (@(posedge clk) disable iff (!rst_n) drn_close_req[o] |-> !drn_rd_start_ok[o]);
      end

      // FENCE, one output per VOQ
      for (p = o + 1; p < O; p = p + 1) begin : g_pair
        a_fence :
        assert property (@(posedge clk) disable iff (!rst_n) (drn_qm_disp_valid[o] && drn_qm_disp_valid[p]) |->
            (drn_qm_disp_voq[o*VOQ_W+:VOQ_W] != drn_qm_disp_voq[p*VOQ_W+:VOQ_W]));
      end
    end
  endgenerate

endmodule

bind htm_drain htm_drain_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DESTS(NUM_DESTS),
    .NUM_CELLS(NUM_CELLS),
    .NUM_BANKS(NUM_BANKS)
) u_drain_sva (.*);
