// Dispatches, frame starts, closes and give-backs of every output at the drain's unit boundary.

package htm_tb_rewind_pkg;
  localparam int MaxOutputs = 17;
  longint dispatched[MaxOutputs];
  longint started[MaxOutputs];
  longint at_closes[MaxOutputs];  // frames dispatched and not started at each close ack
  longint closes[MaxOutputs];
  longint stray[MaxOutputs];  // give-backs outside a close ack and the next dispatch
  longint restored;
  bit seen;  // the monitor is bound, so the counts mean something

  function automatic longint given_back(input int o);
    return dispatched[o] - started[o];
  endfunction
endpackage

module htm_tb_rewind_monitor #(
    parameter int NUM_PORTS = 8
) (
    input wire clk,
    input wire rst_n,
    input wire [NUM_PORTS:0] disp_valid,
    input wire [NUM_PORTS:0] disp_ready,
    input wire [NUM_PORTS:0] start,
    input wire [NUM_PORTS:0] close_req,
    input wire [NUM_PORTS:0] close_ack,
    input wire [NUM_PORTS:0] ev_rewind,
    input wire rst_valid,
    input wire rst_ready
);
  import htm_tb_rewind_pkg::*;

  bit acked[MaxOutputs];  // the close ack was seen this close
  bit after_close[MaxOutputs];  // from a close ack to the next dispatch

  initial seen = 1;

  // Counts restart with the block, like its counters. A start in the cycle of a close ack
  // counts as started.
  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      foreach (dispatched[o]) begin
        dispatched[o] = 0;
        started[o] = 0;
        at_closes[o] = 0;
        closes[o] = 0;
        stray[o] = 0;
        acked[o] = 0;
        after_close[o] = 0;
      end
      restored = 0;
    end else begin
      for (int o = 0; o <= NUM_PORTS; o++) begin
        if (start[o]) started[o]++;
        if (ev_rewind[o] && !after_close[o]) stray[o]++;
        if (close_req[o] && close_ack[o] && !acked[o]) begin
          acked[o] = 1;
          closes[o]++;
          at_closes[o] = dispatched[o] - started[o];
          after_close[o] = 1;
        end
        if (!close_req[o]) acked[o] = 0;
        if (disp_valid[o] && disp_ready[o]) begin
          dispatched[o]++;
          after_close[o] = 0;
        end
      end
      if (rst_valid && rst_ready) restored++;
    end
endmodule

`ifndef HTM_GLS
bind htm_drain htm_tb_rewind_monitor #(
    .NUM_PORTS(NUM_PORTS)
) u_tb_rewind_monitor (
    .clk       (clk),
    .rst_n     (rst_n),
    .disp_valid(drn_qm_disp_valid),
    .disp_ready(qm_drn_disp_ready),
    .start     (rd_drn_start),
    .close_req (drn_close_req),
    .close_ack (rd_close_ack),
    .ev_rewind (drn_ev_rewind),
    .rst_valid (drn_qm_rst_valid),
    .rst_ready (qm_drn_rst_ready)
);
`endif
