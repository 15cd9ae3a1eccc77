// Watches XOFF and pause quanta, counts XOFF events and measures XOFF latency.
module htm_tb_pfc_monitor #(
    parameter int NUM_PORTS  = 8,
    parameter int TUSER_IN_W = 10
) (
    input wire clk,
    input wire rst_n,
    input wire [63:0] cycle,
    input wire [NUM_PORTS-1:0] s_axis_tlast,
    input wire [NUM_PORTS*TUSER_IN_W-1:0] s_axis_tuser,
    input wire [NUM_PORTS*32-1:0] s_axis_tkeep,
    input wire [NUM_PORTS-1:0] s_axis_tvalid,
    input wire [NUM_PORTS-1:0] s_axis_tready,
    input wire [NUM_PORTS*8-1:0] pfc_xoff,
    input wire [NUM_PORTS*8*16-1:0] pfc_quanta
);
  import htm_tb_pkg::*;
  import htm_tb_ref_pkg::*;

  // The latency is measured from the ingress beat that completes cell number xoff_threshold of a
  // port and class. It holds only while nothing of that class leaves, as in the PFC test.
  bit measure_latency = 0;
  int xoff_threshold = 1024;
  int worst_latency = 0;
  int latency_events = 0;
  int xoff_rises[NUM_PORTS];
  int xoff_any_rises[NUM_PORTS];
  int xoff_rise_cycles[NUM_PORTS];
  int quanta_errors = 0;
  longint rise_log[int][$];  // cycles of each rise and fall, by 8 x port + class
  longint fall_log[int][$];
  int episode_cells[NUM_PORTS][NumClasses];  // cells arrived while XOFF is asserted
  int peak_episode_cells = 0;

  logic [NUM_PORTS*8-1:0] xoff_q;
  bit in_frame[NUM_PORTS];
  int frame_class[NUM_PORTS];
  int frame_bytes[NUM_PORTS];
  int cells[NUM_PORTS][NumClasses];
  longint crossing_cycle[NUM_PORTS][NumClasses];

  function automatic void clear();
    rise_log.delete();
    fall_log.delete();
    peak_episode_cells = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      xoff_rises[p] = 0;
      xoff_any_rises[p] = 0;
      xoff_rise_cycles[p] = 0;
      in_frame[p] = 0;
      for (int c = 0; c < NumClasses; c++) begin
        cells[p][c] = 0;
        episode_cells[p][c] = 0;
        crossing_cycle[p][c] = -1;
      end
    end
  endfunction

  initial clear();

  always @(posedge clk or negedge rst_n) begin
    int cells_before;
    int cells_after;
    if (!rst_n) begin
      xoff_q <= '0;
    end else begin
      // cells as they arrive
      for (int p = 0; p < NUM_PORTS; p++)
      if (s_axis_tvalid[p] && s_axis_tready[p]) begin
        if (!in_frame[p]) begin
          in_frame[p] = 1;
          frame_class[p] = int'(s_axis_tuser[TUSER_IN_W*p+:3]);
          frame_bytes[p] = 0;
        end
        cells_before = frame_bytes[p] / CellBytes;
        frame_bytes[p] += $countones(s_axis_tkeep[32*p+:32]);
        cells_after = s_axis_tlast[p] ? cells_of(frame_bytes[p]) : frame_bytes[p] / CellBytes;
        if (cells_after > cells_before) begin
          cells[p][frame_class[p]] += cells_after - cells_before;
          if (pfc_xoff[8*p+frame_class[p]]) begin
            episode_cells[p][frame_class[p]] += cells_after - cells_before;
            if (episode_cells[p][frame_class[p]] > peak_episode_cells)
              peak_episode_cells = episode_cells[p][frame_class[p]];
          end
          if (cells[p][frame_class[p]] >= xoff_threshold && crossing_cycle[p][frame_class[p]] < 0
              && !pfc_xoff[8*p+frame_class[p]])
            crossing_cycle[p][frame_class[p]] = longint'(cycle);
        end
        if (s_axis_tlast[p]) in_frame[p] = 0;
      end

      // XOFF edges and quanta
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pfc_xoff[8*p+:8] != '0 && xoff_q[8*p+:8] == '0) xoff_any_rises[p]++;
        if ((pfc_xoff[8*p+:8] & ~xoff_q[8*p+:8]) != '0) xoff_rise_cycles[p]++;
      end
      for (int p = 0; p < NUM_PORTS; p++)
      for (int c = 0; c < NumClasses; c++) begin
        if (!pfc_xoff[8*p+c] && xoff_q[8*p+c]) fall_log[8*p+c].push_back(longint'(cycle));
        if (pfc_xoff[8*p+c] && !xoff_q[8*p+c]) begin
          xoff_rises[p]++;
          rise_log[8*p+c].push_back(longint'(cycle));
          episode_cells[p][c] = 0;
          if (measure_latency)
            $display(
                "XOFF of port %0d class %0d rises in cycle %0d with %0d cells arrived",
                p,
                c,
                cycle,
                cells[p][c]
            );
          if (measure_latency && crossing_cycle[p][c] >= 0) begin
            latency_events++;
            if (longint'(cycle) - crossing_cycle[p][c] > worst_latency)
              worst_latency = int'(longint'(cycle) - crossing_cycle[p][c]);
          end
        end
        if (pfc_xoff[8*p+c] && pfc_quanta[128*p+16*c+:16] != 16'(model.pause_quanta[c]))
          quanta_errors++;
      end
      xoff_q <= pfc_xoff;
    end
  end

  // COUNTER_CLEAR: XOFF_EVENTS start again, the cell counts go on
  function automatic void clear_counts();
    for (int p = 0; p < NUM_PORTS; p++) begin
      xoff_rises[p] = 0;
      xoff_any_rises[p] = 0;
      xoff_rise_cycles[p] = 0;
    end
  endfunction

  // First fall of an XOFF bit at or after a cycle, -1 if none
  function automatic longint fall_after(int p, int c, longint from_cycle);
    if (!fall_log.exists(8 * p + c)) return -1;
    for (int i = 0; i < fall_log[8*p+c].size(); i++)
    if (fall_log[8*p+c][i] >= from_cycle) return fall_log[8*p+c][i];
    return -1;
  endfunction

  function automatic int falls_between(int p, int c, longint from_cycle, longint to_cycle);
    int n;
    n = 0;
    if (fall_log.exists(8 * p + c))
      for (int i = 0; i < fall_log[8*p+c].size(); i++)
      if (fall_log[8*p+c][i] >= from_cycle && fall_log[8*p+c][i] <= to_cycle) n++;
    return n;
  endfunction

  // Reported once at the end of a test
  function automatic void report(int limit);
    check(quanta_errors == 0, $sformatf(
          "%0d cycles with pfc_quanta other than PAUSE_QUANTA", quanta_errors));
    if (measure_latency) begin
      check(latency_events > 0, "no XOFF latency measured");
      check(worst_latency <= limit, $sformatf("XOFF latency %0d cycles", worst_latency));
    end
  endfunction

endmodule
