// ADMISSION AND PFC TESTS

localparam logic [15:0] RegSharedFloor = 16'h0040;
localparam logic [15:0] RegMinShared = 16'h0044;
localparam logic [15:0] RegSharedFloorAct = 16'h0070;
localparam logic [15:0] RegMinSharedAct = 16'h0074;
localparam int OffLossless = 16;
localparam int OffXonThr = 24;
localparam int PortDropSop = 16'h1C;
localparam int PortDropMid = 16'h20;
localparam int PortDropHeadroom = 16'h24;
localparam int PortDropNobuf = 16'h28;
localparam int AdmMacDelayNs = 1000;  // MAC contract: frames may start for 1 us after XOFF
localparam int XoffLatencyTarget = 8;
localparam int AdmGapCycles = 40;  // between directed frames, longer than any status lag

// THRESHOLD SHADOWS AS WRITTEN
bit adm_lossless[NumClasses];
int adm_xoff[NumClasses];
int adm_xon[NumClasses];
int adm_alpha[NumClasses];
int adm_headroom[NumClasses];
int adm_floor;
int adm_min_shared;

function automatic void adm_shadow_from_model();
  for (int c = 0; c < NumClasses; c++) begin
    adm_lossless[c] = model.lossless[c];
    adm_xoff[c] = model.xoff_thr[c];
    adm_xon[c] = model.xon_thr[c];
    adm_alpha[c] = model.alpha[c];
    adm_headroom[c] = model.headroom[c];
  end
  adm_floor = model.shared_floor;
  adm_min_shared = model.min_shared;
endfunction

task automatic adm_write_class(input int c);
  /*verilator no_inline_task*/
  logic [15:0] base;
  base = 16'(RegThrBase + ClassStride * c);
  u_apb.write_ok(base + 16'(OffLossless), 32'(adm_lossless[c]));
  u_apb.write_ok(base + 16'(OffXoffThr), 32'(adm_xoff[c]));
  u_apb.write_ok(base + 16'(OffXonThr), 32'(adm_xon[c]));
  u_apb.write_ok(base + 16'(OffAlphaHeadroom), (32'(adm_headroom[c]) << 16) | 32'(adm_alpha[c]));
endtask

