// DISCARD AND RECLAIM TESTS

// DISCARD SETTINGS
localparam int DiscBusLoad = 1000;  // pacing credit never runs out, so frames go back to back
localparam int DiscHeldRow = 0;  // row of the lossy fill, closed until the drain
localparam int DiscRecoverNs = 20000;
localparam int DiscGoodNs = 5000;
localparam int DiscGoodLoad = 30;
localparam int DiscGoodLenMax = 2000;
localparam int DiscFillNs = 20000;  // bus rate from every port empties the shared pool in 13 us
localparam int DiscLosslessNs = 10000;
localparam int DiscSwitchCells = 4000;  // shared cells left when the lossless ports start
localparam int DiscGapNs = 10000;
localparam int DiscKindError = 0;
localparam int DiscKindRunt = 1;
localparam int DiscKindOversize = 2;
localparam int DiscKindLossyMid = 3;

// FREE_CELLS SAMPLES
longint disc_sample_cycle[$];
int disc_sample_free[$];
bit disc_polling;

task automatic disc_poll_free();
  /*verilator no_inline_task*/
  logic [31:0] free_cells;
  longint at;
  disc_sample_cycle.delete();
  disc_sample_free.delete();
  while (disc_polling) begin
    at = longint'(cycle);
    read_reg(RegFreeCells, free_cells);
    disc_sample_cycle.push_back(at);
    disc_sample_free.push_back(int'(free_cells));
    repeat (2) @(posedge clk);
  end
endtask

function automatic int disc_lowest_free();
  int lowest;
  lowest = NUM_CELLS;
  foreach (disc_sample_free[i]) if (disc_sample_free[i] < lowest) lowest = disc_sample_free[i];
  return lowest;
endfunction

function automatic int disc_highest_free();
  int highest;
  highest = 0;
  foreach (disc_sample_free[i]) if (disc_sample_free[i] > highest) highest = disc_sample_free[i];
  return highest;
endfunction

// First sample at or after a cycle
function automatic int disc_sample_at(longint at);
  foreach (disc_sample_cycle[i]) if (disc_sample_cycle[i] >= at) return i;
  return disc_sample_cycle.size() - 1;
endfunction

// Cells the stimulus writes from cycle from_cycle up to to_cycle. Cell n of a frame is complete
// at beat 2n+1 or at its last beat. An oversize frame stores 144 or 145 cells, depending on
// whether the beat that passes 9,216 bytes is written, so both counts are kept.
function automatic void disc_cells_written(input longint from_cycle, input longint to_cycle,
                                           output longint low, output longint high);
  int beats;
  int cells;
  longint at;
  low  = 0;
  high = 0;
  foreach (model.frames[i]) begin
    if (!rate_in_run(i) || model.frames[i].fate == FATE_DROP_DEST) continue;
    beats = (model.frames[i].len + BeatBytes - 1) / BeatBytes;
    cells = cells_of((model.frames[i].len > MaxFrame) ? MaxFrame + 1 : model.frames[i].len);
    for (int n = 0; n < cells; n++) begin
      at = model.frames[i].arrive_first_cycle + ((2 * n + 1 < beats) ? 2 * n + 1 : beats - 1);
      if (at < from_cycle || at >= to_cycle) continue;
      high++;
      if (n < cells_of(MaxFrame)) low++;
    end
  end
endfunction

// Fewest cells the block may still hold at a cycle. A frame's cells can go back only after its
// last beat, the first 9 cycles after it and then one a cycle, so a frame in progress holds every
// cell it has stored, and an ended one all but one for each cycle of its return so far. Only the
// cells complete before the last beat are counted, which every discarded frame stores whatever
// its reason.
localparam int DiscReturnStart = 9;
localparam int DiscLatePoints = 32;

function automatic longint disc_held_floor(input longint at);
  longint held;
  longint first_at;
  longint last_at;
  longint back;
  int cells;
  held = 0;
  foreach (model.frames[i]) begin
    if (!rate_in_run(i) || model.frames[i].fate == FATE_DROP_DEST) continue;
    first_at = model.frames[i].arrive_first_cycle;
    last_at  = model.frames[i].arrive_last_cycle;
    if (first_at < 0 || first_at >= at) continue;
    cells = cells_of((model.frames[i].len > MaxFrame) ? MaxFrame : model.frames[i].len) - 1;
    if (last_at >= 0 && last_at < at) begin
      back = at - last_at - DiscReturnStart;
      if (back < 0) back = 0;
      if (back < cells) held += cells - back;
    end else begin
      for (int n = 0; n < cells; n++) if (first_at + 2 * n + 1 < at) held++;
    end
  end
  return held;
endfunction

// PORTS AT BUS RATE
task automatic disc_start_ports(input bit apart);
  /*verilator no_inline_task*/
  foreach (traffic.enable[p]) begin
    traffic.load_pct[p] = DiscBusLoad;
    traffic.enable[p]   = 1;
    if (apart) @(posedge clk);
  end
endtask

task automatic disc_stop_ports();
  /*verilator no_inline_task*/
  foreach (traffic.enable[p]) traffic.enable[p] = 0;
  @(posedge clk);
  while (s_axis_tvalid != '0) @(posedge clk);
endtask

// Good traffic on the open circuits after a burst, then the drain and every end check
task automatic disc_good_traffic();
  /*verilator no_inline_task*/
  traffic.bad_pct = 0;
  traffic.bad_kind = -1;
  foreach (traffic.port_bad_pct[p]) traffic.port_bad_pct[p] = -1;
  foreach (traffic.port_classes[p]) traffic.port_classes[p] = -1;
  foreach (traffic.port_dest[p]) traffic.port_dest[p] = -1;
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = 1;
  traffic.len_min = MinFrame;
  traffic.len_max = DiscGoodLenMax;
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_PORTS - 1;
  foreach (traffic.enable[p]) begin
    traffic.load_pct[p] = DiscGoodLoad;
    traffic.enable[p]   = 1;
  end
  run_traffic(DiscGoodNs);
  drain(drain_limit_ns);
  final_checks();
endtask

// ALPHA 15 for the lossy classes, so that they take the whole shared pool
task automatic disc_lossy_alpha();
  /*verilator no_inline_task*/
  adm_shadow_from_model();
  for (int c = 0; c < NumClasses; c++) if (!adm_lossless[c]) adm_alpha[c] = 15;
  adm_write_shadows();
  adm_commit_now(0, "ALPHA 15 for the lossy classes");
endtask

function automatic int disc_lossy_mask();
  int mask;
  mask = 0;
  for (int c = 0; c < NumClasses; c++) if (!model.lossless[c]) mask |= 1 << c;
  return mask;
endfunction

function automatic int disc_lossless_mask();
  return disc_lossy_mask() ^ 8'hFF;
endfunction

task automatic disc_sum_drops(input int offset, output int total);
  /*verilator no_inline_task*/
  logic [31:0] v;
  total = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    read_reg(RegPortCounters + 16'h40 * p + 16'(offset), v);
    total += int'(v);
  end
endtask

// EVERY FRAME DISCARDED AT BUS RATE
// Error bit, runt or oversize frames from every port back to back, or lossy frames into a row
// that no circuit serves once the shared pool is empty. The return rate is the cells the
// stimulus wrote over the second half of the burst, less the growth of the FREE_CELLS deficit.
task automatic test_disc_reclaim();
  /*verilator no_inline_task*/
  int kind;
  int len;
  int apart;
  longint start_cycle;
  longint burst_start;
  longint burst_end;
  longint done_cycle;
  longint end_ns;
  longint written_low;
  longint written_high;
  longint window;
  int first;
  int last;
  int deficit_growth;
  longint held_first;
  longint held_last;
  longint late_first;
  longint late_last;
  longint late_peak_early;
  longint late_peak_late;
  int deficit_end;
  int lowest;
  int highest;
  int mid_drops;
  int sop_drops;
  int tolerance;
  real target;
  real returned;
  real recovered;
  logic [31:0] free_cells;

  if (!$value$plusargs("disc_kind=%d", kind)) kind = DiscKindError;
  if (!$value$plusargs("disc_len=%d", len)) len = MinFrame + 1;
  if (!$value$plusargs("disc_apart=%d", apart)) apart = 0;
  start_cycle = longint'(cycle);
  ends_with_drain = 0;
  fork
    rate_watch_ready();
  join_none

  // stimulus
  traffic.len_min = len;
  traffic.len_max = len;
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_DESTS - 1;
  if (kind == DiscKindLossyMid) begin
    disc_lossy_alpha();
    foreach (traffic.port_classes[p]) traffic.port_classes[p] = disc_lossy_mask();
    traffic.dest_lo = DiscHeldRow;
    traffic.dest_hi = DiscHeldRow;
  end else begin
    traffic.bad_pct  = 100;
    traffic.bad_kind = kind;
  end
  disc_polling = 1;
  fork
    disc_poll_free();
  join_none
  burst_start = longint'(cycle);
  disc_start_ports(apart);
  wait_ns(traffic_ns);
  burst_end = longint'(cycle);
  disc_stop_ports();
  disc_polling = 0;
  @(posedge clk);
  lowest  = disc_lowest_free();
  highest = disc_highest_free();
  rate_min_free = lowest;
  $display("burst: %0d cycles, %0d FREE_CELLS reads, lowest %0d, highest %0d", burst_end -
           burst_start, disc_sample_free.size(), lowest, highest);
  check(highest <= NUM_CELLS, $sformatf("FREE_CELLS %0d above NUM_CELLS during the burst", highest));

  // return rate over the second half of the burst
  first = disc_sample_at((burst_start + burst_end) / 2);
  last = disc_sample_cycle.size() - 1;
  window = disc_sample_cycle[last] - disc_sample_cycle[first];
  target = real'(NUM_PORTS) * 2.0 / 3.0;
  if (kind == DiscKindLossyMid) begin
    disc_sum_drops(PortDropMid, mid_drops);
    disc_sum_drops(PortDropSop, sop_drops);
    $display("lossy discards: %0d mid-frame, %0d at the first cell", mid_drops, sop_drops);
    $display("return rate: not measured, the admission decides how many cells each frame stores");
    check(mid_drops > 0, "no lossy frame discarded mid-frame");
  end else begin
    disc_cells_written(disc_sample_cycle[first], disc_sample_cycle[last], written_low,
                       written_high);
    deficit_growth = disc_sample_free[first] - disc_sample_free[last];
    returned = real'(written_low - deficit_growth) / real'(window);
    held_first = disc_held_floor(disc_sample_cycle[first]);
    held_last = disc_held_floor(disc_sample_cycle[last]);
    late_first = NUM_CELLS - disc_sample_free[first] - held_first;
    late_last = NUM_CELLS - disc_sample_free[last] - held_last;
    // peaks of each half of the window, from evenly spaced samples
    late_peak_early = 0;
    late_peak_late = 0;
    for (int k = 0; k < DiscLatePoints; k++) begin
      int at_sample;
      longint late;
      at_sample = first + (last - first) * k / (DiscLatePoints - 1);
      late = NUM_CELLS - disc_sample_free[at_sample] - disc_held_floor(disc_sample_cycle[at_sample]);
      if (k < DiscLatePoints / 2 && late > late_peak_early) late_peak_early = late;
      if (k >= DiscLatePoints / 2 && late > late_peak_late) late_peak_late = late;
    end
    // a read samples FREE_CELLS within a few cycles of its stamp, and the buffer lags the
    // stimulus by a pipeline, so each end of the window is uncertain by a few cycles of traffic
    tolerance = 16 * NUM_PORTS;
    $display("cells written over %0d cycles: %0d to %0d, %.3f a cycle", window, written_low,
             written_high, real'(written_high) / real'(window));
    $display(
        "cells returned: %.3f a cycle (target %.3f, NUM_PORTS x 2/3; deficit grew by %0d cells)",
        returned, target, deficit_growth);
    $display("cells held past their earliest return: %0d at the start of the window, %0d at the end (frames in progress and returns under way %0d and %0d)",
             late_first, late_last, held_first, held_last);
    $display("largest in the first half of the window %0d, in the second half %0d (%0d points)",
             late_peak_early, late_peak_late, DiscLatePoints);
    check(late_last - late_first <= tolerance + (written_high - written_low), $sformatf(
          "returns fall behind the discards: the cells held past their earliest return grew by %0d in %0d cycles",
          late_last - late_first, window));
    check(late_peak_late - late_peak_early <= tolerance + (written_high - written_low), $sformatf(
          "returns fall behind the discards: the largest number of cells held past their earliest return grew from %0d to %0d",
          late_peak_early, late_peak_late));
  end

  // every cell back
  if (kind == DiscKindLossyMid) rate_open_circuits();
  read_reg(RegFreeCells, free_cells);
  deficit_end = NUM_CELLS - int'(free_cells);
  end_ns = longint'(timebase_ns) + ((kind == DiscKindLossyMid) ? drain_limit_ns : DiscRecoverNs);
  done_cycle = -1;
  while (done_cycle < 0 && longint'(timebase_ns) < end_ns) begin
    read_reg(RegFreeCells, free_cells);
    check(free_cells <= NUM_CELLS, $sformatf("FREE_CELLS %0d above NUM_CELLS", free_cells));
    if (free_cells == NUM_CELLS) done_cycle = longint'(cycle);
  end
  check(done_cycle >= 0, $sformatf(
        "FREE_CELLS %0d of %0d after the burst", free_cells, NUM_CELLS));
  recovered = (done_cycle > burst_end && deficit_end > 0) ?
      real'(deficit_end) / real'(done_cycle - burst_end) : 0.0;
  $display("deficit at the end of the burst: %0d cells, back in %0d cycles (%.3f a cycle%s)",
           deficit_end, (done_cycle > burst_end) ? done_cycle - burst_end : 0, recovered,
           (kind == DiscKindLossyMid) ? ", most of them read out on the uplink" : "");

  // reasons are exact while the free count stays above the no-buffer bound
  exact_drops = (kind != DiscKindLossyMid) && (lowest > rate_nobuf_bound());
  if (kind != DiscKindLossyMid) rate_open_circuits();
  disc_good_traffic();
  rate_report_discards();
  rate_report_nobuf();
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

// ONE PORT OF ERRORED FRAMES AMONG LOSSLESS PORTS
// Port 0 sends errored frames of every class back to back. The other ports send lossless frames
// at line rate to every row, on the default rows with a 10 us slot without circuits in each
// round, so lossless backlogs are held across the gap under PFC.
task automatic test_disc_error_port();
  /*verilator no_inline_task*/
  int entries[NUM_PORTS];
  int slots;
  int dest;
  longint start_cycle;
  start_cycle = longint'(cycle);
  exact_drops = 1;
  ends_with_drain = 0;
  check_drain_start = 0;
  check_utilization = 0;
  fork
    rate_watch_ready();
  join_none
  traffic.xoff_delay_ns = adm_mac_delay();
  traffic.len_min = MinFrame;
  traffic.len_max = MaxFrame;
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_DESTS - 1;
  traffic.bad_kind = DiscKindError;
  traffic.port_bad_pct[0] = 100;
  traffic.port_classes[0] = 8'hFF;
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = 1;
  for (int p = 1; p < NUM_PORTS; p++) traffic.port_classes[p] = disc_lossless_mask();

  // default rows, then a slot with no circuit
  slots = (NUM_DESTS + NUM_PORTS - 1) / NUM_PORTS;
  for (int s = 0; s < slots; s++) begin
    for (int u = 0; u < NUM_PORTS; u++) begin
      dest = u * slots + ((s + u) % slots);
      entries[u] = (dest < NUM_DESTS) ? dest : -1;
    end
    u_optical.program_slot(s, slot_ns, entries);
  end
  foreach (entries[u]) entries[u] = -1;
  u_optical.program_slot(slots, DiscGapNs, entries);
  slots_in_schedule = slots + 1;
  u_optical.program_schedule(slots + 1, longint'(timebase_ns) + 1000, 100);
  u_optical.commit(CommitSchedule);

  rate_polling = 1;
  fork
    rate_poll_free();
  join_none
  foreach (traffic.enable[p]) begin
    traffic.load_pct[p] = (p == 0) ? DiscBusLoad : 100;
    traffic.enable[p]   = 1;
  end
  run_traffic(traffic_ns);
  rate_polling = 0;
  drain(drain_limit_ns);
  final_checks();
  rate_report_ingress(0);
  rate_report_discards();
  rate_report_nobuf();
  $display("lossless frames lost: %0d (target 0)", adm_lossless_lost());
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

// LOSSY DISCARDS MID-FRAME WHILE LOSSLESS FRAMES ARRIVE
// Every port fills the buffer with lossy frames to a row no circuit serves. Shortly before the
// shared pool is empty, half the ports switch to lossless frames at line rate, which go on for
// the MAC delay after the floor asserts XOFF and so arrive with the pool empty. The other half
// go on at bus rate, so lossy frames keep being cut mid-frame and returned meanwhile.
task automatic test_disc_lossy_lossless();
  /*verilator no_inline_task*/
  longint start_cycle;
  longint switch_cycle;
  longint empty_cycle;
  longint end_ns;
  int reserved;
  int mid_before;
  int mid_after;
  int headroom_drops;
  int lossless_sent;
  int lossless_late;
  logic [31:0] v;
  start_cycle = longint'(cycle);
  ends_with_drain = 0;
  check_drain_start = 0;
  fork
    rate_watch_ready();
  join_none
  disc_lossy_alpha();
  traffic.xoff_delay_ns = adm_mac_delay();
  traffic.len_min = MinFrame;
  traffic.len_max = MaxFrame;
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = 1;
  reserved = NUM_CELLS - model.shared_pool();

  // fill until about 1 us of bus-rate cells is left in the shared pool
  foreach (traffic.port_dest[p]) begin
    traffic.port_dest[p] = DiscHeldRow;
    traffic.port_classes[p] = disc_lossy_mask();
  end
  disc_start_ports(0);
  end_ns = longint'(timebase_ns) + DiscFillNs;
  v = NUM_CELLS;
  while (int'(v) > reserved + DiscSwitchCells && longint'(timebase_ns) < end_ns)
    read_reg(RegFreeCells, v);
  check(int'(v) <= reserved + DiscSwitchCells, $sformatf(
        "FREE_CELLS %0d after %0d ns of lossy fill", v, DiscFillNs));

  // lossless on the upper half of the ports, at line rate to their own uplink's row
  switch_cycle = longint'(cycle);
  disc_sum_drops(PortDropMid, mid_before);
  for (int p = NUM_PORTS / 2; p < NUM_PORTS; p++) begin
    traffic.port_dest[p] = p;
    traffic.port_classes[p] = disc_lossless_mask();
    traffic.load_pct[p] = 100;
  end
  disc_polling = 1;
  fork
    disc_poll_free();
  join_none
  wait_ns(DiscLosslessNs);
  disc_polling = 0;
  disc_sum_drops(PortDropMid, mid_after);
  disc_sum_drops(PortDropHeadroom, headroom_drops);

  // lossless frames that started with the shared pool already empty
  empty_cycle = -1;
  foreach (disc_sample_free[i])
    if (empty_cycle < 0 && disc_sample_free[i] <= reserved + 4 * NUM_PORTS)
      empty_cycle = disc_sample_cycle[i];
  lossless_sent = 0;
  lossless_late = 0;
  foreach (model.frames[i])
    if (rate_in_run(i) && model.lossless[model.frames[i].cls]) begin
      lossless_sent++;
      if (empty_cycle >= 0 && model.frames[i].arrive_first_cycle >= empty_cycle) lossless_late++;
    end
  $display("lossy fill: %0d cycles, lossy frames cut mid-frame before the switch: %0d", switch_cycle -
           start_cycle, mid_before);
  $display("shared pool empty from cycle %0d, lowest FREE_CELLS %0d (reserved %0d)", empty_cycle,
           disc_lowest_free(), reserved);
  $display("lossless frames: %0d sent, %0d started with the pool empty, DROP_HEADROOM %0d",
           lossless_sent, lossless_late, headroom_drops);
  $display("lossy frames cut mid-frame while lossless frames arrive: %0d", mid_after - mid_before);
  check(empty_cycle >= 0, "the shared pool never emptied");
  check(lossless_late > 0, "no lossless frame started with the shared pool empty");
  check(mid_after > mid_before, "no lossy frame cut mid-frame while lossless frames arrive");

  // circuits open, lossy ports stop, lossless go on a while
  for (int p = 0; p < NUM_PORTS / 2; p++) traffic.enable[p] = 0;
  rate_open_circuits();
  run_traffic(DiscGoodNs);
  drain(drain_limit_ns);
  rate_min_free = disc_lowest_free();
  final_checks();
  rate_report_discards();
  rate_report_nobuf();
  $display("lossless frames lost: %0d (target 0)", adm_lossless_lost());
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

task automatic tests_discard(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "disc_reclaim": test_disc_reclaim();
    "disc_error_port": test_disc_error_port();
    "disc_lossy_lossless": test_disc_lossy_lossless();
    default: found = 1'b0;
  endcase
endtask
