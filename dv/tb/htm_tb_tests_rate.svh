// LINE-RATE TESTS

// RATE SETTINGS
localparam int RateSlotNs = 1_000_000;  // one slot longer than any run keeps every circuit open
localparam real RateLineBytesPerNs = 12.5;
localparam real RateNsPerCycle = 25.0 / 12.0;
localparam real RateIngressPct = 99.9;  // 100% less the pacing rounding of one cycle
localparam int RatePipelineNs = 500;  // enqueue and read latency allowed on top of frame times
localparam int RateFillNs = 8000;  // ingress before the circuits open in the bank test
localparam int RateStarveNs = 2000;
localparam int RateQuantum = 512;  // at least the largest frame of the packet-path tests
localparam int RatePacketRows = 4;
localparam int RateRecoverNs = 20000;
localparam int OffQuantum = 4;
localparam int RateBadPct = 50;  // errored, runt or oversize frames in the line-rate error mix
localparam int RateClass = 0;  // the one class of the single-VOQ runs
localparam int RateBankShortNs = 2000;  // 65-byte frames after the bank fill, circuits still closed

// RATE STATE
int rate_tready_low;  // cycles outside reset with any tready low
int rate_stalled_beats;
bit rate_polling;
int rate_min_free;
longint rate_poll_reads;

