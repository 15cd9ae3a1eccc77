module htm_qm_sva #(
    parameter NUM_PORTS = 8,
    parameter NUM_DESTS = 64,
    parameter NUM_CELLS = 32768,
    parameter NUM_BANKS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] ing_qm_enq_valid,
    input logic [NUM_PORTS*($clog2(NUM_DESTS)+3)-1:0] ing_qm_enq_voq,
    input logic [NUM_PORTS-1:0] qm_ing_enq_ready,
    input logic [NUM_PORTS:0] drn_qm_disp_valid,
    input logic [(NUM_PORTS+1)*($clog2(NUM_DESTS)+3)-1:0] drn_qm_disp_voq,
    input logic [NUM_PORTS:0] qm_drn_disp_ready,
    input logic drn_qm_rst_valid,
    input logic [$clog2(NUM_DESTS)+2:0] drn_qm_rst_voq,
    input logic qm_drn_rst_ready,
    input logic [NUM_PORTS:0] tbl_walk_valid,
    input logic tbl_phase_q,
    input logic [NUM_DESTS*8-1:0] ent_hv,
    input logic [NUM_DESTS*8-1:0] ent_nv,
    input logic [NUM_DESTS*8-1:0] ent_nr,
    input logic [NUM_DESTS*8*$clog2(NUM_CELLS)-1:0] ent_tail,
    input logic [NUM_DESTS*8*$clog2(NUM_CELLS)-1:0] ent_pretail,
    input logic [(NUM_PORTS+1)*$clog2(NUM_CELLS)-1:0] fetch_cell,
    input logic [NUM_PORTS:0] disp_fire,
    input logic [(NUM_PORTS+1)*($clog2(NUM_DESTS)+3)-1:0] disp_voq,
    input logic [NUM_PORTS:0] fetch_start,
    input logic [NUM_PORTS:0] fetch_busy_next,
    input logic wq_stall_next,
    input logic [(NUM_PORTS+1)*8-1:0] qm_drn_view_head_valid,
    input logic [(NUM_PORTS+1)*8-1:0] qm_drn_view_head_ready,
    input logic [(NUM_PORTS+1)*8-1:0] qm_drn_view_next_valid
);

  `include "htm_defs.vh"

  localparam P = NUM_PORTS;
  localparam O = NUM_OUTPUTS;
  localparam DISP_LANES = O;
  localparam WAIT_W = $clog2(O + 1) + 1;

  // HANDSHAKES
  genvar g;
  generate
    for (g = 0; g < P; g = g + 1) begin : g_port
      a_enq_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          ing_qm_enq_valid[g] && !qm_ing_enq_ready[g] |=>
          ing_qm_enq_valid[g] && $stable(
          ing_qm_enq_voq[g*VOQ_W+:VOQ_W]
      ))
      else $error("enqueue of port %0d dropped or changed before its transfer", g);

      a_enq_phase :
      assert property (@(posedge clk) disable iff (!rst_n)
          qm_ing_enq_ready[g] |-> (tbl_phase_q == (g % 2 == 1)))
      else $error("port %0d ready outside its cycle", g);
    end

    for (g = 0; g < O; g = g + 1) begin : g_out
      a_disp_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          drn_qm_disp_valid[g] && !qm_drn_disp_ready[g] |=>
          drn_qm_disp_valid[g] && $stable(
          drn_qm_disp_voq[g*VOQ_W+:VOQ_W]
      ))
      else $error("dispatch of output %0d dropped or changed before its transfer", g);

      a_walk_pulse :
      assert property (@(posedge clk) disable iff (!rst_n)
          tbl_walk_valid[g] == (drn_qm_disp_valid[g] && qm_drn_disp_ready[g]))
      else $error("walker hand-off of output %0d does not match the dispatch transfer", g);

      // Ready waits for the output's descriptor fetch.
      a_fetch_one :
      assert property (@(posedge clk) disable iff (!rst_n) fetch_start[g] |=> !qm_drn_disp_ready[g])
      else $error("output %0d ready while its fetch is waiting", g);

      // The last two frames have no frame-link entry, so they are never fetched.
      a_fetch_not_tail :
      assert property (@(posedge clk) disable iff (!rst_n)
          fetch_start[g] |->
          fetch_cell[g*CELL_W+:CELL_W] != ent_tail[drn_qm_disp_voq[g*VOQ_W+:VOQ_W]*CELL_W+:CELL_W] &&
          fetch_cell[g*CELL_W+:CELL_W] != ent_pretail[drn_qm_disp_voq[g*VOQ_W+:VOQ_W]*CELL_W+:CELL_W])
      else $error("output %0d fetches the link entry of one of the last two frames", g);

      a_fetch_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          fetch_busy_next[g] |=> !qm_drn_disp_ready[g])
      else $error("output %0d ready with a fetch outstanding", g);

      // Acceptance bound: a raised dispatch waits only for the output's previous fetch, which
      // the bank's round robin grants within O cycles, so it transfers by cycle t + O.
      logic [WAIT_W-1:0] disp_wait;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) disp_wait <= '0;
        else if (drn_qm_disp_valid[g] && !qm_drn_disp_ready[g]) disp_wait <= disp_wait + 1'b1;
        else disp_wait <= '0;
      end

      a_accept_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          drn_qm_disp_valid[g] |-> (disp_wait < O) || qm_drn_disp_ready[g])
      else $error("dispatch of output %0d not accepted within %0d cycles of being raised", g, O);

      a_accept_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          drn_qm_disp_valid[g] && !fetch_busy_next[g] |=> qm_drn_disp_ready[g])
      else $error("dispatch of output %0d refused with no fetch outstanding", g);
    end

    for (g = 0; g < DISP_LANES; g = g + 1) begin : g_lane
      wire [VOQ_W-1:0] lane_voq = disp_voq[g*VOQ_W+:VOQ_W];

      a_disp_nonempty :
      assert property (@(posedge clk) disable iff (!rst_n) disp_fire[g] |-> ent_hv[lane_voq])
      else $error("dispatch lane %0d took from empty VOQ %0d", g, lane_voq);

      // The drain dispatches nothing from a VOQ with a restore pending.
      a_disp_not_rst :
      assert property (@(posedge clk) disable iff (!rst_n)
          disp_fire[g] && drn_qm_rst_valid |-> lane_voq != drn_qm_rst_voq)
      else $error("dispatch lane %0d took VOQ %0d with a restore pending", g, lane_voq);

      if (g > 0) begin : g_pair
        integer k;
        reg clash;
        always @* begin
          clash = 1'b0;
          for (k = 0; k < g; k = k + 1) begin
            if (disp_fire[k] && (disp_voq[k*VOQ_W+:VOQ_W] == lane_voq)) clash = 1'b1;
          end
        end
        a_disp_single :
        assert property (@(posedge clk) disable iff (!rst_n) disp_fire[g] |-> !clash)
        else $error("two dispatches met on VOQ %0d", lane_voq);
      end
    end
  endgenerate

  // RESTORE
  a_rst_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      drn_qm_rst_valid && !qm_drn_rst_ready |=> drn_qm_rst_valid && $stable(
      drn_qm_rst_voq
  ))
  else $error("restore dropped or changed before its transfer");

  // The frame behind the head, which a restore writes into the restored frame's link entry,
  // is held in the table.
  a_rst_next_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      drn_qm_rst_valid && qm_drn_rst_ready && ent_hv[drn_qm_rst_voq] && ent_nv[drn_qm_rst_voq] |->
      ent_nr[drn_qm_rst_voq])
  else $error("restore into VOQ %0d while a descriptor fetch is out", drn_qm_rst_voq);

  a_rst_stall :
  assert property (@(posedge clk) disable iff (!rst_n) wq_stall_next |=> !qm_drn_rst_ready)
  else $error("restore ready while frame-link writes are backed up");

  // TABLE INVARIANTS
  a_next_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) (ent_nv & ~ent_hv) == '0)
  else $error("a VOQ holds a frame behind an empty head");

  a_view_ready_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (qm_drn_view_head_ready & ~qm_drn_view_head_valid) == '0)
  else $error("a view shows an empty head ready");

  a_view_next_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (qm_drn_view_next_valid & ~qm_drn_view_head_valid) == '0)
  else $error("a view shows a frame behind an empty head");

endmodule

bind htm_qm_table htm_qm_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DESTS(NUM_DESTS),
    .NUM_CELLS(NUM_CELLS),
    .NUM_BANKS(NUM_BANKS)
) u_qm_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ing_qm_enq_valid      (ing_qm_enq_valid),
    .ing_qm_enq_voq        (ing_qm_enq_voq),
    .qm_ing_enq_ready      (qm_ing_enq_ready),
    .drn_qm_disp_valid     (drn_qm_disp_valid),
    .drn_qm_disp_voq       (drn_qm_disp_voq),
    .qm_drn_disp_ready     (qm_drn_disp_ready),
    .drn_qm_rst_valid      (drn_qm_rst_valid),
    .drn_qm_rst_voq        (drn_qm_rst_voq),
    .qm_drn_rst_ready      (qm_drn_rst_ready),
    .tbl_walk_valid        (tbl_walk_valid),
    .tbl_phase_q           (tbl_phase_q),
    .ent_hv                (ent_hv),
    .ent_nv                (ent_nv),
    .ent_nr                (ent_nr),
    .ent_tail              (ent_tail),
    .ent_pretail           (ent_pretail),
    .fetch_cell            (fetch_cell),
    .disp_fire             (disp_fire),
    .disp_voq              (disp_voq),
    .fetch_start           (fetch_start),
    .fetch_busy_next       (fetch_busy_next),
    .wq_stall_next         (wq_stall_next),
    .qm_drn_view_head_valid(qm_drn_view_head_valid),
    .qm_drn_view_head_ready(qm_drn_view_head_ready),
    .qm_drn_view_next_valid(qm_drn_view_next_valid)
);

// A dequeue never promotes a slot whose fetch has not returned by its cycle.
module htm_qm_entry_sva (
    input logic clk,
    input logic rst_n,
    input logic disp_any,
    input logic ent_hv_q,
    input logic ent_nv_q,
    input logic ent_nr_r
);
  a_promote_fetched :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_any && ent_hv_q && ent_nv_q |-> ent_nr_r)
  else $error("a dequeue promoted a descriptor still being fetched");
endmodule

bind htm_qm_entry htm_qm_entry_sva u_entry_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .disp_any(|disp_hit),
    .ent_hv_q(ent_hv_q),
    .ent_nv_q(ent_nv_q),
    .ent_nr_r(ent_nr_r)
);