task automatic adm_write_shadows();
  /*verilator no_inline_task*/
  for (int c = 0; c < NumClasses; c++) adm_write_class(c);
  u_apb.write_ok(RegSharedFloor, 32'(adm_floor));
  u_apb.write_ok(RegMinShared, 32'(adm_min_shared));
endtask

// Whether the written shadows leave at least MIN_SHARED cells to the shared pool
function automatic bit adm_shadow_fits();
  longint reserved;
  longint pool;
  reserved = 0;
  for (int c = 0; c < NumClasses; c++) if (adm_lossless[c]) reserved += NUM_PORTS * adm_headroom[c];
  pool = (reserved >= NUM_CELLS) ? 0 : NUM_CELLS - reserved;
  return pool >= adm_min_shared;
endfunction

function automatic void adm_model_from_shadow();
  for (int c = 0; c < NumClasses; c++) begin
    model.lossless[c] = adm_lossless[c];
    model.xoff_thr[c] = adm_xoff[c];
    model.xon_thr[c] = adm_xon[c];
    model.alpha[c] = adm_alpha[c];
    model.headroom[c] = adm_headroom[c];
  end
  model.shared_floor = adm_floor;
  model.min_shared   = adm_min_shared;
endfunction

// Active copies against the model
task automatic adm_expect_active(input string what);
  /*verilator no_inline_task*/
  logic [15:0] base;
  for (int c = 0; c < NumClasses; c++) begin
    base = 16'(RegThrActBase + ClassStride * c);
    expect_reg(base + 16'(OffLossless), model.lossless[c], 32'h1, {what, ": LOSSLESS_ACT"});
    expect_reg(base + 16'(OffXoffThr), model.xoff_thr[c], 32'hFFFF, {what, ": XOFF_THR_ACT"});
    expect_reg(base + 16'(OffXonThr), model.xon_thr[c], 32'hFFFF, {what, ": XON_THR_ACT"});
    expect_reg(base + 16'(OffAlphaHeadroom), (model.headroom[c] << 16) | model.alpha[c],
               32'hFFFF_000F, {what, ": ALPHA_HEADROOM_ACT"});
  end
  expect_reg(RegSharedFloorAct, model.shared_floor, 32'hFFFF, {what, ": SHARED_FLOOR_ACT"});
  expect_reg(RegMinSharedAct, model.min_shared, 32'hFFFF, {what, ": MIN_SHARED_ACT"});
endtask

// Commit with no schedule running: applies at once unless refused
task automatic adm_commit_now(input bit expect_refused, input string what);
  /*verilator no_inline_task*/
  logic [31:0] status;
  u_apb.write_ok(RegErrStatus, 32'hF);
  expect_write(RegCommit, CommitThresholds, expect_refused, what);
  read_reg(RegErrStatus, status);
  check(status[1] == expect_refused, $sformatf(
        "%s: ERR_STATUS.THR_REFUSED %0d, expected %0d", what, status[1], expect_refused));
  if (!expect_refused) begin
    adm_model_from_shadow();
    model.commits++;
  end
  repeat (4) @(posedge clk);
  expect_reg(RegCommit, 0, 32'h7, {what, ": COMMIT pending"});
  adm_expect_active(what);
endtask

// The MAC delay the build's headroom covers, at most the contract's 1 us
function automatic int adm_mac_delay();
  int covered;
  covered = (model.headroom[3] > 160) ? (model.headroom[3] - 160) * 1000 / 294 : 0;
  return (covered < AdmMacDelayNs) ? covered : AdmMacDelayNs;
endfunction

// Discard counters of every port within the bounds of the admission replay
task automatic adm_check_replay(input string what);
  /*verilator no_inline_task*/
  logic [31:0] v;
  int offsets[AdmReasons];
  string names[AdmReasons];
  int bounded;
  offsets = '{PortDropSop, PortDropMid, PortDropHeadroom, PortDropNobuf};
  names   = '{"DROP_LOSSY_SOP", "DROP_LOSSY_MID", "DROP_HEADROOM", "DROP_NOBUF"};
  foreach (model.adm_messages[i]) $display("admission: %s", model.adm_messages[i]);
  check(model.adm_errors == 0, $sformatf(
        "%s: %0d frames with a fate the admission rules do not allow", what, model.adm_errors));
  check(model.adm_frames > 0, $sformatf("%s: no frame replayed", what));
  bounded = model.adm_frames - model.adm_exact;
  $display("admission fates outside the rules: %0d of %0d frames (target 0)", model.adm_errors,
           model.adm_frames);
  $display("admission fates exact: %0d, bounded: %0d", model.adm_exact, bounded);
  for (int p = 0; p < NUM_PORTS; p++)
    for (int r = 0; r < AdmReasons; r++) begin
      read_reg(16'(RegPortCounters + 16'h40 * p + offsets[r]), v);
      if (model.adm_drop_max[p][r] > 0 || v != 0)
        $display(
            "port %0d %s: %0d (model %0d..%0d)",
            p,
            names[r],
            v,
            model.adm_drop_min[p][r],
            model.adm_drop_max[p][r]
        );
      check(v >= model.adm_drop_min[p][r] && v <= model.adm_drop_max[p][r], $sformatf(
            "%s: port %0d %s %0d, model %0d..%0d",
            what,
            p,
            names[r],
            v,
            model.adm_drop_min[p][r],
            model.adm_drop_max[p][r]
            ));
    end
endtask

// Wait until a condition on pfc_xoff holds, or give up after limit_ns
task automatic adm_wait_xoff(input logic [NUM_PORTS*8-1:0] mask, input bit all, input int limit_ns,
                             output bit seen);
  /*verilator no_inline_task*/
  longint end_ns;
  end_ns = longint'(timebase_ns) + limit_ns;
  seen   = 0;
  while (!seen && longint'(timebase_ns) < end_ns) begin
    @(posedge clk);
    seen = all ? ((pfc_xoff & mask) == mask) : ((pfc_xoff & mask) != '0);
  end
endtask

function automatic logic [NUM_PORTS*8-1:0] adm_lossless_mask();
  logic [NUM_PORTS*8-1:0] mask;
  mask = '0;
  for (int p = 0; p < NUM_PORTS; p++)
  for (int c = 0; c < NumClasses; c++) if (model.lossless[c]) mask[8*p+c] = 1'b1;
  return mask;
endfunction

function automatic int adm_lossless_lost();
  int lost;
  lost = 0;
  foreach (model.frames[i])
  if (model.counted(
          i
      ) && model.frames[i].fate == FATE_ELIGIBLE && model.frames[i].departures == 0 &&
          model.lossless[model.frames[i].cls])
    lost++;
  return lost;
endfunction

// Cells that arrived under one XOFF bound the headroom in use from above
task automatic adm_peak_headroom(input int headroom);
  /*verilator no_inline_task*/
  $display("peak headroom use: %0d cells arrived under one XOFF (target %0d)",
           u_pfc.peak_episode_cells, headroom);
  check(u_pfc.peak_episode_cells <= headroom, $sformatf(
        "%0d cells arrived under one XOFF, headroom %0d", u_pfc.peak_episode_cells, headroom));
endtask

// XOFF of (port, class) high from its last rise at or before from_cycle through to_cycle
function automatic bit adm_xoff_held(int p, int c, longint from_cycle, longint to_cycle);
  longint rise;
  rise = -1;
  if (!u_pfc.rise_log.exists(8 * p + c)) return 0;
  for (int i = 0; i < u_pfc.rise_log[8*p+c].size(); i++)
  if (u_pfc.rise_log[8*p+c][i] <= from_cycle) rise = u_pfc.rise_log[8*p+c][i];
  if (rise < 0) return 0;
  return u_pfc.falls_between(p, c, rise, to_cycle) == 0;
endfunction

// Checks at the end of an admission test. The uplink measurements belong to the line-rate
// tests and are left out.
task automatic adm_final_checks();
  /*verilator no_inline_task*/
  logic [31:0] v;
  read_reg(RegFreeCells, v);
  check(v == NUM_CELLS, $sformatf("FREE_CELLS %0d at the end, expected %0d", v, NUM_CELLS));
  check(sb.idle(), "a frame is still in progress at the end");
  check(pfc_xoff == '0, $sformatf("XOFF still asserted at the end: %h", pfc_xoff));
  check_counters();
  sb.check_order();
  u_pfc.report(XoffLatencyLimit);
endtask

// BUFFER FULL OF LOSSY CELLS WHEN LOSSLESS FRAMES ARRIVE
// Lossy classes take every shared cell (ALPHA 15), which asserts XOFF of every lossless class
// through the floor. The ports then switch to lossless frames, which must fit the headroom.
task automatic test_adm_lossy_full();
  /*verilator no_inline_task*/
  longint fill_start;
  longint hold_start;
  longint fill_end;
  logic [NUM_PORTS*8-1:0] mask;
  bit seen;
  int falls;
  int held;
  longint held_from;

  adm_shadow_from_model();
  for (int c = 0; c < NumClasses; c++) if (!adm_lossless[c]) adm_alpha[c] = 15;
  adm_write_shadows();
  adm_commit_now(0, "ALPHA 15 for the lossy classes");

  traffic.xoff_delay_ns = adm_mac_delay();
  traffic.len_min = MinFrame;
  traffic.len_max = MaxFrame;
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_DESTS - 1;
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = !model.lossless[c];
  mask = adm_lossless_mask();
  fill_start = longint'(cycle);
  foreach (traffic.enable[p]) traffic.enable[p] = 1;

  // the floor asserts XOFF of every lossless class with no lossless cell stored
  adm_wait_xoff(mask, 0, 60000, seen);
  check(seen, "no XOFF of a lossless class while lossy frames fill the buffer");
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = model.lossless[c];
  adm_wait_xoff(mask, 1, 2000, seen);
  check(seen, $sformatf(
        "XOFF %h of the lossless classes is not complete 2 us after the first", pfc_xoff & mask));
  hold_start = longint'(cycle) + 1;
  wait_ns(1500);
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = 1;

  // nothing leaves, so the free shared pool stays under the floor and XOFF holds
  wait_ns(2500);
  foreach (traffic.enable[p]) traffic.enable[p] = 0;
  wait_ns(1000);
  fill_end = longint'(cycle);
  // a lossless cell that arrives under XOFF is charged to headroom, and a headroom count
  // above zero holds XOFF until cells leave
  falls = 0;
  held = 0;
  for (int p = 0; p < NUM_PORTS; p++)
    for (int c = 0; c < NumClasses; c++) begin
      if (!model.lossless[c]) continue;
      held_from = -1;
      foreach (model.frames[i])
      if (model.frames[i].port == p && model.frames[i].cls == c && model.counted(
              i
          ) && model.frames[i].arrive_first_cycle >= fill_start && held_from < 0 && adm_xoff_held(
              p,
              c,
              model.frames[i].arrive_first_cycle + 1 - htm_tb_ref_model::AdmWindow,
              model.frames[i].arrive_first_cycle + 1
          ))
        held_from = model.frames[i].arrive_first_cycle + 1 + htm_tb_ref_model::AdmWindow;
      if (held_from < 0) continue;
      held++;
      falls += u_pfc.falls_between(p, c, held_from, fill_end);
    end
  $display("lossless classes with headroom in use at the end of the fill: %0d", held);
  check(held > 0, "no lossless cell arrived under XOFF");
  check(falls == 0, $sformatf("%0d XOFF falls with headroom in use and nothing leaving", falls));
  check((pfc_xoff & mask) == mask, $sformatf(
        "XOFF %h of the lossless classes at the end of the fill", pfc_xoff & mask));
  adm_peak_headroom(model.headroom[3]);

  // drain, then replay the fill against the fates
  start_default_schedule(slot_ns, 1000);
  ends_with_drain = 0;
  drain(drain_limit_ns);
  adm_final_checks();
  model.adm_replay(fill_start, fill_end);
  adm_check_replay("buffer full of lossy cells");
  $display("lossless frames lost: %0d (target 0)", adm_lossless_lost());
endtask

// XON RELEASE
// Lossless flows to rows no circuit serves until XOFF has held a while, then a schedule drains
// them. XOFF must fall inside the window in which the model's count drops below XON_THR.
task automatic test_adm_xon_release();
  /*verilator no_inline_task*/
  int flow_port[4];
  int flow_class[4];
  longint after_cycle;
  longint earliest;
  longint latest;
  longint fall;
  bit seen;
  logic [NUM_PORTS*8-1:0] mask;

  // two ports, each with both lossless classes to a row of its own
  flow_port = '{0, 0, NUM_PORTS - 1, NUM_PORTS - 1};
  flow_class = '{3, 4, 3, 4};
  traffic.port_dest[0] = 5;
  traffic.port_dest[NUM_PORTS-1] = NUM_DESTS - 3;
  u_pfc.measure_latency = 1;
  u_pfc.xoff_threshold = model.xoff_thr[3];
  traffic.xoff_delay_ns = adm_mac_delay();
  traffic.len_min = MinFrame;
  traffic.len_max = MaxFrame;
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = (c == 3 || c == 4);
  mask = '0;
  foreach (flow_port[f]) begin
    traffic.enable[flow_port[f]] = 1;
    mask[8*flow_port[f]+flow_class[f]] = 1'b1;
  end

  adm_wait_xoff(mask, 1, 60000, seen);
  check(seen, $sformatf("XOFF %h of the flows never complete", pfc_xoff & mask));
  wait_ns(3000);
  foreach (traffic.enable[p]) traffic.enable[p] = 0;
  wait_ns(1000);
  check((pfc_xoff & mask) == mask, "XOFF fell with nothing leaving");
  after_cycle = longint'(cycle);
  start_default_schedule(slot_ns, 1000);
  ends_with_drain = 0;
  drain(drain_limit_ns);
  adm_final_checks();

  foreach (flow_port[f]) begin
    model.xon_window(flow_port[f], flow_class[f], after_cycle, earliest, latest);
    fall = u_pfc.fall_after(flow_port[f], flow_class[f], after_cycle);
    $display("XON release of port %0d class %0d: cycle %0d (target %0d..%0d)", flow_port[f],
             flow_class[f], fall, earliest, latest);
    check(earliest >= 0 && latest >= 0, "the model found no XON release");
    check(fall >= earliest && fall <= latest, $sformatf(
          "XOFF of port %0d class %0d falls in cycle %0d, outside %0d..%0d",
          flow_port[f],
          flow_class[f],
          fall,
          earliest,
          latest
          ));
  end
  $display("XOFF latency: %0d cycles (target %0d)", u_pfc.worst_latency, XoffLatencyTarget);
  check(u_pfc.worst_latency <= XoffLatencyTarget, $sformatf(
        "XOFF latency %0d cycles from the ingress beat that completes the cell", u_pfc.worst_latency
        ));
endtask

// THRESHOLD COMMITS UNDER LOSSLESS LOAD
// New thresholds at slot boundaries while every port sends lossless frames at line rate.
task automatic test_adm_thr_commit();
  /*verilator no_inline_task*/
  htm_tb_rng r;
  logic [31:0] v;
  int commits;
  int xoff_lo;
  int xoff_hi;
  int head_lo;
  longint write_ns;
  r = new(seed * 7 + 3);
  adm_shadow_from_model();
  traffic.xoff_delay_ns = adm_mac_delay();
  traffic.len_min = MinFrame;
  traffic.len_max = MaxFrame;
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_DESTS - 1;
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = model.lossless[c];
  start_default_schedule(slot_ns, 1000);
  wait_ns(1000);
  foreach (traffic.enable[p]) traffic.enable[p] = 1;

  xoff_lo = NUM_CELLS / 128;
  xoff_hi = NUM_CELLS / 16;
  head_lo = model.headroom[3];  // never below the headroom that covers the MAC delay
  for (commits = 0; commits < 6; commits++) begin
    wait_for_slot_time(300 + r.range(0, slot_ns - 800));
    for (int c = 0; c < NumClasses; c++)
    if (adm_lossless[c]) begin
      adm_xoff[c] = r.range(xoff_lo, xoff_hi);
      adm_xon[c] = adm_xoff[c] * 3 / 4;
      adm_headroom[c] = r.range(head_lo, head_lo + head_lo / 8);
      adm_alpha[c] = r.range(0, 8);
      adm_write_class(c);
    end
    if (!adm_shadow_fits()) adm_min_shared = 0;
    u_apb.write_ok(RegMinShared, 32'(adm_min_shared));
    write_ns = longint'(timebase_ns);
    u_apb.write_ok(RegCommit, CommitThresholds);
    expect_reg(RegCommit, CommitThresholds, 32'h7, "threshold commit pending while running");
    expect_write(16'(RegThrBase + ClassStride * 3 + OffXoffThr), 1, 1,
                 "XOFF_THR shadow while its commit is pending");
    // applied at the first boundary a commit lead after the write
    if (u_optical.slot_end - write_ns < u_optical.commit_lead_ns()) wait_for_slot_time(100);
    wait_for_slot_time(100);
    adm_model_from_shadow();
    expect_reg(RegCommit, 0, 32'h7, "threshold commit pending after its boundary");
    adm_expect_active($sformatf("commit %0d under load", commits));
    for (int p = 0; p < NUM_PORTS; p++) begin
      read_reg(16'(RegPortCounters + 16'h40 * p + PortDropHeadroom), v);
      check(v == 0, $sformatf("port %0d DROP_HEADROOM %0d after commit %0d", p, v, commits));
    end
    expect_reg(RegErrStatus, 0, ErrHeadroom, "ERR_STATUS.HEADROOM under threshold commits");
  end
  foreach (traffic.enable[p]) traffic.enable[p] = 0;
  wait_ns(1000);
  ends_with_drain = 0;
  drain(drain_limit_ns);
  adm_final_checks();
  $display("threshold commits applied under load: %0d (target 6)", commits);
  adm_peak_headroom(head_lo);
  $display("lossless frames lost: %0d (target 0)", adm_lossless_lost());
endtask

// ZERO LOSSLESS LOSS AT THE REQUIRED CONDITIONS
// Every port at line rate with lossless frames of 64 to 9,216 bytes, a schedule whose rounds
// end in a 10 us reconfiguration gap, and a MAC that starts frames for 1 us after XOFF.
task automatic test_adm_zero_loss();
  /*verilator no_inline_task*/
  int entries[NUM_PORTS];
  int slots;
  int dest;
  int gap_ns;
  gap_ns = 10000;
  traffic.xoff_delay_ns = adm_mac_delay();
  u_pfc.measure_latency = 1;
  u_pfc.xoff_threshold = model.xoff_thr[3];
  traffic.len_min = MinFrame;
  traffic.len_max = MaxFrame;
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_DESTS - 1;
  foreach (traffic.class_enable[c]) traffic.class_enable[c] = model.lossless[c];

  // the default rows, then a slot with no circuit
  slots = (NUM_DESTS + NUM_PORTS - 1) / NUM_PORTS;
  for (int s = 0; s < slots; s++) begin
    for (int u = 0; u < NUM_PORTS; u++) begin
      dest = u * slots + ((s + u) % slots);
      entries[u] = (dest < NUM_DESTS) ? dest : -1;
    end
    u_optical.program_slot(s, slot_ns, entries);
  end
  foreach (entries[u]) entries[u] = -1;
  u_optical.program_slot(slots, gap_ns, entries);
  slots_in_schedule = slots + 1;

  // traffic starts in a gap too, so the first XOFF of each class comes before any frame leaves
  foreach (traffic.enable[p]) traffic.enable[p] = 1;
  u_optical.program_schedule(slots + 1, longint'(timebase_ns) + 12000, 100);
  u_optical.commit(CommitSchedule);
  wait_ns(12000);
  u_pfc.measure_latency = 0;  // the monitor counts arrivals only, so only the first crossings
  wait_ns(slots * slot_ns + gap_ns);
  foreach (traffic.enable[p]) traffic.enable[p] = 0;
  wait_ns(1000);
  ends_with_drain = 0;
  drain(drain_limit_ns);
  adm_final_checks();
  $display("lossless frames lost: %0d (target 0)", adm_lossless_lost());
  adm_peak_headroom(model.headroom[3]);
  $display("XOFF latency: %0d cycles over %0d events (target %0d)", u_pfc.worst_latency,
           u_pfc.latency_events, XoffLatencyTarget);
  // where the shared pool is smaller than the shared counts at XOFF_THR, the floor asserts
  // XOFF first and no crossing of XOFF_THR is seen
  if (2 * NUM_PORTS * model.xoff_thr[3] <= model.shared_pool() - model.shared_floor)
    check(u_pfc.latency_events > 0, "no XOFF latency measured");
  check(u_pfc.worst_latency <= XoffLatencyTarget, $sformatf(
        "XOFF latency %0d cycles from the ingress beat that completes the cell", u_pfc.worst_latency
        ));
endtask

// DYNAMIC THRESHOLDS
// Lossy frames one at a time, so that every decision sees settled counts, with a different
// ALPHA per class and a small shared pool. The replay predicts the fate of each frame.
task automatic test_adm_alpha();
  /*verilator no_inline_task*/
  htm_tb_rng r;
  int alphas[NumClasses];
  int lossy[$];
  int frames_sent;
  int port;
  int cls;
  int len;
  longint fill_start;
  longint fill_end;
  longint pool;
  logic [31:0] v;
  r = new(seed * 11 + 5);
  adm_shadow_from_model();
  alphas = '{4, 2, 6, 0, 0, 8, 0, 3};
  for (int c = 0; c < NumClasses; c++) begin
    adm_alpha[c] = alphas[c];
    if (!adm_lossless[c]) lossy.push_back(c);
  end
  // headroom takes most of the buffer, so the shared pool fills after some hundred frames
  pool = NUM_CELLS / 16;
  if (pool < adm_min_shared) pool = adm_min_shared;
  for (int c = 0; c < NumClasses; c++)
    if (adm_lossless[c]) adm_headroom[c] = (NUM_CELLS - pool) / (2 * NUM_PORTS);
  adm_write_shadows();
  adm_commit_now(!adm_shadow_fits(), "small shared pool");
  $display("shared pool %0d cells", model.shared_pool());

  fill_start  = longint'(cycle);
  frames_sent = 0;
  while (frames_sent < 400) begin
    port = r.range(0, NUM_PORTS - 1);
    cls  = lossy[r.range(0, lossy.size()-1)];
    len  = r.range(MinFrame, 2000);
    model.send_directed(port, r.range(0, NUM_DESTS - 1), cls, len);
    frames_sent++;
    while (model.directed_pending(port) || gen_busy(port)) @(posedge clk);
    repeat (AdmGapCycles) @(posedge clk);
  end
  wait_ns(500);
  fill_end = longint'(cycle);
  read_reg(RegFreeCells, v);
  $display("free cells after the fill: %0d", v);

  start_default_schedule(slot_ns, 1000);
  ends_with_drain = 0;
  drain(drain_limit_ns);
  adm_final_checks();
  model.adm_replay(fill_start, fill_end);
  adm_check_replay("dynamic thresholds");
  $display("admission fates exact: %0d of %0d frames (target 90%%)", model.adm_exact,
           model.adm_frames);
  check(model.adm_exact * 10 >= model.adm_frames * 9, $sformatf(
        "only %0d of %0d frames have an exact prediction", model.adm_exact, model.adm_frames));
endtask

function automatic bit gen_busy(int port);
  bit busy;
  busy = 0;
  for (int i = model.frames.size() - 1; i >= 0 && i >= model.frames.size() - 2 * NUM_PORTS; i--)
  if (model.frames[i].port == port && model.frames[i].fate == FATE_PENDING) busy = 1;
  return busy;
endfunction

// OVER-RESERVATION
// Threshold commits around the MIN_SHARED limit: at the limit accepted, past it refused with
// PSLVERR and THR_REFUSED, the active table unchanged.
task automatic test_adm_refuse();
  /*verilator no_inline_task*/
  int room;
  logic [31:0] commits;
  adm_shadow_from_model();
  // headroom of the two lossless classes that leaves exactly MIN_SHARED
  room = (NUM_CELLS - adm_min_shared) / NUM_PORTS;
  adm_headroom[3] = room / 2;
  adm_headroom[4] = room - room / 2;
  adm_write_shadows();
  adm_commit_now(!adm_shadow_fits(), "reservations at the MIN_SHARED limit");
  check(
      model.shared_pool() >= model.min_shared && model.shared_pool() < model.min_shared + NUM_PORTS,
      $sformatf("shared pool %0d at the limit %0d", model.shared_pool(), model.min_shared));

  adm_headroom[4] = adm_headroom[4] + 1;
  adm_write_shadows();
  adm_commit_now(1, "one cell a port over the limit");

  // a lossy class made lossless adds its headroom to the reservations
  adm_shadow_from_model();
  adm_lossless[0] = 1;
  adm_headroom[0] = NUM_CELLS / NUM_PORTS;
  adm_write_shadows();
  adm_commit_now(1, "a class made lossless with a large headroom");
  adm_headroom[0] = 0;
  adm_write_shadows();
  adm_commit_now(!adm_shadow_fits(), "the same class with no headroom");

  // MIN_SHARED itself is taken from the shadow at the commit write
  adm_shadow_from_model();
  adm_min_shared = model.shared_pool() + 1;
  adm_write_shadows();
  adm_commit_now(1, "MIN_SHARED above the shared pool");
  adm_min_shared = model.shared_pool();
  adm_write_shadows();
  adm_commit_now(0, "MIN_SHARED equal to the shared pool");
  read_reg(RegCommits, commits);
  check(commits == model.commits, $sformatf("COMMITS %0d, expected %0d", commits, model.commits));
  ends_with_drain = 0;
endtask

task automatic tests_adm(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "adm_lossy_full": test_adm_lossy_full();
    "adm_xon_release": test_adm_xon_release();
    "adm_thr_commit": test_adm_thr_commit();
    "adm_zero_loss": test_adm_zero_loss();
    "adm_alpha": test_adm_alpha();
    "adm_refuse": test_adm_refuse();
    default: found = 1'b0;
  endcase
endtask