// Ingress ready, sampled at every edge once the block is out of reset
task automatic rate_watch_ready();
  /*verilator no_inline_task*/
  rate_tready_low = 0;
  rate_stalled_beats = 0;
  forever begin
    @(posedge clk);
    if (run_q2) begin
      if (s_axis_tready != '1) rate_tready_low++;
      rate_stalled_beats += $countones(s_axis_tvalid & ~s_axis_tready);
    end
  end
endtask

// FREE_CELLS over APB until rate_polling falls
task automatic rate_poll_free();
  /*verilator no_inline_task*/
  logic [31:0] free_cells;
  rate_min_free   = NUM_CELLS;
  rate_poll_reads = 0;
  while (rate_polling) begin
    read_reg(RegFreeCells, free_cells);
    rate_poll_reads++;
    if (int'(free_cells) < rate_min_free) rate_min_free = int'(free_cells);
    // leave the bus free at the next edge, or a waiting caller never wins it
    repeat (2) @(posedge clk);
  end
endtask

// FRAME SELECTION
function automatic bit rate_in_run(int i);
  return model.frames[i].generation == model.generation && model.frames[i].arrive_last_cycle >= 0
      && model.frames[i].fate != FATE_ABORTED;
endfunction

function automatic real rate_pct(real bytes_per_ns);
  return 100.0 * bytes_per_ns / RateLineBytesPerNs;
endfunction

// Rate of frames given in order of their start: every frame but the last over the time
// from the first start to the last one, which is what a paced source keeps to.
function automatic void rate_of(input int ids[$], input bit egress, output real frames_per_ns,
                                output real bytes_per_ns);
  longint first;
  longint last;
  longint bytes;
  real span_ns;
  frames_per_ns = 0.0;
  bytes_per_ns  = 0.0;
  if (ids.size() < 2) return;
  first = egress ? model.frames[ids[0]].leave_first_cycle : model.frames[ids[0]].arrive_first_cycle;
  last = egress ? model.frames[ids[$]].leave_first_cycle : model.frames[ids[$]].arrive_first_cycle;
  bytes = 0;
  for (int k = 0; k + 1 < ids.size(); k++) bytes += model.frames[ids[k]].len + FrameOverhead;
  span_ns = real'(last - first) * RateNsPerCycle;
  if (span_ns <= 0.0) return;
  frames_per_ns = real'(ids.size() - 1) / span_ns;
  bytes_per_ns  = real'(bytes) / span_ns;
endfunction

// INGRESS
task automatic rate_report_ingress(input bit check_line);
  /*verilator no_inline_task*/
  int ids[$];
  real frames_per_ns;
  real bytes_per_ns;
  for (int p = 0; p < NUM_PORTS; p++) begin
    ids.delete();
    foreach (model.frames[i]) if (model.frames[i].port == p && rate_in_run(i)) ids.push_back(i);
    if (ids.size() == 0) continue;
    ids.sort() with (model.frames[item].arrive_first_cycle);
    rate_of(ids, 0, frames_per_ns, bytes_per_ns);
    $display(
        "port %0d ingress accepted: %0d frames, %.5f frames/ns, %.3f bytes/ns, %.2f%% (target 100%%)",
        p, ids.size(), frames_per_ns, bytes_per_ns, rate_pct(bytes_per_ns));
    if (check_line)
      check(rate_pct(bytes_per_ns) >= RateIngressPct, $sformatf(
            "port %0d accepted %.2f%% of line rate", p, rate_pct(bytes_per_ns)));
  end
  $display("ingress cycles with tready low: %0d (target 0)", rate_tready_low);
  $display("ingress beats held by tready: %0d (target 0)", rate_stalled_beats);
  check(rate_tready_low == 0, $sformatf("s_axis_tready low in %0d cycles", rate_tready_low));
endtask

// EGRESS
task automatic rate_report_egress();
  /*verilator no_inline_task*/
  int ids[$];
  real frames_per_ns;
  real bytes_per_ns;
  for (int o = 0; o < NUM_OUTPUTS; o++) begin
    ids.delete();
    foreach (model.frames[i])
    if (rate_in_run(i) && model.frames[i].departures > 0 && model.frames[i].out == o)
      ids.push_back(i);
    ids.sort() with (model.frames[item].leave_first_cycle);
    rate_of(ids, 1, frames_per_ns, bytes_per_ns);
    $display("%s egress: %0d frames, %.5f frames/ns, %.3f bytes/ns, %.2f%% of line rate",
             sb.out_name(o), ids.size(), frames_per_ns, bytes_per_ns, rate_pct(bytes_per_ns));
  end
endtask

// Enqueue and dequeue rates at the ports, and the lag of each uplink behind its ingress
task automatic rate_report_keep_up(input int max_len);
  /*verilator no_inline_task*/
  longint in_first;
  longint in_last;
  longint out_first;
  longint out_last;
  int frames;
  int ids[$];
  longint lag;
  longint worst_lag;
  int wrong_output;
  longint lag_limit;
  real enqueue_rate;
  real dequeue_rate;
  real dequeue_target;

  lag_limit = 2 * model.frame_wire_ns(max_len) + RatePipelineNs;
  for (int u = 0; u < NUM_PORTS; u++) begin
    worst_lag = 0;
    wrong_output = 0;
    ids.delete();
    foreach (model.frames[i])
    if (rate_in_run(i) && model.frames[i].fate == FATE_ELIGIBLE && model.frames[i].dest == u)
      ids.push_back(i);
    foreach (ids[k]) begin
      if (model.frames[ids[k]].departures == 0) continue;
      if (model.frames[ids[k]].out != u) wrong_output++;
      lag = model.frames[ids[k]].leave_last_ns - model.frames[ids[k]].arrive_last_ns;
      if (lag > worst_lag) worst_lag = lag;
    end
    $display("uplink %0d lag behind ingress: %0d ns worst over %0d frames (target %0d ns)", u,
             worst_lag, ids.size(), lag_limit);
    check(ids.size() > 0, $sformatf("no frame for the row of uplink %0d", u));
    check(worst_lag <= lag_limit, $sformatf(
          "uplink %0d falls %0d ns behind its ingress", u, worst_lag));
    check(wrong_output == 0, $sformatf(
          "%0d frames of row %0d left elsewhere than uplink %0d", wrong_output, u, u));
  end

  in_first = -1;
  in_last = -1;
  out_first = -1;
  out_last = -1;
  frames = 0;
  foreach (model.frames[i])
    if (rate_in_run(i) && model.frames[i].fate == FATE_ELIGIBLE) begin
      frames++;
      if (in_first < 0 || model.frames[i].arrive_last_cycle < in_first)
        in_first = model.frames[i].arrive_last_cycle;
      if (model.frames[i].arrive_last_cycle > in_last) in_last = model.frames[i].arrive_last_cycle;
      if (model.frames[i].departures == 0) continue;
      if (out_first < 0 || model.frames[i].leave_last_cycle < out_first)
        out_first = model.frames[i].leave_last_cycle;
      if (model.frames[i].leave_last_cycle > out_last) out_last = model.frames[i].leave_last_cycle;
    end
  check(frames > 1 && out_last > out_first, "too few frames to measure the enqueue rate");
  if (frames < 2 || out_last <= out_first) return;
  enqueue_rate = real'(frames - 1) / real'(in_last - in_first);
  dequeue_rate = real'(frames - 1) / real'(out_last - out_first);
  dequeue_target = real'(frames - 1) / (real'(in_last - in_first) + real'(lag_limit) / RateNsPerCycle);
  $display("enqueue rate: %.4f frames/cycle (target %.4f, the frames offered)", enqueue_rate,
           enqueue_rate);
  $display(
      "dequeue rate: %.4f frames/cycle (target %.4f, the enqueue rate over the run plus the lag limit)",
      dequeue_rate, dequeue_target);
  check(dequeue_rate >= dequeue_target, $sformatf(
        "dequeue rate %.4f below %.4f frames/cycle", dequeue_rate, dequeue_target));
endtask

// Loss and flow order from the stimulus alone
task automatic rate_report_flows();
  /*verilator no_inline_task*/
  int by_flow[longint][$];
  int ids[$];
  longint flow;
  int lost;
  int truncated;
  int out_of_order;
  lost = 0;
  truncated = 0;
  out_of_order = 0;
  foreach (model.frames[i])
    if (rate_in_run(i) && model.frames[i].fate == FATE_ELIGIBLE) begin
      if (model.frames[i].departures != 1) lost++;
      else if (model.frames[i].truncated) truncated++;
      flow = model.flow_key(model.frames[i].port, model.frames[i].dest, model.frames[i].cls);
      by_flow[flow].push_back(i);
    end
  foreach (by_flow[f]) begin
    ids = by_flow[f];
    for (int k = 1; k < ids.size(); k++)
    if (model.frames[ids[k-1]].departures > 0 && model.frames[ids[k]].departures > 0 &&
        model.frames[ids[k-1]].leave_last_cycle >= model.frames[ids[k]].leave_first_cycle)
      out_of_order++;
  end
  $display("frames lost: %0d (target 0)", lost);
  $display("frames truncated: %0d (target 0)", truncated);
  $display("frames out of flow order: %0d (target 0)", out_of_order);
  check(lost == 0, $sformatf("%0d frames lost", lost));
  check(truncated == 0, $sformatf("%0d frames truncated with every circuit open", truncated));
  check(out_of_order == 0, $sformatf("%0d frames out of flow order", out_of_order));
endtask

// SCHEDULES
// One slot longer than the run in which uplink u serves destination u
task automatic rate_open_circuits();
  /*verilator no_inline_task*/
  int entries[NUM_PORTS];
  foreach (entries[u]) entries[u] = u;
  u_optical.program_slot(0, RateSlotNs, entries);
  u_optical.program_schedule(1, longint'(timebase_ns) + 1000, 100);
  u_optical.commit(CommitSchedule);
endtask

// Every port at line rate toward the row of the next uplink
task automatic rate_start_ports(input int len_min, input int len_max);
  /*verilator no_inline_task*/
  traffic.len_min = len_min;
  traffic.len_max = len_max;
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = 1;
  foreach (traffic.enable[p]) begin
    traffic.port_dest[p] = (p + 1) % NUM_PORTS;
    traffic.load_pct[p]  = 100;
    traffic.enable[p]    = 1;
  end
endtask

// One class only, so each uplink drains exactly one VOQ
task automatic rate_one_class();
  /*verilator no_inline_task*/
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = (c == RateClass);
endtask

// FULL-RATE BUFFER PATH
task automatic test_rate_line(input int len_min, input int len_max, input int bad_pct,
                              input bit one_voq);
  /*verilator no_inline_task*/
  longint start_cycle;
  exact_drops = 1;
  traffic.bad_pct = bad_pct;
  traffic.allow_dest_error = (NUM_DESTS < (1 << DEST_W));
  ends_with_drain = 0;
  start_cycle = longint'(cycle);
  fork
    rate_watch_ready();
  join_none
  rate_open_circuits();
  wait_ns(1500);
  rate_start_ports(len_min, len_max);
  if (one_voq) rate_one_class();
  rate_polling = 1;
  fork
    rate_poll_free();
  join_none
  run_traffic(traffic_ns);
  rate_polling = 0;
  drain(drain_limit_ns);
  final_checks();
  rate_report_ingress(1);
  rate_report_egress();
  rate_report_keep_up(len_max);
  rate_report_flows();
  rate_report_discards();
  rate_report_nobuf();
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

// SHORT FRAMES IN SLOTS
// A backlog of 64-byte frames larger than a slot, so every window is measured against the 95%
// utilization target of the specification.
task automatic test_rate_slot64();
  /*verilator no_inline_task*/
  int entries[NUM_PORTS];
  exact_drops = 1;
  ends_with_drain = 0;
  fork
    rate_watch_ready();
  join_none
  rate_start_ports(MinFrame, MinFrame);
  rate_one_class();
  wait_ns(RateFillNs);
  foreach (entries[u]) entries[u] = u;
  u_optical.program_slot(0, slot_ns, entries);
  u_optical.program_schedule(1, longint'(timebase_ns) + 1000, 100);
  u_optical.commit(CommitSchedule);
  run_traffic(traffic_ns);
  drain(drain_limit_ns);
  final_checks();
  rate_report_ingress(1);
  rate_report_egress();
  rate_report_flows();
  rate_report_busy_windows();
endtask

// Windows whose backlog at opening exceeds the time to the deadline, and the share of that time
// their complete frames take
task automatic rate_report_busy_windows();
  /*verilator no_inline_task*/
  window_t w;
  frame_t f;
  longint backlog_ns;
  longint capacity_ns;
  int busy;
  real util;
  real lowest;
  busy   = 0;
  lowest = 100.0;
  foreach (model.windows[i]) begin
    w = model.windows[i];
    capacity_ns = w.deadline_ns - w.open_ns;
    backlog_ns = 0;
    if (model.frames_of_row.exists(w.row))
      for (int k = 0; k < model.frames_of_row[w.row].size(); k++) begin
        f = model.frames[model.frames_of_row[w.row][k]];
        if (f.departures == 0 || f.out >= NUM_PORTS) continue;
        if (f.arrive_last_cycle + EnqueueAllowance > w.open_cycle) continue;
        if (f.leave_first_cycle <= w.open_cycle) continue;
        backlog_ns += model.frame_wire_ns(f.len);
      end
    if (backlog_ns <= capacity_ns || capacity_ns <= 0 || w.down_cycle >= 0) continue;
    busy++;
    util = 100.0 * real'(w.carried_ns) / real'(capacity_ns);
    if (util < lowest) lowest = util;
  end
  $display("busy windows: %0d, lowest utilization %.1f%% (target 95%%)", busy, lowest);
  check(busy > 0, "no window had a backlog over its capacity");
  check(lowest >= UtilizationPercent, $sformatf("a busy window at %.1f%% of line rate", lowest));
endtask

// BANK BALANCE
// 1,230-byte frames take 20 cells with 14 bytes in the last. The uplinks open only after a fill,
// so the frames are written while a large part of the buffer is in use.
localparam int RateBankFrame = 1230;

task automatic test_rate_bank(input bit short_after);
  /*verilator no_inline_task*/
  longint start_cycle;
  exact_drops = 1;
  ends_with_drain = 0;
  start_cycle = longint'(cycle);
  fork
    rate_watch_ready();
  join_none
  rate_start_ports(RateBankFrame, RateBankFrame);
  rate_polling = 1;
  fork
    rate_poll_free();
  join_none
  wait_ns(RateFillNs);

  // 65-byte frames into the banks the fill left, before anything is read out. Long frames come
  // back with the circuits, so that the uplink rate of short frames stays out of this test.
  if (short_after) begin
    traffic.len_min = MinFrame + 1;
    traffic.len_max = MinFrame + 1;
    wait_ns(RateBankShortNs);
    traffic.len_min = RateBankFrame;
    traffic.len_max = RateBankFrame;
  end
  rate_open_circuits();
  run_traffic(traffic_ns);
  rate_polling = 0;
  drain(drain_limit_ns);
  final_checks();
  rate_report_ingress(1);
  rate_report_egress();
  rate_report_flows();
  // cells of the fill: ports x fill time at line rate in 1,250-byte wire frames of 20 cells
  $display(
      "lowest FREE_CELLS: %0d over %0d reads (fill before the circuits open about %0d cells)",
      rate_min_free, rate_poll_reads,
      NUM_PORTS * int'(real'(RateFillNs) * RateLineBytesPerNs / (RateBankFrame + FrameOverhead)) * cells_of(
      RateBankFrame));
  check(rate_min_free < NUM_CELLS, "FREE_CELLS never fell during the fill");
  rate_report_discards();
  rate_report_nobuf();
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

// PACKET PATH
// Rows 1 to RatePacketRows, which no slot serves, from ports 0 and 1 at line rate each, so the
// packet path holds a backlog for the whole run.
task automatic rate_packet_setup(input int len_min, input int len_max, input bit one_voq);
  /*verilator no_inline_task*/
  int entries[NUM_PORTS];
  for (int c = 0; c < NumClasses; c++) begin
    u_apb.write_ok(RegClassBase + ClassStride * c + OffStarve, RateStarveNs);
    u_apb.write_ok(RegClassBase + ClassStride * c + OffQuantum, RateQuantum);
    model.starve_ns[c] = RateStarveNs;
  end
  foreach (entries[u]) entries[u] = (u == 0) ? 0 : -1;
  u_optical.program_slot(0, slot_ns, entries);
  u_optical.program_schedule(1, longint'(timebase_ns) + 1000, 100);
  u_optical.commit(CommitSchedule);
  exact_drops = 1;
  check_drain_start = 0;
  expect_packet_path = 1;
  ends_with_drain = 0;
  traffic.len_min = len_min;
  traffic.len_max = len_max;
  traffic.dest_lo = 1;
  traffic.dest_hi = one_voq ? 1 : RatePacketRows;
  if (one_voq) rate_one_class();
  for (int p = 0; p < 2; p++) begin
    traffic.load_pct[p] = 100;
    traffic.enable[p]   = 1;
  end
endtask

// Service bound of a packet-path VOQ. The specification states a bound exists but gives no figure,
// so we derive one from its rules at line rate: a class turn of the deficit round robin sends at most
// its quantum plus one frame, a round is one turn of each class, and a VOQ waits at most one round
// per packet-path row of its class. A frame may start no later than one such wait after the later
// of its arrival plus STARVE_NS and the end of the frame before it in its VOQ.
task automatic rate_report_packet_bound(input int max_len);
  /*verilator no_inline_task*/
  int by_voq[longint][$];
  int ids[$];
  longint turn_bytes;
  longint round_ns;
  longint wait_limit;
  longint ready_ns;
  longint late_ns;
  longint worst_wait;
  int late;
  int off_path;
  frame_t f;

  turn_bytes = longint'(RateQuantum + max_len) * (MinFrame + FrameOverhead) / MinFrame;
  round_ns = longint'(real'(NumClasses * turn_bytes) / RateLineBytesPerNs);
  wait_limit = RatePacketRows * round_ns + RatePipelineNs;
  late = 0;
  off_path = 0;
  worst_wait = 0;
  foreach (model.frames[i])
    if (rate_in_run(
            i
        ) && model.frames[i].fate == FATE_ELIGIBLE && model.frames[i].departures > 0) begin
      by_voq[(longint'(model.frames[i].dest)<<3)|model.frames[i].cls].push_back(i);
      if (model.frames[i].out != NUM_PORTS) off_path++;
    end
  foreach (by_voq[v]) begin
    ids = by_voq[v];
    ids.sort() with (model.frames[item].leave_first_cycle);
    foreach (ids[k]) begin
      f = model.frames[ids[k]];
      ready_ns = f.arrive_last_ns + RateStarveNs;
      if (k > 0 && model.frames[ids[k-1]].leave_last_ns > ready_ns)
        ready_ns = model.frames[ids[k-1]].leave_last_ns;
      late_ns = f.leave_first_ns - ready_ns;
      if (late_ns > worst_wait) worst_wait = late_ns;
      if (late_ns > wait_limit) begin
        late++;
        if (late <= 3)
          $display(
              "packet path: frame %0d (row %0d class %0d) starts %0d ns after it was due",
              f.id,
              f.dest,
              f.cls,
              late_ns
          );
      end
    end
  end
  $display(
      "packet-path service wait: %0d ns worst (target %0d ns, derived, no figure in the specification)",
      worst_wait, wait_limit);
  check(late == 0, $sformatf(
        "%0d frames wait longer than %0d ns on the packet path", late, wait_limit));
  check(off_path == 0, $sformatf("%0d frames of unserved rows left on an uplink", off_path));
endtask

task automatic rate_report_packet_rate(input bit check_line);
  /*verilator no_inline_task*/
  int ids[$];
  real frames_per_ns;
  real bytes_per_ns;
  foreach (model.frames[i])
    if (rate_in_run(i) && model.frames[i].departures > 0 && model.frames[i].out == NUM_PORTS)
      ids.push_back(i);
  ids.sort() with (model.frames[item].leave_first_cycle);
  rate_of(ids, 1, frames_per_ns, bytes_per_ns);
  $display("packet-path rate: %0d frames, %.4f frames/cycle, %.3f bytes/ns, %.2f%% of line rate%s",
           ids.size(), frames_per_ns * RateNsPerCycle, bytes_per_ns, rate_pct(bytes_per_ns),
           check_line ? " (target 100%)" : "");
  check(ids.size() > 1, "no packet-path frames to measure");
  if (check_line)
    check(rate_pct(bytes_per_ns) >= 100.0, $sformatf(
          "packet path at %.2f%% of line rate", rate_pct(bytes_per_ns)));
endtask

task automatic test_rate_packet(input int len_min, input int len_max, input bit check_line,
                                input bit one_voq);
  /*verilator no_inline_task*/
  longint start_cycle;
  start_cycle = longint'(cycle);
  fork
    rate_watch_ready();
  join_none
  rate_packet_setup(len_min, len_max, one_voq);
  run_traffic(traffic_ns);
  drain(drain_limit_ns);
  final_checks();
  rate_report_ingress(1);
  rate_report_packet_rate(check_line);
  rate_report_packet_bound(len_max);
  rate_report_flows();
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

// PACKET PATH, SMALL QUANTUM
// No schedule, so every VOQ starves onto the packet path. The eight ports together offer twice the
// line rate of long frames in a few rows and classes, which keeps every class backlogged there.
localparam int SmallLenMin = 6000;
localparam int SmallRows = 2;
localparam int SmallClasses = 3;
localparam int SmallStarveNs = 128;
localparam int SmallLoadPct = 25;
localparam int SmallSettleNs = 12000;  // from the first packet-path start until every VOQ holds more than the dispatch list

task automatic test_pkt_small_quantum(input int quantum);
  /*verilator no_inline_task*/
  longint start_cycle;
  longint first_ns;
  longint stop_ns;
  longint bytes[SmallClasses];
  longint total;
  real share;
  real limit;
  int ids[$];
  real frames_per_ns;
  real bytes_per_ns;

  start_cycle = longint'(cycle);
  fork
    rate_watch_ready();
  join_none
  for (int c = 0; c < NumClasses; c++) begin
    u_apb.write_ok(RegClassBase + ClassStride * c + OffStarve, SmallStarveNs);
    u_apb.write_ok(RegClassBase + ClassStride * c + OffQuantum, quantum);
    model.starve_ns[c] = SmallStarveNs;
    traffic.class_enable[c] = (c < SmallClasses);
  end
  exact_drops = 1;
  check_drain_start = 0;
  expect_packet_path = 1;
  ends_with_drain = 0;
  traffic.len_min = SmallLenMin;
  traffic.len_max = MaxFrame;
  traffic.dest_lo = 0;
  traffic.dest_hi = SmallRows - 1;
  foreach (traffic.enable[p]) begin
    traffic.load_pct[p] = SmallLoadPct;
    traffic.enable[p]   = 1;
  end
  run_traffic(traffic_ns);
  stop_ns = longint'(timebase_ns);
  drain(drain_limit_ns);
  final_checks();

  // backlogged interval, from the settle time after the first start to the end of the traffic
  first_ns = -1;
  foreach (model.frames[i])
    if (rate_in_run(i) && model.frames[i].departures > 0 && model.frames[i].out == NUM_PORTS &&
        (first_ns < 0 || model.frames[i].leave_first_ns < first_ns))
      first_ns = model.frames[i].leave_first_ns;
  foreach (model.frames[i])
    if (rate_in_run(i) && model.frames[i].departures > 0 && model.frames[i].out == NUM_PORTS &&
        model.frames[i].leave_first_ns >= first_ns + SmallSettleNs &&
        model.frames[i].leave_first_ns <= stop_ns)
      ids.push_back(i);
  ids.sort() with (model.frames[item].leave_first_cycle);
  check(ids.size() > 1, "no backlogged packet-path frames to measure");
  rate_of(ids, 1, frames_per_ns, bytes_per_ns);
  $display("packet-path rate, quantum %0d: %0d frames from %0d to %0d ns, %.3f bytes/ns, %.2f%% of line rate (target 100%%)",
           quantum, ids.size(), first_ns + SmallSettleNs, stop_ns, bytes_per_ns,
           rate_pct(bytes_per_ns));
  check(rate_pct(bytes_per_ns) >= 100.0, $sformatf(
        "packet path at %.2f%% of line rate with a quantum of %0d", rate_pct(bytes_per_ns), quantum));

  // Equal quanta give equal byte shares. The deficit of a class at either end of the interval
  // can hold up to one maximum frame plus one quantum, which bounds the difference.
  foreach (bytes[c]) bytes[c] = 0;
  total = 0;
  foreach (ids[k]) begin
    bytes[model.frames[ids[k]].cls] += model.frames[ids[k]].len;
    total += model.frames[ids[k]].len;
  end
  share = real'(total) / SmallClasses;
  limit = 2.0 * real'(MaxFrame + quantum);
  foreach (bytes[c]) begin
    $display("class %0d: %0d bytes, share %.0f, limit %.0f", c, bytes[c], share, limit);
    check(bytes[c] > 0, $sformatf("class %0d not served in the backlogged interval", c));
    check(real'(bytes[c]) >= share - limit && real'(bytes[c]) <= share + limit, $sformatf(
          "class %0d sent %0d bytes against a share of %.0f", c, bytes[c], share));
  end
  rate_report_flows();
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

// PACKET PATH, TWO CLASSES BACKLOGGED
localparam int PktEdgeCycles = 2;

// Every frame of both classes leaves on the packet path, from voqs VOQs in all. Over the interval
// in which both classes hold frames, the port keeps line rate and the byte shares stay within the
// deficit round robin bound.
task automatic pkt_check_two_classes(input int classes[2], input int quanta[2], input int len,
                                     input int frames, input int voqs);
  /*verilator no_inline_task*/
  int ids[$];
  int measured[$];
  longint first_of_voq[int];
  longint last_of_class[int];
  longint voq;
  longint from_cycle;
  longint to_cycle;
  longint span_cycles;
  longint wire_bytes;
  longint served[2];
  real rounds[2];
  real bound;
  real pct;
  real limit_pct;
  real line_spacing;
  int gap;
  int gap_min;
  int gap_max;
  int gaps_over;
  frame_t f;

  foreach (model.frames[i])
    if (rate_in_run(i) && model.frames[i].departures > 0 && model.frames[i].out == NUM_PORTS)
      ids.push_back(i);
  ids.sort() with (model.frames[item].leave_first_cycle);
  check(ids.size() == 2 * frames, $sformatf(
        "%0d of %0d frames left on the packet path", ids.size(), 2 * frames));

  // Both classes hold frames from the first start by which every VOQ has started a frame on the
  // packet path, until the start of the last frame of the class that runs out first.
  foreach (ids[k]) begin
    f = model.frames[ids[k]];
    voq = (longint'(f.dest) << 3) | f.cls;
    if (!first_of_voq.exists(voq)) first_of_voq[voq] = f.leave_first_cycle;
    last_of_class[f.cls] = f.leave_first_cycle;
  end
  check(first_of_voq.num() == voqs && last_of_class.num() == 2, $sformatf(
        "%0d VOQs and %0d classes reached the packet path", first_of_voq.num(),
        last_of_class.num()));
  from_cycle = 0;
  foreach (first_of_voq[v]) if (first_of_voq[v] > from_cycle) from_cycle = first_of_voq[v];
  to_cycle = -1;
  foreach (last_of_class[c])
    if (to_cycle < 0 || last_of_class[c] < to_cycle) to_cycle = last_of_class[c];
  measured = ids.find(item) with (model.frames[item].leave_first_cycle >= from_cycle &&
                                  model.frames[item].leave_first_cycle <= to_cycle);
  check(measured.size() > 1, $sformatf(
        "no interval with both classes on the packet path (cycles %0d to %0d)", from_cycle,
        to_cycle));
  if (measured.size() < 2) return;

  // rate over the interval, every frame but the last against the span of their first beats
  span_cycles = to_cycle - from_cycle;
  wire_bytes = 0;
  for (int k = 0; k + 1 < measured.size(); k++)
    wire_bytes += model.frames[measured[k]].len + FrameOverhead;
  pct = rate_pct(real'(wire_bytes) / (real'(span_cycles) * RateNsPerCycle));

  // Both ends are first beats, which fall on whole cycles, so a block at exactly line rate can
  // show up to one cycle more at each end. We allow those two cycles and nothing else.
  limit_pct = 100.0 * real'(span_cycles) / real'(span_cycles + PktEdgeCycles);

  line_spacing = real'(len + FrameOverhead) / RateLineBytesPerNs / RateNsPerCycle;
  gap_min = -1;
  gap_max = 0;
  gaps_over = 0;
  for (int k = 1; k < measured.size(); k++) begin
    gap = int'(model.frames[measured[k]].leave_first_cycle -
               model.frames[measured[k-1]].leave_first_cycle);
    if (gap_min < 0 || gap < gap_min) gap_min = gap;
    if (gap > gap_max) gap_max = gap;
    if (real'(gap) > line_spacing + 1.0) gaps_over++;
  end
  $display("packet path, quanta %0d and %0d, %0d-byte frames: %0d frames from cycle %0d to %0d, %.2f%% of line rate (target 100%%, at least %.2f%% for the edges)",
           quanta[0], quanta[1], len, measured.size(), from_cycle, to_cycle, pct, limit_pct);
  $display("first beats %0d to %0d cycles apart, %.2f on average, %0d gaps over %.2f (line rate needs %.2f on average)",
           gap_min, gap_max, real'(span_cycles) / real'(measured.size() - 1), gaps_over,
           line_spacing + 1.0, line_spacing);
  check(pct >= limit_pct, $sformatf(
        "packet path at %.2f%% of line rate with both classes backlogged, quanta %0d and %0d, %0d-byte frames",
        pct, quanta[0], quanta[1], len));

  // Byte shares against the deficit round robin bound of the interface specification (Service
  // order on an uplink), 1 + L/QA + L/QB rounds
  foreach (served[k]) served[k] = 0;
  foreach (measured[k]) begin
    f = model.frames[measured[k]];
    foreach (classes[j]) if (f.cls == classes[j]) served[j] += f.len;
  end
  bound = 1.0 + real'(len) / real'(quanta[0]) + real'(len) / real'(quanta[1]);
  foreach (rounds[k]) begin
    rounds[k] = real'(served[k]) / real'(quanta[k]);
    $display("class %0d, quantum %0d: %0d bytes, %.2f rounds", classes[k], quanta[k], served[k],
             rounds[k]);
  end
  $display("rounds apart: %.2f (bound %.2f)", (rounds[0] > rounds[1]) ? rounds[0] - rounds[1] :
           rounds[1] - rounds[0], bound);
  check(rounds[0] - rounds[1] <= bound && rounds[1] - rounds[0] <= bound, $sformatf(
        "classes %0d and %0d served %.2f and %.2f rounds of their quanta on the packet path",
        classes[0], classes[1], rounds[0], rounds[1]));
endtask

// PACKET PATH, EMPTY ROUNDS
// Classes 1 and 2 share one level with quanta below their frames, so most rounds of the packet
// path find no class that can send. The frames wait in two rows with starvation off, and the
// four VOQs then move to the packet path together.
localparam int PktEmptyLevel = 6;
localparam int PktEmptyQuantumA = 117;  // class 1
localparam int PktEmptyQuantumB = 66;  // class 2
localparam int PktEmptyLen = 200;
localparam int PktEmptyFrames = 200;  // of each class, over both rows
localparam int PktEmptyFirstRow = 1;
localparam int PktEmptyRows = 2;
localparam int PktEmptyStarveNs = 300;
localparam int PktEmptySettleNs = 1000;

task automatic test_pkt_empty_rounds();
  /*verilator no_inline_task*/
  int classes[2];
  int quanta[2];
  int len;
  int frames;
  longint start_cycle;

  if (!$value$plusargs("pkt_quantum1=%d", quanta[0])) quanta[0] = PktEmptyQuantumA;
  if (!$value$plusargs("pkt_quantum2=%d", quanta[1])) quanta[1] = PktEmptyQuantumB;
  if (!$value$plusargs("pkt_len=%d", len)) len = PktEmptyLen;
  if (!$value$plusargs("pkt_frames=%d", frames)) frames = PktEmptyFrames;
  classes = '{1, 2};
  start_cycle = longint'(cycle);
  exact_drops = 1;
  check_drain_start = 0;
  expect_packet_path = 1;
  ends_with_drain = 0;
  fork
    rate_watch_ready();
  join_none
  tiny_make_room(2 * frames * cells_of(len));
  foreach (classes[k]) line_class_service(classes[k], PktEmptyLevel, quanta[k]);

  // backlog from the ports in turn, with no schedule and STARVE_NS zero
  for (int n = 0; n < 2 * frames; n++)
    model.send_directed(n % NUM_PORTS, PktEmptyFirstRow + (n / 2) % PktEmptyRows, classes[n%2], len);
  for (int p = 0; p < NUM_PORTS; p++) while (model.directed_pending(p)) @(posedge clk);
  while (s_axis_tvalid != '0) @(posedge clk);
  wait_ns(PktEmptySettleNs);

  // both classes starve onto the packet path
  foreach (classes[k]) begin
    model.starve_ns[classes[k]] = PktEmptyStarveNs;
    u_apb.write_ok(16'(RegClassBase + ClassStride * classes[k] + OffStarve), PktEmptyStarveNs);
  end
  drain(drain_limit_ns);
  sched_final_checks();
  pkt_check_two_classes(classes, quanta, len, frames, 2 * PktEmptyRows);
  rate_report_flows();
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

// PACKET PATH, ONE ROW
// Both classes in one row, one VOQ each, and only their quanta written. PRIO keeps its reset
// value, which the packet path does not use. Each flow of a VOQ comes from one port in turn, so
// every port feeds both VOQs. With more than one row in either class the rows of class 2 follow
// those of class 1, so no row holds both classes, and each class spreads its frames over its
// own rows in turn.
localparam int PktOneRow = 1;
localparam int PktOneQuantum = 128;
localparam int PktOneLen = 128;
localparam int PktOneFrames = 160;  // of each class
localparam int PktOneIdleCycles = 100;  // from the last ingress beat to the STARVE_NS writes
localparam int PktOneStarveNs = 300;

task automatic test_pkt_one_row();
  /*verilator no_inline_task*/
  int classes[2];
  int quanta[2];
  int rows[2];
  int first_row[2];
  int len;
  int frames;
  longint start_cycle;

  if (!$value$plusargs("pkt_quantum1=%d", quanta[0])) quanta[0] = PktOneQuantum;
  if (!$value$plusargs("pkt_quantum2=%d", quanta[1])) quanta[1] = PktOneQuantum;
  if (!$value$plusargs("pkt_len=%d", len)) len = PktOneLen;
  if (!$value$plusargs("pkt_frames=%d", frames)) frames = PktOneFrames;
  if (!$value$plusargs("pkt_rows1=%d", rows[0])) rows[0] = 1;
  if (!$value$plusargs("pkt_rows2=%d", rows[1])) rows[1] = 1;
  classes = '{1, 2};
  first_row[0] = PktOneRow;
  first_row[1] = (rows[0] == 1 && rows[1] == 1) ? PktOneRow : PktOneRow + rows[0];
  check(rows[0] >= 1 && rows[1] >= 1 && first_row[1] + rows[1] <= NUM_DESTS, $sformatf(
        "%0d and %0d rows do not fit in %0d destinations", rows[0], rows[1], NUM_DESTS));
  if (rows[0] < 1 || rows[1] < 1 || first_row[1] + rows[1] > NUM_DESTS) return;
  start_cycle = longint'(cycle);
  exact_drops = 1;
  check_drain_start = 0;
  expect_packet_path = 1;
  ends_with_drain = 0;
  foreach (classes[k])
    u_apb.write_ok(16'(RegClassBase + ClassStride * classes[k] + OffQuantum), 32'(quanta[k]));

  // the i-th frame of class 1 from port i, of class 2 from port i + 1
  for (int i = 0; i < frames; i++) begin
    model.send_directed(i % NUM_PORTS, first_row[0] + i % rows[0], classes[0], len);
    model.send_directed((i + 1) % NUM_PORTS, first_row[1] + i % rows[1], classes[1], len);
  end
  for (int p = 0; p < NUM_PORTS; p++) while (model.directed_pending(p)) @(posedge clk);
  while (s_axis_tvalid != '0) @(posedge clk);
  repeat (PktOneIdleCycles) @(posedge clk);

  // every VOQ starves onto the packet path
  foreach (classes[k]) begin
    model.starve_ns[classes[k]] = PktOneStarveNs;
    u_apb.write_ok(16'(RegClassBase + ClassStride * classes[k] + OffStarve), PktOneStarveNs);
  end
  drain(drain_limit_ns);
  sched_final_checks();
  pkt_check_two_classes(classes, quanta, len, frames, rows[0] + rows[1]);
  rate_report_flows();
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

// RECLAIM
// Every frame discarded at its end or earlier: error bit, runt or oversize.
task automatic test_rate_reclaim();
  /*verilator no_inline_task*/
  logic [31:0] free_cells;
  longint first_cycle;
  longint last_cycle;
  longint done_cycle;
  longint end_ns;
  longint cells_in;
  int deficit;
  real taken_per_cycle;
  real recover_per_cycle;

  ends_with_drain = 0;
  fork
    rate_watch_ready();
  join_none
  traffic.bad_pct = 100;
  traffic.allow_dest_error = (NUM_DESTS < (1 << DEST_W));
  traffic.len_min = MinFrame;
  traffic.len_max = MaxFrame;
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_DESTS - 1;
  rate_polling = 1;
  fork
    rate_poll_free();
  join_none
  foreach (traffic.enable[p]) begin
    traffic.load_pct[p] = 100;
    traffic.enable[p]   = 1;
  end
  wait_ns(traffic_ns);
  foreach (traffic.enable[p]) traffic.enable[p] = 0;
  @(posedge clk);
  while (s_axis_tvalid != '0) @(posedge clk);
  last_cycle   = longint'(cycle);
  rate_polling = 0;

  // FREE_CELLS back to NUM_CELLS
  read_reg(RegFreeCells, free_cells);
  deficit = NUM_CELLS - int'(free_cells);
  end_ns = longint'(timebase_ns) + RateRecoverNs;
  done_cycle = -1;
  while (done_cycle < 0 && longint'(timebase_ns) < end_ns) begin
    read_reg(RegFreeCells, free_cells);
    if (free_cells == NUM_CELLS) done_cycle = longint'(cycle);
  end
  check(done_cycle >= 0, $sformatf(
        "FREE_CELLS %0d of %0d %0d ns after the burst", free_cells, NUM_CELLS, RateRecoverNs));

  // cells the discarded frames would take if every cell found a buffer: an oversize frame is cut
  // at its 145th cell
  first_cycle = -1;
  cells_in = 0;
  foreach (model.frames[i])
    if (rate_in_run(i)) begin
      if (first_cycle < 0 || model.frames[i].arrive_first_cycle < first_cycle)
        first_cycle = model.frames[i].arrive_first_cycle;
      if (model.frames[i].fate != FATE_DROP_DEST)
        cells_in += cells_of((model.frames[i].len > MaxFrame) ? MaxFrame + 1 : model.frames[i].len);
    end
  taken_per_cycle = real'(cells_in) / real'(last_cycle - first_cycle);
  recover_per_cycle = (done_cycle > last_cycle && deficit > 0) ?
      real'(deficit) / real'(done_cycle - last_cycle) : 0.0;
  $display("cells offered by discarded frames: %0d, %.3f per cycle", cells_in, taken_per_cycle);
  $display("largest FREE_CELLS deficit during the burst: %0d cells over %0d reads",
           NUM_CELLS - rate_min_free, rate_poll_reads);
  $display(
      "deficit after the last beat: %0d cells, returned in %0d cycles, %.3f per cycle (no figure in the specification)",
      deficit, (done_cycle > last_cycle) ? done_cycle - last_cycle : 0, recover_per_cycle);

  // Above the free-count bound no cell may find the buffer short, so every discard has the
  // reason of its stimulus.
  exact_drops = (rate_min_free > rate_nobuf_bound());
  $display("lowest FREE_CELLS %0d, bound %0d, discard reasons checked exactly: %0d",
           rate_min_free, rate_nobuf_bound(), exact_drops);
  rate_report_discards();
  rate_report_nobuf();
  wait_ns(1000);
  final_checks();
  rate_report_ingress(0);
endtask

// Discard counters of every port, in the order of the register map
task automatic rate_report_discards();
  /*verilator no_inline_task*/
  logic [31:0] v;
  string line;
  for (int p = 0; p < NUM_PORTS; p++) begin
    line = $sformatf(
        "port %0d discards ERROR RUNT OVERSIZE DEST LOSSY_SOP LOSSY_MID HEADROOM NOBUF:", p);
    for (int r = 0; r < NUM_DROPS; r++) begin
      read_reg(RegPortCounters + 16'h40 * p + 16'h0C + 4 * r, v);
      line = $sformatf("%s %0d", line, v);
    end
    $display("%s", line);
  end
endtask

// NO-BUFFER DISCARDS OF GOOD FRAMES
// The test's own bound until the specification gives the condition: no good frame is discarded
// for no buffer while FREE_CELLS stays above 4 x NUM_PORTS x the cells of a maximum frame.
function automatic int rate_nobuf_bound();
  return 4 * NUM_PORTS * cells_of(MaxFrame);
endfunction

// Good frames in DROP_NOBUF, at least: what the counter holds beyond the bad frames that were
// not counted under their own reason, and the good frames lost beyond the other buffer reasons.
task automatic rate_report_nobuf();
  /*verilator no_inline_task*/
  logic [31:0] v;
  int drops[NUM_DROPS];
  int bad;
  int good_lost;
  int from_counter;
  int from_lost;
  int good_nobuf;
  int total;
  total = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    bad = 0;
    good_lost = 0;
    foreach (model.frames[i])
      if (model.frames[i].port == p && rate_in_run(i)) begin
        if (model.frames[i].fate == FATE_ELIGIBLE) good_lost += (model.frames[i].departures == 0);
        else bad++;
      end
    for (int r = 0; r < NUM_DROPS; r++) begin
      read_reg(RegPortCounters + 16'h40 * p + 16'h0C + 4 * r, v);
      drops[r] = int'(v);
    end
    from_counter = drops[7] - (bad - drops[0] - drops[1] - drops[2] - drops[3]);
    from_lost = good_lost - drops[4] - drops[5] - drops[6];
    good_nobuf = (from_counter > from_lost) ? from_counter : from_lost;
    if (good_nobuf < 0) good_nobuf = 0;
    total += good_nobuf;
    if (good_nobuf > 0)
      $display("port %0d: %0d good frames lost, DROP_NOBUF %0d, at least %0d good frames in it",
               p, good_lost, drops[7], good_nobuf);
  end
  $display("good frames in DROP_NOBUF: at least %0d, lowest FREE_CELLS %0d (bound %0d)", total,
           rate_min_free, rate_nobuf_bound());
  if (rate_min_free > rate_nobuf_bound())
    check(total == 0, $sformatf(
          "%0d good frames discarded for no buffer with FREE_CELLS at least %0d", total,
          rate_min_free));
endtask

// The errors test of the first list with the discard counters printed, for the sweep sizes
task automatic test_rate_errors();
  /*verilator no_inline_task*/
  configure_errors();
  traffic_test();
  ends_with_drain = 0;
  drain(drain_limit_ns);
  final_checks();
  rate_report_discards();
endtask

task automatic tests_rate(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "rate_line64": test_rate_line(MinFrame, MinFrame, 0, 1);
    "rate_line65": test_rate_line(MinFrame + 1, MinFrame + 1, 0, 1);
    "rate_line_mix": test_rate_line(MinFrame, MaxFrame, 0, 0);
    "rate_line_errors": test_rate_line(MinFrame, MaxFrame, RateBadPct, 0);
    "rate_line65_all": test_rate_line(MinFrame + 1, MinFrame + 1, 0, 0);
    "rate_slot64": test_rate_slot64();
    "rate_bank": test_rate_bank(0);
    "rate_bank65": test_rate_bank(1);
    "rate_packet_bound": test_rate_packet(MinFrame, RateQuantum, 0, 0);
    "rate_packet64": test_rate_packet(MinFrame, MinFrame, 1, 0);
    "rate_packet64_voq": test_rate_packet(MinFrame, MinFrame, 1, 1);
    "rate_reclaim": test_rate_reclaim();
    "pkt_small_quantum": test_pkt_small_quantum(256);
    "pkt_small_quantum64": test_pkt_small_quantum(64);
    "pkt_empty_rounds": test_pkt_empty_rounds();
    "pkt_one_row": test_pkt_one_row();
    "rate_errors": test_rate_errors();
    default: found = 1'b0;
  endcase
endtask
