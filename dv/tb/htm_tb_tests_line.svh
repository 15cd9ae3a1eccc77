// LINE RATE ON EVERY OUTPUT AT ONCE, AND DRAINS FROM ONE BANK PAIR

// SETTINGS
localparam int LineUplinkClass = 0;
localparam int LinePacketClass = 1;
localparam int LineBusLoad = 1000;  // pacing credit never runs out, so frames go back to back
localparam int LineStarveNs = 1000;
localparam int LinePacketFillNs = 3000;  // bus rate from every port into the packet-path VOQ
localparam int LineUplinkFillNs = 1000;  // bus rate into each uplink VOQ
localparam int LineSettleNs = 1000;  // after the ports fall back to line rate
localparam real LineTolerancePct = 0.5;
localparam int LineBacklogSlack = 8;  // frames an uplink backlog may gain over the window

localparam int PairSlotNs = 1500;
localparam int PairGuardNs = 100;
localparam int PairLongFrame = 1500;
localparam int PairShortPerLong = 3;
localparam int PairPhase = 0;
localparam int PairLongClass = 1;  // served first, PRIO 1
localparam int PairShortClass = 0;  // fills the tail of every slot
localparam real PairFillShare = 0.85;  // of what the two banks of one pair hold

// HELPERS
function automatic int line_packet_row();
  return NUM_DESTS - 1;
endfunction

// Frames of one output whose first beat lies in [from_cycle, to_cycle], by start
function automatic void line_frames_of(input int o, input longint from_cycle,
                                       input longint to_cycle, output int ids[$]);
  ids.delete();
  foreach (model.frames[i])
    if (rate_in_run(i) && model.frames[i].departures > 0 && model.frames[i].out == o &&
        model.frames[i].leave_first_cycle >= from_cycle &&
        model.frames[i].leave_first_cycle <= to_cycle)
      ids.push_back(i);
  ids.sort() with (model.frames[item].leave_first_cycle);
endfunction

// Frames that started in one window, by start
function automatic void line_frames_of_window(input int w, output int ids[$]);
  ids.delete();
  foreach (model.frames[i])
    if (rate_in_run(i) && model.frames[i].departures > 0 && model.frames[i].window == w)
      ids.push_back(i);
  ids.sort() with (model.frames[item].leave_first_cycle);
endfunction

// A row of its own for every uplink, drawn from all rows
function automatic void line_own_rows(input htm_tb_rng rng, output int rows[NUM_PORTS]);
  int order[$];
  int pick;
  for (int r = 0; r < NUM_DESTS; r++) order.push_back(r);
  foreach (rows[u]) begin
    pick = rng.range(0, order.size() - 1);
    rows[u] = order[pick];
    order.delete(pick);
  end
endfunction

// Frames of a row that had arrived by a cycle and had not started
function automatic int line_backlog(input int row, input longint at_cycle);
  int n;
  n = 0;
  foreach (model.frames[i])
    if (rate_in_run(i) && model.frames[i].fate == FATE_ELIGIBLE && model.frames[i].dest == row &&
        model.frames[i].arrive_last_cycle <= at_cycle &&
        (model.frames[i].departures == 0 || model.frames[i].leave_first_cycle > at_cycle))
      n++;
  return n;
endfunction

task automatic line_ports(input int load_pct, input int uplink_rows);
  /*verilator no_inline_task*/
  foreach (traffic.class_enable[c])
    traffic.class_enable[c] = (c == (uplink_rows ? LineUplinkClass : LinePacketClass));
  foreach (traffic.enable[p]) begin
    traffic.port_dest[p] = uplink_rows ? (p + 1) % NUM_PORTS : line_packet_row();
    traffic.load_pct[p]  = load_pct;
    traffic.enable[p]    = 1;
  end
endtask

// 1. EVERY UPLINK AND THE PACKET PATH FROM ONE VOQ EACH
// The packet-path VOQ is filled first, because eight ports cannot feed nine outputs at line rate.
// The uplink VOQs then get a backlog at bus rate, and the ports fall back to line rate, so every
// output has frames waiting over the whole window and every fetch competes with eight others.
task automatic test_line_all64();
  /*verilator no_inline_task*/
  longint start_cycle;
  longint window_start;
  longint window_end;
  int ids[$];
  real frames_per_ns;
  real bytes_per_ns;
  real floor_pct;
  int backlog_start;
  int backlog_end;
  int packet_left;

  check(line_packet_row() >= NUM_PORTS, "no row left for the packet path at this size");
  exact_drops = 1;
  expect_packet_path = 1;
  ends_with_drain = 0;
  start_cycle = longint'(cycle);
  fork
    rate_watch_ready();
  join_none
  for (int c = 0; c < NumClasses; c++) begin
    model.starve_ns[c] = (c == LinePacketClass) ? LineStarveNs : 0;
    u_apb.write_ok(RegClassBase + ClassStride * c + OffStarve, 32'(model.starve_ns[c]));
    u_apb.write_ok(RegClassBase + ClassStride * c + OffQuantum, RateQuantum);
  end
  rate_open_circuits();
  wait_ns(1500);
  traffic.len_min = MinFrame;
  traffic.len_max = MinFrame;

  // fills, then line rate
  line_ports(LineBusLoad, 0);
  wait_ns(LinePacketFillNs);
  line_ports(LineBusLoad, 1);
  wait_ns(LineUplinkFillNs);
  line_ports(100, 1);
  wait_ns(LineSettleNs);
  window_start = longint'(cycle);
  wait_ns(traffic_ns);
  window_end = longint'(cycle);
  foreach (traffic.enable[p]) traffic.enable[p] = 0;
  wait_ns(1000);
  drain(drain_limit_ns);
  final_checks();
  rate_report_ingress(1);
  rate_report_flows();

  // rate of every output over the window
  floor_pct = 100.0 - LineTolerancePct;
  for (int o = 0; o < NUM_OUTPUTS; o++) begin
    line_frames_of(o, window_start, window_end, ids);
    rate_of(ids, 1, frames_per_ns, bytes_per_ns);
    $display("%s: %0d frames in the window, %.5f frames/ns, %.2f%% of line rate (target %.1f%%)",
             sb.out_name(o), ids.size(), frames_per_ns, rate_pct(bytes_per_ns), floor_pct);
    check(ids.size() > 100, $sformatf("%s: only %0d frames in the window", sb.out_name(o),
          ids.size()));
    check(rate_pct(bytes_per_ns) >= floor_pct, $sformatf(
          "%s at %.2f%% of line rate with eight other outputs fetching", sb.out_name(o),
          rate_pct(bytes_per_ns)));
  end

  // no uplink backlog grows, and the packet path still had frames at the end
  for (int u = 0; u < NUM_PORTS; u++) begin
    backlog_start = line_backlog(u, window_start);
    backlog_end = line_backlog(u, window_end);
    $display("uplink %0d backlog: %0d frames at the window start, %0d at its end", u,
             backlog_start, backlog_end);
    check(backlog_start > 0, $sformatf("uplink %0d had no backlog at the window start", u));
    check(backlog_end <= backlog_start + LineBacklogSlack, $sformatf(
          "uplink %0d backlog grew from %0d to %0d frames", u, backlog_start, backlog_end));
  end
  packet_left = line_backlog(line_packet_row(), window_end);
  $display("packet path backlog at the window end: %0d frames", packet_left);
  check(packet_left > 0, "the packet-path VOQ ran empty inside the window");
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

// 2. EIGHT PORTS PHASED INTO ONE PAIR, THEN TAILS PACKED
// Port p starts a frame only in a cycle t with (t + p) mod NUM_PAIRS fixed, and the MAC leaves
// NUM_PAIRS - 2 idle cycles between the cells of a frame, so every cell of every port ends in a
// cycle in which its port owns the same pair. Each row holds 1,500-byte frames of a higher class
// and three times as many 64-byte frames of a lower one. When the long head no longer fits, the
// short frames fill the tail up to the deadline, while all eight uplinks read the same few banks.
task automatic pair_fill(input int frames_per_port);
  /*verilator no_inline_task*/
  int sent[NUM_PORTS];
  int done;
  foreach (sent[p]) sent[p] = 0;
  done = 0;
  htm_tb_bank_pkg::clear();
  htm_tb_bank_pkg::counting = 1;
  traffic.cell_gap = NUM_PAIRS - 2;
  while (done < NUM_PORTS) begin
    @(negedge clk);
    done = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (sent[p] >= frames_per_port) begin
        done++;
        continue;
      end
      if (model.directed_pending(p) || gen_busy(p)) continue;
      if ((int'(cycle % NUM_PAIRS) + p) % NUM_PAIRS != PairPhase) continue;
      if (sent[p] % (PairShortPerLong + 1) == 0)
        model.send_directed(p, p, PairLongClass, PairLongFrame);
      else model.send_directed(p, p, PairShortClass, MinFrame);
      sent[p]++;
    end
  end
  while (s_axis_tvalid != '0) @(posedge clk);
  wait_ns(500);
  htm_tb_bank_pkg::counting = 0;
  traffic.cell_gap = 0;
endtask

// Where the block stores a cell is its own choice within the rules of the interface (a cell may
// wait, a port may write a pair another port leaves unused), so the banks the fill reached are
// printed and only the number of writes is checked.
task automatic pair_check_banks(input int units);
  /*verilator no_inline_task*/
  longint total;
  longint expected;
  longint busiest;
  int used;
  string line;
  total = 0;
  busiest = 0;
  used = 0;
  line = "";
  for (int b = 0; b < NUM_BANKS; b++) begin
    total += htm_tb_bank_pkg::writes[b];
    if (htm_tb_bank_pkg::writes[b] > 0) used++;
    line = $sformatf("%s %0d", line, htm_tb_bank_pkg::writes[b]);
  end
  for (int b = 0; b + 1 < NUM_BANKS; b += 2)
    if (htm_tb_bank_pkg::writes[b] + htm_tb_bank_pkg::writes[b+1] > busiest)
      busiest = htm_tb_bank_pkg::writes[b] + htm_tb_bank_pkg::writes[b+1];
  expected = longint'(NUM_PORTS) * units * (cells_of(PairLongFrame) + PairShortPerLong);
  $display("pair fill: cell writes by bank%s", line);
  $display("pair fill: %0d writes (expected %0d) in %0d banks, %0d in the busiest even and odd bank",
           total, expected, used, busiest);
  check(total == expected, $sformatf("%0d cell writes in the fill, expected %0d", total, expected));
endtask

task automatic test_pair_tail();
  /*verilator no_inline_task*/
  int entries[NUM_PORTS];
  int units;
  int late;
  int packed_tails;
  int truncated;
  longint tail_gap;
  longint min_gap;
  logic [31:0] v;
  int rewound;
  window_t w;
  frame_t f;

  // Two banks read at most two cells a cycle, less than eight uplinks draw at line rate, so the
  // utilization target cannot hold here.
  check_utilization = 0;
  exact_drops = 1;
  ends_with_drain = 0;
  fork
    rate_watch_ready();
  join_none

  // as much as the two banks hold with a margin, in units of one long and three short frames
  units = int'(PairFillShare * (NUM_CELLS / NUM_PAIRS) /
               (NUM_PORTS * (cells_of(PairLongFrame) + PairShortPerLong)));
  pair_fill(units * (PairShortPerLong + 1));
  pair_check_banks(units);
  read_reg(RegFreeCells, v);
  $display("pair fill: %0d frames a port, FREE_CELLS %0d", units * (PairShortPerLong + 1), v);

  // one slot a round, uplink u on row u
  foreach (entries[u]) entries[u] = u;
  u_optical.program_slot(0, PairSlotNs, entries);
  u_optical.program_schedule(1, longint'(timebase_ns) + 1000, PairGuardNs);
  u_optical.commit(CommitSchedule);
  drain(drain_limit_ns);
  final_checks();
  rate_report_flows();

  // last beats, truncation and tails
  late = 0;
  foreach (model.frames[i]) begin
    f = model.frames[i];
    if (!rate_in_run(i) || f.departures == 0 || f.out >= NUM_PORTS || f.window < 0) continue;
    if (!f.truncated && f.leave_last_ns > model.windows[f.window].deadline_ns) begin
      late++;
      if (late <= 3)
        $display("frame %0d (len %0d) on uplink %0d ends at %0d ns, deadline %0d ns", i, f.len,
                 f.out, f.leave_last_ns, model.windows[f.window].deadline_ns);
    end
  end
  truncated = 0;
  for (int u = 0; u < NUM_PORTS; u++) truncated += sb.truncated[u];
  packed_tails = 0;
  min_gap = PairSlotNs;
  foreach (model.windows[i]) begin
    w = model.windows[i];
    if (w.frames == 0) continue;
    tail_gap = w.deadline_ns - w.last_end_ns;
    if (tail_gap < model.frame_wire_ns(PairLongFrame)) packed_tails++;
    if (tail_gap < min_gap) min_gap = tail_gap;
  end
  rewound = 0;
  for (int u = 0; u < NUM_PORTS; u++) begin
    read_reg(RegOutCounters + 16'h20 * u + OffRewound, v);
    rewound += v;
  end
  $display("last beats after the deadline: %0d (target 0)", late);
  $display("uplink frames truncated without circuit_down: %0d (target 0)", truncated);
  $display("windows with the tail packed closer than a long frame: %0d, smallest tail %0d ns",
           packed_tails, min_gap);
  $display("frames rewound on the uplinks: %0d", rewound);
  check(late == 0, $sformatf("%0d last beats after the deadline", late));
  check(truncated == 0, $sformatf("%0d uplink frames truncated with no circuit_down", truncated));
  check(packed_tails >= NUM_PORTS, $sformatf(
        "only %0d windows had a packed tail", packed_tails));
endtask

// SERVICE ORDER ON AN UPLINK
localparam int OffPrio = 0;
localparam int LineSelectLeadNs = 48;  // selection rule, ns ahead of the selection
localparam int LineSelectMarginNs = 8;  // and before the deadline
localparam int PrioRow = 14;
localparam int PrioFrames = 6;  // of every class, each class from the port of its number
localparam int PrioLenMax = 1200;
localparam int PrioSlotNs = 20000;
localparam int PrioReadyNs = 6;  // circuit_ready about three cycles after the boundary
localparam int PrioSettleNs = 2000;
localparam int WdrrRow = 20;
localparam int WdrrLevel = 6;
localparam int WdrrClassA = 1;
localparam int WdrrClassB = 2;
localparam int WdrrQuantumA = 2000;
localparam int WdrrQuantumB = 6000;
localparam int WdrrLenA = 128;  // class A has one frame length, class B 64 to 1,200 bytes
localparam int WdrrFillNs = 6000;  // more than a window carries, from one port per class
localparam int WdrrSlotNs = 4000;

int prio_level[NumClasses];

task automatic line_class_service(input int c, input int level, input int quantum);
  /*verilator no_inline_task*/
  u_apb.write_ok(16'(RegClassBase + ClassStride * c + OffPrio), 32'(level));
  u_apb.write_ok(16'(RegClassBase + ClassStride * c + OffQuantum), 32'(quantum));
  prio_level[c] = level;
endtask

// One slot repeated, uplink 0 on row, circuit_ready a few cycles after each boundary
task automatic line_one_uplink(input int row, input int slot_len);
  /*verilator no_inline_task*/
  int entries[NUM_PORTS];
  foreach (entries[u]) entries[u] = (u == 0) ? row : -1;
  u_optical.gap_min_ns = PrioReadyNs;
  u_optical.gap_max_ns = PrioReadyNs;
  u_optical.program_slot(0, slot_len, entries);
  u_optical.program_schedule(1, longint'(timebase_ns) + 1000, 100);
  u_optical.commit(CommitSchedule);
endtask

// The head of a VOQ at a cycle: the oldest frame of the class that was enqueued by then and had
// not started. One port feeds each class, so arrival order is VOQ order.
function automatic int line_voq_head(input int row, input int cls, input longint at_cycle);
  int head;
  int row_ids[$];
  frame_t f;
  head = -1;
  if (!model.frames_of_row.exists(row)) return -1;
  row_ids = model.frames_of_row[row];
  foreach (row_ids[k]) begin
    f = model.frames[row_ids[k]];
    if (!rate_in_run(row_ids[k]) || f.cls != cls) continue;
    if (f.arrive_last_cycle + EnqueueAllowance > at_cycle) continue;
    if (f.departures > 0 && f.leave_first_cycle <= at_cycle) continue;
    if (head < 0 || f.arrive_last_cycle < model.frames[head].arrive_last_cycle) head = row_ids[k];
  end
  return head;
endfunction

// No uplink frame of the row starts while a class of a higher level holds a head that fits. A
// head fits if it meets the selection rule at the first beat of the frame, with that frame in
// progress: max(t + 48, t + wire of the frame) + its wire time <= deadline - 8.
task automatic line_check_strict(input int row, input longint from_cycle);
  /*verilator no_inline_task*/
  int ids[$];
  int head;
  longint busy_until;
  int wrong;
  string order;
  frame_t f;
  line_frames_of(0, from_cycle, longint'(cycle), ids);
  order = "";
  foreach (ids[k]) if (k < 24) order = $sformatf("%s %0d", order, model.frames[ids[k]].cls);
  $display("classes of the first frames on uplink 0:%s", order);
  wrong = 0;
  foreach (ids[k]) begin
    f = model.frames[ids[k]];
    if (f.dest != row || f.window < 0) continue;
    for (int c = 0; c < NumClasses; c++) begin
      if (prio_level[c] <= prio_level[f.cls]) continue;
      head = line_voq_head(row, c, f.leave_first_cycle);
      if (head < 0) continue;
      busy_until = f.leave_first_ns + model.frame_wire_ns(f.len);
      if (busy_until < f.leave_first_ns + LineSelectLeadNs)
        busy_until = f.leave_first_ns + LineSelectLeadNs;
      if (busy_until + model.frame_wire_ns(model.frames[head].len) >
          model.windows[f.window].deadline_ns - LineSelectMarginNs)
        continue;
      wrong++;
      if (wrong <= 5)
        $display("frame %0d of class %0d (level %0d) starts in cycle %0d while class %0d (level %0d) holds frame %0d of %0d bytes",
                 f.id, f.cls, prio_level[f.cls], f.leave_first_cycle, c, prio_level[c], head,
                 model.frames[head].len);
    end
  end
  $display("uplink frames of row %0d: %0d, started past a higher level that had a frame fitting: %0d (target 0)",
           row, ids.size(), wrong);
  check(ids.size() == NumClasses * PrioFrames, $sformatf(
        "%0d frames of row %0d on uplink 0, expected %0d", ids.size(), row,
        NumClasses * PrioFrames));
  check(wrong == 0, $sformatf("%0d frames started past a higher level", wrong));
endtask

// Bytes of two classes of one level served in the first window of the row. The specification
// gives no error bound for the round robin, so we allow one round and one maximum frame of each
// class, in rounds of its quantum: |A/QA - B/QB| <= 1 + LA/QA + LB/QB.
task automatic line_check_wdrr(input int row, input longint from_cycle);
  /*verilator no_inline_task*/
  int index;
  int classes[2];
  int quanta[2];
  int longest[2];
  longint served[2];
  bit backlogged[2];
  real rounds[2];
  real bound;
  window_t w;
  frame_t f;
  classes = '{WdrrClassA, WdrrClassB};
  quanta = '{WdrrQuantumA, WdrrQuantumB};
  longest = '{WdrrLenA, PrioLenMax};
  index = -1;
  foreach (model.windows[i])
  if (index < 0 && model.windows[i].uplink == 0 && model.windows[i].row == row &&
      model.windows[i].open_cycle >= from_cycle)
    index = i;
  check(index >= 0, $sformatf("no window of row %0d on uplink 0", row));
  if (index < 0) return;
  w = model.windows[index];
  foreach (served[k]) begin
    served[k] = 0;
    backlogged[k] = 0;
  end
  foreach (model.frames[i]) begin
    f = model.frames[i];
    if (!rate_in_run(i) || f.dest != row) continue;
    for (int k = 0; k < 2; k++) begin
      if (f.cls != classes[k]) continue;
      if (f.departures > 0 && f.window == index && !f.truncated) served[k] += f.len;
      if (f.arrive_last_cycle + EnqueueAllowance <= w.open_cycle &&
          (f.departures == 0 || f.leave_first_ns > w.deadline_ns))
        backlogged[k] = 1;
    end
  end
  bound = 1.0 + real'(longest[0]) / real'(quanta[0]) + real'(longest[1]) / real'(quanta[1]);
  foreach (rounds[k]) rounds[k] = real'(served[k]) / real'(quanta[k]);
  for (int k = 0; k < 2; k++) begin
    $display("class %0d, quantum %0d: %0d bytes in the window of %0d ns, %.2f rounds, backlogged to its end %0d",
             classes[k], quanta[k], served[k], w.deadline_ns - w.open_ns, rounds[k], backlogged[k]);
    check(backlogged[k], $sformatf("class %0d emptied inside the window", classes[k]));
  end
  $display("rounds apart: %.2f (bound %.2f)", (rounds[0] > rounds[1]) ? rounds[0] - rounds[1] :
           rounds[1] - rounds[0], bound);
  check(rounds[0] - rounds[1] <= bound && rounds[1] - rounds[0] <= bound, $sformatf(
        "classes of one level served %.2f and %.2f rounds of their quanta in one window",
        rounds[0], rounds[1]));
endtask

// Six frames of every class wait in one row before a window opens on it, or with +prio_wdrr=1
// two classes of one level with different quanta and frame lengths hold a backlog larger than a
// window. STARVE_NS stays 0, so the packet path takes none of them.
task automatic test_prio_strict();
  /*verilator no_inline_task*/
  htm_tb_rng rng;
  int wdrr;
  longint start_cycle;
  if (!$value$plusargs("prio_wdrr=%d", wdrr)) wdrr = 0;
  rng = new(seed * 64 + 50);
  start_cycle = longint'(cycle);
  // drain start and utilization have tests of their own
  check_drain_start = 0;
  check_utilization = 0;
  ends_with_drain = 0;
  for (int c = 0; c < NumClasses; c++) prio_level[c] = c;

  if (!wdrr) begin
    for (int n = 0; n < PrioFrames; n++)
    for (int c = 0; c < NumClasses; c++)
    model.send_directed(c % NUM_PORTS, PrioRow, c, rng.range(MinFrame, PrioLenMax));
    wait_ns(PrioSettleNs);
    line_one_uplink(PrioRow, PrioSlotNs);
  end else begin
    line_class_service(WdrrClassA, WdrrLevel, WdrrQuantumA);
    line_class_service(WdrrClassB, WdrrLevel, WdrrQuantumB);
    traffic.len_min = MinFrame;
    traffic.len_max = PrioLenMax;
    foreach (traffic.class_enable[c])
      traffic.class_enable[c] = (c == WdrrClassA || c == WdrrClassB);
    traffic.port_classes[0] = 1 << WdrrClassA;
    traffic.port_classes[1] = 1 << WdrrClassB;
    traffic.port_len[0] = WdrrLenA;
    for (int p = 0; p < 2; p++) begin
      traffic.port_dest[p] = WdrrRow;
      traffic.load_pct[p]  = 100;
      traffic.enable[p]    = 1;
    end
    wait_ns(WdrrFillNs);
    disc_stop_ports();
    wait_ns(PrioSettleNs);
    line_one_uplink(WdrrRow, WdrrSlotNs);
  end
  drain(drain_limit_ns);
  sched_final_checks();
  if (!wdrr) line_check_strict(PrioRow, start_cycle);
  else line_check_wdrr(WdrrRow, start_cycle);
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

// DRAIN START BEHIND A DEFICIT
// Two classes of one level with quanta well below their head frames, so that a round robin needs
// several rounds before a head may go. Each uplink serves a row of its own that has held such
// frames for thousands of cycles, and the schedule starts from idle. With +deficit_quantum=N
// class 1 takes quantum N and class 2 twice that, the heads are about 5,700 bytes, and the row of
// uplink 0 holds both classes.
localparam int DeficitLevel = 6;
localparam int DeficitQuantum = 2132;  // class 1, and twice this for class 2
localparam int DeficitFrames = 3;  // a row, all of which fit one window
localparam int DeficitLenMin = 6000;
localparam int DeficitHeadLen = 5700;
localparam int DeficitHeadSpread = 100;
localparam int DeficitSettleNs = 5000;
localparam int DeficitSlotNs = 4636;
localparam int DeficitReadyMinNs = 6;  // circuit_ready 3 to 6 cycles after the boundary
localparam int DeficitReadyMaxNs = 12;

task automatic test_drain_start_deficit();
  /*verilator no_inline_task*/
  htm_tb_rng rng;
  int quantum;
  bit variant;
  int rows[NUM_PORTS];
  int cls;
  int len;
  int waiting;
  int worst;
  int head;
  int other;
  longint start_cycle;
  longint boundary_cycle;
  window_t w;

  variant = $value$plusargs("deficit_quantum=%d", quantum);
  if (!variant) quantum = DeficitQuantum;
  rng = new(seed * 64 + 51);
  start_cycle = longint'(cycle);
  check_utilization = 0;
  ends_with_drain = 0;
  line_class_service(1, DeficitLevel, quantum);
  line_class_service(2, DeficitLevel, 2 * quantum);

  line_own_rows(rng, rows);

  // frames of class 1 or 2 into each row, both classes into the row of uplink 0 in the variant
  foreach (rows[u]) begin
    cls = rng.range(1, 2);
    for (int n = 0; n < DeficitFrames; n++) begin
      if (variant && u == 0) cls = 1 + n % 2;
      if (variant)
        len = rng.range(DeficitHeadLen - DeficitHeadSpread, DeficitHeadLen + DeficitHeadSpread);
      else len = rng.range(DeficitLenMin, MaxFrame);
      model.send_directed(u, rows[u], cls, len);
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) while (model.directed_pending(p)) @(posedge clk);
  while (s_axis_tvalid != '0) @(posedge clk);
  wait_ns(DeficitSettleNs);

  // one slot for every uplink from idle
  u_optical.gap_min_ns = DeficitReadyMinNs;
  u_optical.gap_max_ns = DeficitReadyMaxNs;
  sched_slot(0, DeficitSlotNs, rows);
  sched_start(1, 1000, 100);
  drain(drain_limit_ns);
  sched_final_checks();

  // the first window of each uplink
  waiting = 0;
  worst = 0;
  foreach (model.windows[i]) begin
    w = model.windows[i];
    if (w.slot_count != 1) continue;
    head = line_voq_head(w.row, 1, w.open_cycle);
    other = line_voq_head(w.row, 2, w.open_cycle);
    if (head < 0 || (other >= 0 &&
        model.frames[other].arrive_last_cycle < model.frames[head].arrive_last_cycle))
      head = other;
    boundary_cycle = (w.slot_start_ns * 12 + 24) / 25;
    $display("uplink %0d row %0d: ready %0d cycles after the boundary, first beat %0d cycles after ready, oldest head class %0d of %0d bytes",
             w.uplink, w.row, w.open_cycle - boundary_cycle,
             sched_drain_start_of(i), (head >= 0) ? model.frames[head].cls : -1,
             (head >= 0) ? model.frames[head].len : 0);
    if (!sched_frame_waiting(i)) continue;
    waiting++;
    if (sched_drain_start_of(i) > worst) worst = sched_drain_start_of(i);
    check(sched_drain_start_of(i) <= DrainStartLimit, $sformatf(
          "uplink %0d (row %0d): first beat %0d cycles after circuit_ready", w.uplink, w.row,
          sched_drain_start_of(i)));
  end
  $display("first windows with a frame waiting: %0d, drain start max %0d cycles (target %0d)",
           waiting, worst, DrainStartLimit);
  check(waiting == NUM_PORTS, $sformatf("%0d of %0d first windows had a frame waiting", waiting,
                                        NUM_PORTS));
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

// UPLINK ROUNDS WITH SMALL QUANTA
// Classes 1 and 2 share level 6 with quanta of 20 and 87 bytes, hundreds of rounds below their
// frames. Every uplink serves a row of its own that holds two frames of each class, one port to
// each VOQ, and all of them fit one window. Rounds in which no class can send take no time, so
// the frames must follow one another as fast as the read path allows.
localparam int TinyQuantumA = 20;  // class 1
localparam int TinyQuantumB = 87;  // class 2
localparam int TinyFrames = 2;  // of each class in every row
localparam int TinySettleNs = 1000;
localparam int TinySlotNs = 4636;
localparam int TinyLossyFloor = 16;  // builds too small for the backlog as lossy frames
localparam logic [15:0] RegLossyFloor = 16'h0048;

// Cells the backlog takes against what lossy frames may hold at the reset thresholds. Where it
// passes half of that, the lossless classes become lossy and LOSSY_FLOOR falls, so that no cell
// of the backlog is refused.
task automatic tiny_make_room(input int cells);
  /*verilator no_inline_task*/
  int room;
  room = model.shared_pool();
  if (NUM_CELLS - NUM_BANKS * model.lossy_floor < room)
    room = NUM_CELLS - NUM_BANKS * model.lossy_floor;
  $display("backlog of %0d cells, %0d cells open to lossy frames", cells, room);
  if (2 * cells <= room) return;
  adm_shadow_from_model();
  foreach (adm_lossless[c]) adm_lossless[c] = 0;
  adm_write_shadows();
  adm_commit_now(0, "every class lossy");
  u_apb.write_ok(RegLossyFloor, TinyLossyFloor);
  model.lossy_floor = TinyLossyFloor;
  repeat (4) @(posedge clk);
endtask

// Whether a frame of the row that was enqueued by a cycle and had not started would meet the
// selection rule then, with nothing selected behind the frame in progress
function automatic int tiny_fitting_head(input int row, input longint at_cycle,
                                          input longint busy_until, input longint deadline_ns);
  longint t;
  longint start;
  frame_t f;
  int row_ids[$];
  t = cycle_to_ns(at_cycle);
  start = (busy_until > t + LineSelectLeadNs) ? busy_until : t + LineSelectLeadNs;
  if (!model.frames_of_row.exists(row)) return -1;
  row_ids = model.frames_of_row[row];
  foreach (row_ids[k]) begin
    f = model.frames[row_ids[k]];
    if (!rate_in_run(row_ids[k]) || f.arrive_last_cycle + EnqueueAllowance > at_cycle) continue;
    if (f.departures > 0 && f.leave_first_cycle <= at_cycle) continue;
    if (start + model.frame_wire_ns(f.len) <= deadline_ns - LineSelectMarginNs) return row_ids[k];
  end
  return -1;
endfunction

// Idle cycles from the last beat of a frame to the first beat of the next, wherever a frame of
// the row met the selection rule at that last beat. A frame selected ahead becomes the output's
// next read when the last cell of the frame before it is read, and is at the egress within
// 2 x NUM_OUTPUTS + 3 read cycles and 5 more. One selected only then is no worse off than at a
// circuit_ready, which allows DrainStartLimit. The larger of the two bounds the gap.
function automatic int tiny_gap_limit();
  int read_path;
  read_path = 2 * NUM_OUTPUTS + 3 + 5;
  return (read_path > DrainStartLimit) ? read_path : DrainStartLimit;
endfunction

task automatic tiny_check_gaps(output int checked, output int late, output int worst);
  /*verilator no_inline_task*/
  int ids[$];
  int head;
  int gap;
  longint busy_until;
  window_t w;
  frame_t a;
  frame_t b;
  checked = 0;
  late = 0;
  worst = 0;
  foreach (model.windows[i]) begin
    w = model.windows[i];
    if (w.down_cycle >= 0 || traffic.sink_mode[w.uplink] != 0) continue;
    line_frames_of_window(i, ids);
    foreach (ids[k]) begin
      a = model.frames[ids[k]];
      if (a.truncated) continue;
      busy_until = a.leave_first_ns + model.frame_wire_ns(a.len);
      head = tiny_fitting_head(w.row, a.leave_last_cycle, busy_until, w.deadline_ns);
      if (head < 0) continue;
      checked++;
      if (k + 1 >= ids.size()) begin
        late++;
        check(0, $sformatf(
              "uplink %0d (row %0d): frame of %0d bytes ends in cycle %0d and none follows in the window, frame of %0d bytes class %0d fits",
              w.uplink, w.row, a.len, a.leave_last_cycle, model.frames[head].len,
              model.frames[head].cls));
        continue;
      end
      b = model.frames[ids[k+1]];
      gap = int'(b.leave_first_cycle - a.leave_last_cycle - 1);
      if (gap > worst) worst = gap;
      if (gap > tiny_gap_limit()) begin
        late++;
        check(0, $sformatf(
              "uplink %0d (row %0d): %0d idle cycles after a class %0d frame of %0d bytes (last beat cycle %0d) before a class %0d frame of %0d bytes, limit %0d",
              w.uplink, w.row, gap, a.cls, a.len, a.leave_last_cycle, b.cls, b.len,
              tiny_gap_limit()));
      end
    end
  end
endtask

// Service order in the first window of each uplink. Both classes start at zero deficit with
// every frame waiting, so the k-th frame of class c can go in round ceil(bytes of its first k
// frames / quantum), and the frames must leave in the order of those rounds.
task automatic tiny_check_rounds(output int out_of_order);
  /*verilator no_inline_task*/
  int ids[$];
  int voq[$];
  int round_of[int];
  longint bytes;
  int quantum;
  int last_round;
  int last_id;
  window_t w;
  out_of_order = 0;
  foreach (model.windows[i]) begin
    w = model.windows[i];
    if (w.slot_count != 1) continue;
    round_of.delete();
    for (int c = 0; c < NumClasses; c++) begin
      if (c != 1 && c != 2) continue;
      quantum = (c == 1) ? TinyQuantumA : TinyQuantumB;
      voq = model.frames_of_row[w.row];
      voq = voq.find(item) with (rate_in_run(item) && model.frames[item].cls == c);
      voq.sort() with (model.frames[item].arrive_last_cycle);
      bytes = 0;
      foreach (voq[k]) begin
        bytes += model.frames[voq[k]].len;
        round_of[voq[k]] = int'((bytes + quantum - 1) / quantum);
      end
    end
    line_frames_of_window(i, ids);
    last_round = 0;
    last_id = -1;
    foreach (ids[k]) begin
      if (!round_of.exists(ids[k])) continue;
      if (round_of[ids[k]] < last_round) begin
        out_of_order++;
        check(0, $sformatf(
              "uplink %0d (row %0d): class %0d frame of %0d bytes (round %0d) leaves after class %0d frame of %0d bytes (round %0d)",
              w.uplink, w.row, model.frames[ids[k]].cls, model.frames[ids[k]].len,
              round_of[ids[k]], model.frames[last_id].cls, model.frames[last_id].len, last_round));
      end else begin
        last_round = round_of[ids[k]];
        last_id = ids[k];
      end
    end
  end
endtask

task automatic test_wdrr_small_quanta();
  /*verilator no_inline_task*/
  htm_tb_rng rng;
  int rows[NUM_PORTS];
  int sent;
  int left;
  int checked;
  int late;
  int worst;
  int out_of_order;
  int waiting;
  longint backlog_ns;
  string classes;
  int ids[$];
  longint start_cycle;
  window_t w;

  rng = new(seed * 64 + 52);
  start_cycle = longint'(cycle);
  check_utilization = 0;
  ends_with_drain = 0;
  tiny_make_room(NUM_PORTS * 2 * TinyFrames * cells_of(MaxFrame));
  line_class_service(1, DeficitLevel, TinyQuantumA);
  line_class_service(2, DeficitLevel, TinyQuantumB);

  line_own_rows(rng, rows);

  // class 1 of the row of uplink u from port u, class 2 from the next port
  sent = 0;
  for (int n = 0; n < TinyFrames; n++)
  foreach (rows[u]) begin
    model.send_directed(u, rows[u], 1, rng.range(DeficitLenMin, MaxFrame));
    model.send_directed((u + 1) % NUM_PORTS, rows[u], 2, rng.range(DeficitLenMin, MaxFrame));
    sent += 2;
  end
  for (int p = 0; p < NUM_PORTS; p++) while (model.directed_pending(p)) @(posedge clk);
  while (s_axis_tvalid != '0) @(posedge clk);
  wait_ns(TinySettleNs);

  // one slot for every uplink from idle
  u_optical.gap_min_ns = DeficitReadyMinNs;
  u_optical.gap_max_ns = DeficitReadyMaxNs;
  sched_slot(0, TinySlotNs, rows);
  sched_start(1, 1000, 100);
  drain(drain_limit_ns);
  sched_final_checks();

  // the first window of each uplink, which has time for its whole row
  foreach (model.windows[i]) begin
    w = model.windows[i];
    if (w.slot_count != 1) continue;
    waiting = 0;
    backlog_ns = 0;
    foreach (model.frames[k])
      if (rate_in_run(k) && model.frames[k].dest == w.row &&
          model.frames[k].arrive_last_cycle + EnqueueAllowance <= w.open_cycle) begin
        waiting++;
        backlog_ns += model.frame_wire_ns(model.frames[k].len);
      end
    check(waiting == 2 * TinyFrames && w.open_ns + LineSelectLeadNs + backlog_ns <=
          w.deadline_ns - LineSelectMarginNs, $sformatf(
          "uplink %0d (row %0d): %0d frames of %0d ns waiting at the ready, window of %0d ns",
          w.uplink, w.row, waiting, backlog_ns, w.deadline_ns - w.open_ns));
    line_frames_of_window(i, ids);
    classes = "";
    foreach (ids[k])
      classes = $sformatf("%s %0d/%0d@%0d..%0d", classes, model.frames[ids[k]].cls,
                          model.frames[ids[k]].len,
                          model.frames[ids[k]].leave_first_cycle - w.open_cycle,
                          model.frames[ids[k]].leave_last_cycle - w.open_cycle);
    $display("uplink %0d row %0d: ready in cycle %0d, frames (class/bytes@cycles after ready):%s",
             w.uplink, w.row, w.open_cycle, classes);
  end
  left = 0;
  foreach (model.frames[i])
    if (rate_in_run(i) && model.frames[i].fate == FATE_ELIGIBLE &&
        (model.frames[i].departures == 0 || model.frames[i].out >= NUM_PORTS))
      left++;
  check(left == 0, $sformatf("%0d of %0d frames did not leave on their uplink", left, sent));

  tiny_check_gaps(checked, late, worst);
  $display("gaps after a frame with a fitting frame waiting: %0d, %0d over %0d cycles, largest %0d cycles",
           checked, late, tiny_gap_limit(), worst);
  // every window holds its whole row, so each frame but the last of a window is judged
  check(checked == (2 * TinyFrames - 1) * NUM_PORTS, $sformatf(
        "%0d gaps judged, %0d expected", checked, (2 * TinyFrames - 1) * NUM_PORTS));
  tiny_check_rounds(out_of_order);
  $display("frames out of round order in the first windows: %0d (target 0)", out_of_order);
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

// QUANTUM REWRITES UNDER BACKLOG
// Classes 1 and 2 share level 6 on every uplink, one row each, with frames of 1,000 to 1,500
// bytes arriving faster than the uplink drains them. Meanwhile WDRR_QUANTUM of class 1 flips
// between 1,000 and 100, and that of class 2 between 300 and 150, in APB writes as fast as the
// bus goes with 0 to 7 idle cycles between them. Every run of one class between two frames of
// the other is held to the round robin rule with the quanta in force over that run. Class 2
// stays below a frame on purpose: only then are there rounds in which neither class can send,
// which the uplink counts over several cycles, and a rewrite can land inside that count.
localparam int RewriteClassA = 1;
localparam int RewriteClassB = 2;
localparam int RewriteLevel = 6;
localparam int RewriteQuantumHighA = 1000;
localparam int RewriteQuantumLowA = 100;
localparam int RewriteQuantumHighB = 300;
localparam int RewriteQuantumLowB = 150;
localparam int RewriteSharePctB = 25;  // of the writes
localparam int RewriteGapMax = 7;  // idle APB cycles between two writes
localparam int RewriteLenMin = 1000;
localparam int RewriteLenMax = 1500;
localparam int RewriteFramesA = 62;  // a row, from port u
localparam int RewriteFramesB = 26;  // a row, from port u + 1
localparam int RewriteFillNs = 1000;  // of the fill before the schedule is committed
localparam int RewriteEpochNs = 1000;
localparam int RewriteSlotNs = 40000;  // longer than the drain, so one window holds every frame
localparam int RewriteLimitNs = 30000;  // the writes stop here if frames are missing
localparam int RewriteLeadCycles = 512;  // longest a frame is selected ahead of its first beat
localparam int RewriteMinRuns = 5;  // closed runs of each class, per uplink on average

longint rewrite_from[NumClasses][$];  // cycle from which each value is in force
int rewrite_value[NumClasses][$];
longint rewrite_landed[$];  // first cycle of each rewrite

function automatic void rewrite_note(input int c, input longint from_cycle, input int value);
  rewrite_from[c].push_back(from_cycle);
  rewrite_value[c].push_back(value);
endfunction

function automatic int rewrite_uplink_frames();
  int n;
  n = 0;
  for (int u = 0; u < NUM_PORTS; u++) n += sb.tx_frames[u];
  return n;
endfunction

// Smallest and largest quantum of a class in force at any cycle of [from_cycle, to_cycle]
function automatic void rewrite_quanta_over(input int c, input longint from_cycle,
                                            input longint to_cycle, output int smallest,
                                            output int largest);
  int lo;
  int hi;
  int mid;
  int first;
  lo = 0;
  hi = rewrite_from[c].size() - 1;
  first = 0;
  while (lo <= hi) begin
    mid = (lo + hi) / 2;
    if (rewrite_from[c][mid] <= from_cycle) begin
      first = mid;
      lo = mid + 1;
    end else hi = mid - 1;
  end
  smallest = rewrite_value[c][first];
  largest = smallest;
  for (int k = first + 1; k < rewrite_from[c].size() && rewrite_from[c][k] <= to_cycle; k++) begin
    if (rewrite_value[c][k] < smallest) smallest = rewrite_value[c][k];
    if (rewrite_value[c][k] > largest) largest = rewrite_value[c][k];
  end
endfunction

// A turn sends at most deficit + quantum, and the deficit a turn leaves is below the largest frame.
// Where the other class's quantum is below a frame, it needs several turns for its next frame, and
// this class gets a turn between each two of them.
function automatic longint rewrite_bound(input int cls, input int other, input longint from_cycle,
                                         input longint to_cycle, output int largest,
                                         output int turns);
  int smallest;
  int other_smallest;
  int other_largest;
  rewrite_quanta_over(cls, from_cycle, to_cycle, smallest, largest);
  rewrite_quanta_over(other, from_cycle, to_cycle, other_smallest, other_largest);
  turns = (other_smallest >= RewriteLenMax) ? 1 :
      (RewriteLenMax + other_smallest - 1) / other_smallest;
  return longint'(turns) * largest + 2 * RewriteLenMax;
endfunction

// Frames of a list that were enqueued by one cycle and had not started by another
function automatic int rewrite_waiting(input int ids[$], input longint arrived_by,
                                       input longint at_cycle);
  int n;
  n = 0;
  foreach (ids[k])
    if (model.frames[ids[k]].arrive_last_cycle + EnqueueAllowance <= arrived_by &&
        model.frames[ids[k]].leave_first_cycle > at_cycle)
      n++;
  return n;
endfunction

task automatic rewrite_writer(input int frames, input longint stop_ns);
  /*verilator no_inline_task*/
  htm_tb_rng rng;
  logic [15:0] addrs[$];
  logic [31:0] data[$];
  int classes[$];
  bit err[$];
  int next_a;
  int next_b;
  int cls;
  int gap;
  longint setup;
  rng = new(seed * 64 + 53);
  next_a = RewriteQuantumLowA;
  next_b = RewriteQuantumHighB;
  setup = -1;
  while (rewrite_uplink_frames() < frames && longint'(timebase_ns) < stop_ns) begin
    // writes with no gap go in one list
    addrs.delete();
    data.delete();
    classes.delete();
    do begin
      cls = rng.percent(RewriteSharePctB) ? RewriteClassB : RewriteClassA;
      classes.push_back(cls);
      addrs.push_back(16'(RegClassBase + ClassStride * cls + OffQuantum));
      if (cls == RewriteClassA) begin
        data.push_back(32'(next_a));
        next_a = (next_a == RewriteQuantumHighA) ? RewriteQuantumLowA : RewriteQuantumHighA;
      end else begin
        data.push_back(32'(next_b));
        next_b = (next_b == RewriteQuantumHighB) ? RewriteQuantumLowB : RewriteQuantumHighB;
      end
      gap = rng.range(0, RewriteGapMax);
    end while (gap == 0);
    u_apb.write_list_at(setup, addrs, data, err);
    foreach (addrs[k]) begin
      check(!err[k], $sformatf("WDRR_QUANTUM write %0d to class %0d refused", data[k], classes[k]));
      rewrite_note(classes[k], u_apb.done_cycles[k] + 1, int'(data[k]));
      rewrite_landed.push_back(u_apb.done_cycles[k] + 1);
    end
    setup = u_apb.done_cycles[addrs.size()-1] + 1 + gap;
  end
endtask

// Offsets from the first beat of a frame, below one frame time, at which a rewrite landed
function automatic int rewrite_offsets_hit(input int span);
  bit hit[];
  int ids[$];
  int next;
  int n;
  longint offset;
  hit = new[span];
  foreach (hit[k]) hit[k] = 0;
  for (int u = 0; u < NUM_PORTS; u++) begin
    line_frames_of(u, 0, longint'(cycle), ids);
    next = 0;
    for (int k = 0; k + 1 < ids.size(); k++)
      while (next < rewrite_landed.size() &&
             rewrite_landed[next] < model.frames[ids[k+1]].leave_first_cycle) begin
        offset = rewrite_landed[next] - model.frames[ids[k]].leave_first_cycle;
        if (offset >= 0 && offset < span) hit[offset] = 1;
        next++;
      end
  end
  n = 0;
  foreach (hit[k]) n += hit[k];
  return n;
endfunction

function automatic string rewrite_run_text(input window_t w, input int cls, input int other,
                                           input longint bytes, input longint first_cycle,
                                           input longint last_cycle, input longint bound,
                                           input int largest, input int turns,
                                           input longint over_cycle);
  return $sformatf(
      "uplink %0d (row %0d): class %0d sent %0d bytes in cycles %0d to %0d while class %0d waited, over its bound of %0d bytes (quantum up to %0d, %0d turns) from cycle %0d",
      w.uplink, w.row, cls, bytes, first_cycle, last_cycle, other, bound, largest, turns,
      over_cycle);
endfunction

// A run is measured while the other class holds a frame that was enqueued before the selection
// and starts after it, and it counts once a frame of the other class closes it. Where the other
// class had no such frame at the start of the run, the measure starts later, inside a turn, so
// one more turn is allowed. Bytes are judged at every frame, and a run over its bound is
// reported once with its whole measured length.
task automatic rewrite_check_runs(output int runs[2], output int over);
  /*verilator no_inline_task*/
  int classes[2];
  int ids[$];
  int of_class[2][$];
  int row_ids[$];
  int side;
  int s;
  bit deep;
  bit measuring;
  bit late_start;
  bit excess;
  longint bytes;
  longint bound;
  longint from_cycle;
  longint run_first;
  longint run_last;
  longint excess_bound;
  longint excess_cycle;
  int excess_largest;
  int excess_turns;
  int largest;
  int turns;
  int uplink_runs[2];
  longint longest[2];
  longint longest_bound[2];
  window_t w;
  frame_t f;
  classes = '{RewriteClassA, RewriteClassB};
  runs = '{0, 0};
  over = 0;
  foreach (model.windows[i]) begin
    w = model.windows[i];
    if (w.slot_count != 1) continue;
    row_ids = model.frames_of_row[w.row];
    for (int k = 0; k < 2; k++)
      of_class[k] = row_ids.find(item) with (rate_in_run(item) &&
                                             model.frames[item].departures > 0 &&
                                             model.frames[item].cls == classes[k]);
    line_frames_of_window(i, ids);
    uplink_runs = '{0, 0};
    longest = '{0, 0};
    longest_bound = '{0, 0};
    side = -1;
    measuring = 0;
    foreach (ids[k]) begin
      f = model.frames[ids[k]];
      s = (f.cls == RewriteClassA) ? 0 : 1;
      deep = rewrite_waiting(of_class[1-s], f.leave_first_cycle - RewriteLeadCycles,
                             f.leave_first_cycle) > 0;

      // end of a measured stretch
      if (measuring && (s != side || !deep)) begin
        if (s != side) uplink_runs[side]++;
        if (excess) begin
          over++;
          check(0, rewrite_run_text(w, classes[side], classes[1-side], bytes, run_first, run_last,
                                    excess_bound, excess_largest, excess_turns, excess_cycle));
        end
        measuring = 0;
      end

      // a new run, or the start of the measure inside one
      if (s != side) begin
        side = s;
        late_start = 0;
        from_cycle = ((k > 0) ? model.frames[ids[k-1]].leave_first_cycle : w.open_cycle) -
            RewriteLeadCycles;
      end else if (!measuring) begin
        late_start = 1;
      end
      if (!deep) continue;
      if (!measuring) begin
        measuring = 1;
        bytes = 0;
        excess = 0;
        run_first = f.leave_first_cycle;
      end

      bytes += f.len;
      run_last = f.leave_first_cycle;
      bound = rewrite_bound(classes[s], classes[1-s], from_cycle, f.leave_first_cycle, largest,
                            turns);
      if (late_start) begin
        turns++;
        bound += largest;
      end
      if (bytes > longest[s]) begin
        longest[s] = bytes;
        longest_bound[s] = bound;
      end
      if (bytes > bound && !excess) begin
        excess = 1;
        excess_bound = bound;
        excess_largest = largest;
        excess_turns = turns;
        excess_cycle = f.leave_first_cycle;
      end
    end
    if (measuring && excess) begin
      over++;
      check(0, rewrite_run_text(w, classes[side], classes[1-side], bytes, run_first, run_last,
                                excess_bound, excess_largest, excess_turns, excess_cycle));
    end
    $display("uplink %0d row %0d: %0d frames, runs measured %0d of class %0d and %0d of class %0d, longest %0d bytes (bound %0d) and %0d bytes (bound %0d)",
             w.uplink, w.row, ids.size(), uplink_runs[0], classes[0], uplink_runs[1], classes[1],
             longest[0], longest_bound[0], longest[1], longest_bound[1]);
    for (int k = 0; k < 2; k++) runs[k] += uplink_runs[k];
  end
endtask

task automatic test_wdrr_quantum_rewrite();
  /*verilator no_inline_task*/
  htm_tb_rng rng;
  int rows[NUM_PORTS];
  int sent;
  int left;
  int total;
  int runs[2];
  int over;
  int span;
  int offsets;
  longint start_cycle;

  rng = new(seed * 64 + 54);
  start_cycle = longint'(cycle);
  exact_drops = 1;
  ends_with_drain = 0;
  foreach (rewrite_from[c]) begin
    rewrite_from[c].delete();
    rewrite_value[c].delete();
  end
  rewrite_landed.delete();
  line_class_service(RewriteClassA, RewriteLevel, RewriteQuantumHighA);
  rewrite_note(RewriteClassA, u_apb.done_cycle + 1, RewriteQuantumHighA);
  line_class_service(RewriteClassB, RewriteLevel, RewriteQuantumLowB);
  rewrite_note(RewriteClassB, u_apb.done_cycle + 1, RewriteQuantumLowB);
  u_apb.write_ok(16'(RegClassBase + ClassStride * 7 + OffPrio), RewriteLevel - 1);
  prio_level[7] = RewriteLevel - 1;

  line_own_rows(rng, rows);

  // class 1 of the row of uplink u from port u, class 2 from the next port, spread evenly
  total = RewriteFramesA + RewriteFramesB;
  sent = 0;
  for (int n = 0; n < total; n++)
  foreach (rows[u]) begin
    if ((n + 1) * RewriteFramesA / total > n * RewriteFramesA / total)
      model.send_directed(u, rows[u], RewriteClassA, rng.range(RewriteLenMin, RewriteLenMax));
    else
      model.send_directed(u, rows[(u + NUM_PORTS - 1) % NUM_PORTS], RewriteClassB,
                          rng.range(RewriteLenMin, RewriteLenMax));
    sent++;
  end

  // one long slot, with the rewrites from the commit until every frame has left
  wait_ns(RewriteFillNs);
  sched_slot(0, RewriteSlotNs, rows);
  sched_start(1, RewriteEpochNs, 100);
  rewrite_writer(sent, longint'(timebase_ns) + RewriteLimitNs);
  drain(drain_limit_ns);
  sched_final_checks();

  left = 0;
  foreach (model.frames[i])
    if (rate_in_run(i) && model.frames[i].fate == FATE_ELIGIBLE &&
        (model.frames[i].departures == 0 || model.frames[i].out >= NUM_PORTS ||
         model.frames[i].window < 0 || model.windows[model.frames[i].window].slot_count != 1))
      left++;
  check(left == 0, $sformatf("%0d of %0d frames did not leave in the first window of their uplink",
                             left, sent));

  span = int'(model.frame_wire_ns(RewriteLenMin) * 12 / 25);
  offsets = rewrite_offsets_hit(span);
  $display("quantum rewrites: %0d, landing at %0d of the first %0d cycles after a first beat",
           rewrite_landed.size(), offsets, span);
  check(offsets == span, $sformatf("rewrites landed at only %0d of %0d offsets", offsets, span));

  rewrite_check_runs(runs, over);
  $display("runs measured: %0d of class %0d, %0d of class %0d, %0d over the bound (target 0)",
           runs[0], RewriteClassA, runs[1], RewriteClassB, over);
  check(runs[0] >= RewriteMinRuns * NUM_PORTS && runs[1] >= RewriteMinRuns * NUM_PORTS,
        $sformatf("only %0d and %0d runs measured, at least %0d each needed", runs[0], runs[1],
                  RewriteMinRuns * NUM_PORTS));
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

// EMPTY ROUNDS AT LINE RATE
// Classes 1 and 2 share level 6 with quanta below the frame length, so most rounds of the level
// send nothing. Every uplink serves a row of its own that holds more frames of both classes than
// one window carries, all enqueued before the schedule starts from idle. Counting the empty
// rounds must cost no wire time, so every window with that backlog is held to the 95% target.
localparam int EmptyLevel = 6;
localparam int EmptyQuantumA = 21;  // class 1
localparam int EmptyQuantumB = 34;  // class 2
localparam int EmptyFramesA = 159;  // a row
localparam int EmptyFramesB = 256;
localparam int EmptySettleNs = 1000;
localparam int EmptySlotNs = 2400;
localparam int EmptyGuardNs = 100;
localparam int EmptyEpochNs = 1000;

// Most frames of one class that can leave while the other class stays backlogged, out of a
// given number of frames of one length, by the byte share bound of the round robin
function automatic int empty_class_most(input int frames, input int len, input int quantum,
                                        input int other_quantum);
  real own;
  real other;
  own = real'(len) / real'(quantum);
  other = real'(len) / real'(other_quantum);
  return int'($floor((1.0 + own + other + real'(frames) * other) / (own + other)));
endfunction

// Wire time of the frames of the row that waited at the ready, each no longer than the window
function automatic longint empty_backlog_ns(input int index);
  window_t w;
  frame_t f;
  int row_ids[$];
  longint capacity_ns;
  longint total;
  w = model.windows[index];
  capacity_ns = w.deadline_ns - w.open_ns;
  total = 0;
  if (!model.frames_of_row.exists(w.row)) return 0;
  row_ids = model.frames_of_row[w.row];
  foreach (row_ids[k]) begin
    f = model.frames[row_ids[k]];
    if (!rate_in_run(row_ids[k]) || f.arrive_last_cycle + EnqueueAllowance > w.open_cycle) continue;
    if (f.departures > 0 && f.leave_first_cycle <= w.open_cycle) continue;
    if (model.frame_wire_ns(f.len) <= capacity_ns) total += model.frame_wire_ns(f.len);
  end
  return total;
endfunction

// Rate and tail of every window whose backlog exceeds it
task automatic empty_check_windows(output int busy, output int first_busy, output real lowest);
  /*verilator no_inline_task*/
  int ids[$];
  int of_class[NumClasses];
  longint capacity_ns;
  longint backlog_ns;
  longint tail_ns;
  longint max_frame_ns;
  real rate;
  real spacing;
  int gaps[int];
  int gap;
  int common;
  window_t w;
  busy = 0;
  first_busy = 0;
  lowest = 0.0;
  max_frame_ns = model.frame_wire_ns(MaxFrame);
  foreach (model.windows[i]) begin
    w = model.windows[i];
    capacity_ns = w.deadline_ns - w.open_ns;
    backlog_ns = empty_backlog_ns(i);
    line_frames_of_window(i, ids);
    if (ids.size() == 0 && backlog_ns == 0) continue;
    foreach (of_class[c]) of_class[c] = 0;
    foreach (ids[k]) of_class[model.frames[ids[k]].cls]++;
    spacing = (ids.size() < 2) ? 0.0 :
        real'(model.frames[ids[$]].leave_first_cycle - model.frames[ids[0]].leave_first_cycle) /
        real'(ids.size() - 1);
    gaps.delete();
    common = 0;
    for (int k = 1; k < ids.size(); k++) begin
      gap = int'(model.frames[ids[k]].leave_first_cycle - model.frames[ids[k-1]].leave_first_cycle);
      gaps[gap] = gaps.exists(gap) ? gaps[gap] + 1 : 1;
      if (!gaps.exists(common) || gaps[gap] > gaps[common]) common = gap;
    end
    tail_ns = (w.frames > 0) ? w.deadline_ns - w.last_end_ns : capacity_ns;
    rate = (capacity_ns > 0) ? 100.0 * real'(w.carried_ns) / real'(capacity_ns) : 0.0;
    $display("uplink %0d row %0d slot %0d: ready at %0d ns, first beat %0d cycles after it, %0d frames (%0d of class 1, %0d of class 2), first beats %.2f cycles apart on average and %0d cycles apart %0d times, %.1f%% of line rate over %0d ns, tail %0d ns, backlog %0d ns",
             w.uplink, w.row, w.slot_count, w.open_ns,
             (w.first_beat_cycle < 0) ? -1 : w.first_beat_cycle - w.open_cycle, ids.size(),
             of_class[1], of_class[2], spacing, common, gaps.exists(common) ? gaps[common] : 0,
             rate, capacity_ns, tail_ns, backlog_ns);
    if (backlog_ns <= capacity_ns || capacity_ns <= 0 || w.down_cycle >= 0 ||
        traffic.sink_mode[w.uplink] > 1)
      continue;
    busy++;
    if (w.slot_count == 1) first_busy++;
    if (busy == 1 || rate < lowest) lowest = rate;
    check(rate >= UtilizationPercent, $sformatf(
          "uplink %0d (row %0d): window of %0d ns from circuit_ready at %0d ns carries %0d frames, %.1f%% of line rate with %0d ns of frames waiting, target %0d%%",
          w.uplink, w.row, capacity_ns, w.open_ns, ids.size(), rate, backlog_ns,
          UtilizationPercent));
    check(tail_ns <= max_frame_ns, $sformatf(
          "uplink %0d (row %0d): %0d ns unused before the deadline at %0d ns, over one maximum frame (%0d ns)",
          w.uplink, w.row, tail_ns, w.deadline_ns, max_frame_ns));
  end
endtask

// In the first window of an uplink both classes start from a zero deficit with every frame
// waiting, so the k-th frame of a class leaves in round ceil(bytes of its first k frames /
// quantum), whichever frame of its VOQ it is. Frames must leave in the order of their rounds.
task automatic empty_check_rounds(input int quanta[2], output int out_of_order);
  /*verilator no_inline_task*/
  int ids[$];
  longint bytes[2];
  int round;
  int last_round;
  int last_id;
  int side;
  int wrong;
  window_t w;
  frame_t f;
  out_of_order = 0;
  foreach (model.windows[i]) begin
    w = model.windows[i];
    if (w.slot_count != 1) continue;
    line_frames_of_window(i, ids);
    bytes = '{0, 0};
    last_round = 0;
    last_id = -1;
    wrong = 0;
    foreach (ids[k]) begin
      f = model.frames[ids[k]];
      if (f.cls != 1 && f.cls != 2) continue;
      side = f.cls - 1;
      bytes[side] += f.len;
      round = int'((bytes[side] + quanta[side] - 1) / quanta[side]);
      if (round >= last_round) begin
        last_round = round;
        last_id = ids[k];
        continue;
      end
      wrong++;
      if (wrong <= 3)
        check(0, $sformatf(
              "uplink %0d (row %0d): class %0d frame in cycle %0d belongs to round %0d and leaves after a class %0d frame of round %0d in cycle %0d",
              w.uplink, w.row, f.cls, f.leave_first_cycle, round, model.frames[last_id].cls,
              last_round, model.frames[last_id].leave_first_cycle));
    end
    $display("uplink %0d row %0d: %0d frames in the first window, %0d rounds of class 1 and %0d of class 2, %0d out of round order",
             w.uplink, w.row, ids.size(), (bytes[0] + quanta[0] - 1) / quanta[0],
             (bytes[1] + quanta[1] - 1) / quanta[1], wrong);
    out_of_order += wrong;
  end
endtask

// Bytes of the two classes, in rounds of their quanta, over every stretch of an uplink's frames
// in which both classes still had frames waiting. The difference is kept in units of one byte
// over both quanta, so the bound 1 + LA/QA + LB/QB is compared exactly.
task automatic empty_check_share(input int rows[NUM_PORTS], input int quanta[2],
                                 output real worst, output int over);
  /*verilator no_inline_task*/
  int ids[$];
  int waiting[2];
  int longest[2];
  int side;
  longint scale;
  longint bound;
  longint difference;
  longint low;
  longint high;
  longint low_cycle;
  longint high_cycle;
  longint bytes[2];
  longint low_bytes[2];
  longint high_bytes[2];
  int judged;
  frame_t f;
  worst = 0.0;
  over = 0;
  scale = longint'(quanta[0]) * quanta[1];
  for (int u = 0; u < NUM_PORTS; u++) begin
    waiting = '{0, 0};
    longest = '{0, 0};
    foreach (model.frames[i]) begin
      f = model.frames[i];
      if (!rate_in_run(i) || f.dest != rows[u] || (f.cls != 1 && f.cls != 2)) continue;
      waiting[f.cls-1]++;
      if (f.len > longest[f.cls-1]) longest[f.cls-1] = f.len;
    end
    bound = scale + longint'(longest[0]) * quanta[1] + longint'(longest[1]) * quanta[0];
    line_frames_of(u, 0, longint'(cycle), ids);
    difference = 0;
    low = 0;
    high = 0;
    bytes = '{0, 0};
    low_bytes = '{0, 0};
    high_bytes = '{0, 0};
    low_cycle = (ids.size() > 0) ? model.frames[ids[0]].leave_first_cycle : 0;
    high_cycle = low_cycle;
    judged = 0;
    foreach (ids[k]) begin
      f = model.frames[ids[k]];
      if (f.cls != 1 && f.cls != 2) continue;
      side = f.cls - 1;
      waiting[side]--;
      if (waiting[0] == 0 || waiting[1] == 0) break;
      judged++;
      bytes[side] += f.len;
      difference += (side == 0) ? longint'(f.len) * quanta[1] : -longint'(f.len) * quanta[0];
      if (difference < low) begin
        low = difference;
        low_cycle = f.leave_first_cycle;
        low_bytes = bytes;
      end
      if (difference > high) begin
        high = difference;
        high_cycle = f.leave_first_cycle;
        high_bytes = bytes;
      end
    end
    if (real'(high - low) / real'(scale) > worst) worst = real'(high - low) / real'(scale);
    $display("uplink %0d row %0d: %0d frames judged with both classes waiting, classes up to %.2f rounds apart (bound %.2f)",
             u, rows[u], judged, real'(high - low) / real'(scale), real'(bound) / real'(scale));
    if (high - low <= bound) continue;
    over++;
    check(0, $sformatf(
          "uplink %0d (row %0d): between the first beats in cycles %0d and %0d class 1 sent %0d bytes (quantum %0d) and class 2 %0d bytes (quantum %0d), %.2f rounds apart, bound %.2f",
          u, rows[u], (low_cycle < high_cycle) ? low_cycle : high_cycle,
          (low_cycle < high_cycle) ? high_cycle : low_cycle,
          (high_bytes[0] > low_bytes[0]) ? high_bytes[0] - low_bytes[0] :
          low_bytes[0] - high_bytes[0], quanta[0],
          (high_bytes[1] > low_bytes[1]) ? high_bytes[1] - low_bytes[1] :
          low_bytes[1] - high_bytes[1], quanta[1], real'(high - low) / real'(scale),
          real'(bound) / real'(scale)));
  end
endtask

task automatic test_wdrr_empty_rounds();
  /*verilator no_inline_task*/
  htm_tb_rng rng;
  int quanta[2];
  int counts[2];
  int len;
  int rows[NUM_PORTS];
  int total;
  int fit;
  int most;
  int left;
  int busy;
  int first_busy;
  int out_of_order;
  int over;
  real lowest;
  real worst;
  longint start_cycle;

  if (!$value$plusargs("quantum_a=%d", quanta[0])) quanta[0] = EmptyQuantumA;
  if (!$value$plusargs("quantum_b=%d", quanta[1])) quanta[1] = EmptyQuantumB;
  if (!$value$plusargs("frames_a=%d", counts[0])) counts[0] = EmptyFramesA;
  if (!$value$plusargs("frames_b=%d", counts[1])) counts[1] = EmptyFramesB;
  if (!$value$plusargs("frame_len=%d", len)) len = MinFrame;
  rng = new(seed * 64 + 55);
  start_cycle = longint'(cycle);
  exact_drops = 1;
  ends_with_drain = 0;
  $display("quanta %0d and %0d bytes, %0d and %0d frames of %0d bytes a row", quanta[0],
           quanta[1], counts[0], counts[1], len);

  // the row must outlast a window at line rate with both classes waiting
  fit = int'((EmptySlotNs - EmptyGuardNs - DeficitReadyMinNs) / model.frame_wire_ns(len));
  check(counts[0] + counts[1] > fit, $sformatf(
        "stimulus: %0d frames a row, and a window at line rate carries %0d",
        counts[0] + counts[1], fit));
  for (int k = 0; k < 2; k++) begin
    most = empty_class_most(fit, len, quanta[k], quanta[1-k]);
    check(counts[k] > most, $sformatf(
          "stimulus: class %0d may send %0d frames in a window at line rate, and the row holds %0d",
          k + 1, most, counts[k]));
  end

  tiny_make_room(NUM_PORTS * (counts[0] + counts[1]) * cells_of(len));
  line_class_service(1, EmptyLevel, quanta[0]);
  line_class_service(2, EmptyLevel, quanta[1]);
  line_own_rows(rng, rows);

  // both classes spread evenly over each row, frame n of the row of uplink u from port u + n
  total = counts[0] + counts[1];
  for (int n = 0; n < total; n++)
  foreach (rows[u])
  model.send_directed((u + n) % NUM_PORTS, rows[u],
                      ((n + 1) * counts[0] / total > n * counts[0] / total) ? 1 : 2, len);
  for (int p = 0; p < NUM_PORTS; p++) while (model.directed_pending(p)) @(posedge clk);
  while (s_axis_tvalid != '0) @(posedge clk);
  wait_ns(EmptySettleNs);

  // one slot for every uplink from idle
  u_optical.gap_min_ns = DeficitReadyMinNs;
  u_optical.gap_max_ns = DeficitReadyMaxNs;
  sched_slot(0, EmptySlotNs, rows);
  sched_start(1, EmptyEpochNs, EmptyGuardNs);
  drain(drain_limit_ns);
  sched_final_checks();

  left = 0;
  foreach (model.frames[i])
    if (rate_in_run(i) && model.frames[i].fate == FATE_ELIGIBLE &&
        (model.frames[i].departures == 0 || model.frames[i].out >= NUM_PORTS))
      left++;
  check(left == 0, $sformatf("%0d of %0d frames did not leave on their uplink", left,
                             NUM_PORTS * total));

  empty_check_windows(busy, first_busy, lowest);
  $display("busy windows: %0d, lowest rate %.1f%% of line rate (target %0d%%)", busy, lowest,
           UtilizationPercent);
  check(first_busy == NUM_PORTS, $sformatf(
        "%0d of %0d first windows had a backlog over their length", first_busy, NUM_PORTS));

  empty_check_rounds(quanta, out_of_order);
  $display("frames out of round order in the first windows: %0d (target 0)", out_of_order);

  empty_check_share(rows, quanta, worst, over);
  $display("classes at most %.2f rounds apart, %0d uplinks over the bound (target 0)", worst,
           over);
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

task automatic tests_line(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "line_all64": test_line_all64();
    "pair_tail": test_pair_tail();
    "prio_strict": test_prio_strict();
    "drain_start_deficit": test_drain_start_deficit();
    "wdrr_small_quanta": test_wdrr_small_quanta();
    "wdrr_quantum_rewrite": test_wdrr_quantum_rewrite();
    "wdrr_empty_rounds": test_wdrr_empty_rounds();
    default: found = 1'b0;
  endcase
endtask
