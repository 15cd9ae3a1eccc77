// INGRESS ALLOCATION AND CELL-LOG TESTS

// INGRESS SETTINGS
localparam int IngLossyPorts = 6;
localparam int SkipLevel = 8;  // cell queue below which a port passes a low pair over
localparam int IngFirstPair = 2;  // the lossy ports fill pairs 2 to 7
localparam int IngLosslessPort = 6;
localparam int IngLosslessClass = 3;
localparam int IngFillLimitNs = 90000;
localparam int IngFillQuietNs = 2000;  // FREE_CELLS steady this long ends the fill
localparam int IngPhaseCheckNs = 2000;  // start of the fill in which every lossy cell hits its pair
localparam int IngLosslessNs = 6000;
localparam int IngRecoverNs = 5000;
localparam int IngCalibrationDest = 0;
localparam int IngLongError = 9184;  // 287 beats, of which 143 cells are stored

// UNIT-BOUNDARY PROBES
// Writes and refunds are taken from the boundary of the ingress. A netlist has no such nets,
// so there the tests that need them fail.
`ifndef HTM_GLS
localparam bit IngProbes = 1;
wire [NUM_PORTS-1:0] ing_wr_valid = u_dut.ing_buf_wr_valid;
wire [NUM_PORTS*CELL_W-1:0] ing_wr_cell = u_dut.ing_buf_wr_cell;
wire [NUM_PORTS*CELL_DATA_W-1:0] ing_wr_data = u_dut.ing_buf_wr_data;
wire [REF_LANES-1:0] ing_ref_valid = u_dut.ing_adm_ref_valid;
wire [REF_LANES*PORT_W-1:0] ing_ref_port = u_dut.ing_adm_ref_port;
wire [REF_LANES*CLASS_W-1:0] ing_ref_class = u_dut.ing_adm_ref_class;
wire [NUM_PORTS-1:0] ing_enq_done = u_dut.ing_qm_enq_valid & u_dut.qm_ing_enq_ready;
wire [NUM_OUTPUTS-1:0] ing_out_free = u_dut.rd_free_valid & u_dut.ing_rd_free_ready;
wire [NUM_OUTPUTS*CELL_W-1:0] ing_out_free_cell = u_dut.rd_free_cell;
`else
localparam bit IngProbes = 0;
wire [NUM_PORTS-1:0] ing_wr_valid = '0;
wire [NUM_PORTS*CELL_W-1:0] ing_wr_cell = '0;
wire [NUM_PORTS*CELL_DATA_W-1:0] ing_wr_data = '0;
wire [REF_LANES-1:0] ing_ref_valid = '0;
wire [REF_LANES*PORT_W-1:0] ing_ref_port = '0;
wire [REF_LANES*CLASS_W-1:0] ing_ref_class = '0;
wire [NUM_PORTS-1:0] ing_enq_done = '0;
wire [NUM_OUTPUTS-1:0] ing_out_free = '0;
wire [NUM_OUTPUTS*CELL_W-1:0] ing_out_free_cell = '0;
`endif

// First cycle after the reset period, in which the rotation counter t is 0
longint ing_t_origin = -1;

always @(negedge clk or negedge rst_n)
  if (!rst_n) ing_t_origin <= -1;
  else if (run_q2 && ing_t_origin < 0) ing_t_origin <= longint'(cycle);

bit ing_recording = 1;
int ing_frame_of[NUM_PORTS];  // frame of the last cell a port wrote
int ing_cell_of[NUM_PORTS];
int ing_write_lag = -1;  // last beat of a lone 64-byte frame to its write
longint ing_enqueues[NUM_PORTS][$];  // cycles of the enqueue transfers of each port

// The frame whose header a cell carries, or -1
function automatic int ing_header_id(int p, logic [CELL_DATA_W-1:0] data);
  int unsigned id;
  id = data[31:0];
  if (data[95:88] != HeaderMagic || data[127:112] != ~id[15:0]) return -1;
  if (id >= model.frames.size() || model.frames[id].port != p) return -1;
  return int'(id);
endfunction

function automatic bit ing_cell_matches(int id, int index, logic [CELL_DATA_W-1:0] data);
  frame_t f;
  int offset;
  f = model.frames[id];
  for (int k = 0; k < HeaderBytes; k++) begin
    offset = CellBytes * index + k;
    if (offset >= f.len) break;
    if (data[8*k+:8] != frame_byte(f.id, f.port, f.dest, f.cls, f.seq, f.len, offset)) return 0;
  end
  return 1;
endfunction

// Cells of one port arrive in order, so a cell without a header continues the port's frame
always @(negedge clk) begin
  logic [CELL_DATA_W-1:0] data;
  int id;
  if (IngProbes && ing_recording && rst_n) begin
    for (int p = 0; p < NUM_PORTS; p++)
    if (ing_wr_valid[p]) begin
      data = ing_wr_data[CELL_DATA_W*p+:CELL_DATA_W];
      id = ing_header_id(p, data);
      if (id >= 0) begin
        ing_frame_of[p] = id;
        ing_cell_of[p]  = 0;
      end else begin
        ing_cell_of[p]++;
      end
      if (ing_frame_of[p] >= 0 && !ing_cell_matches(ing_frame_of[p], ing_cell_of[p], data))
        ing_frame_of[p] = -1;
      model.log_write(longint'(cycle), p, ing_frame_of[p], ing_cell_of[p],
                      int'(ing_wr_cell[CELL_W*p+:CELL_W] >> INDEX_W));
    end
    for (int p = 0; p < NUM_PORTS; p++)
    if (ing_enq_done[p]) ing_enqueues[p].push_back(longint'(cycle));
    for (int o = 0; o < NUM_OUTPUTS; o++)
    if (ing_out_free[o])
      model.output_free(longint'(cycle), int'(ing_out_free_cell[CELL_W*o+:CELL_W] >> INDEX_W));
    model.rotation_origin = ing_t_origin;
    for (int lane = 0; lane < REF_LANES; lane++)
    if (ing_ref_valid[lane])
      model.log_refund(longint'(cycle), lane, int'(ing_ref_port[PORT_W*lane+:PORT_W]),
                       int'(ing_ref_class[CLASS_W*lane+:CLASS_W]));
  end
end

task automatic ing_need_probes();
  /*verilator no_inline_task*/
  check(IngProbes, "the ingress boundary cannot be observed in this build");
endtask

// Every refund since the last reset, called once every frame has left or been discarded
task automatic check_cell_logs();
  /*verilator no_inline_task*/
  if (!IngProbes) begin
    $display("cell logs: not checked, the netlist has no ingress boundary");
    return;
  end
  ing_check_logs(0, longint'(cycle), "cell logs");
endtask

// BANK PAIRS
function automatic int ing_owned_pair(int p, longint at);
  return int'(((longint'(p) + at - ing_t_origin) % NUM_PAIRS + NUM_PAIRS) % NUM_PAIRS);
endfunction

function automatic int ing_spare_writes(int p, longint from_cycle, longint to_cycle);
  int spare;
  spare = 0;
  foreach (model.log_writes[i])
  if (model.log_writes[i].port == p && model.log_writes[i].cycle >= from_cycle &&
      model.log_writes[i].cycle < to_cycle &&
      model.log_writes[i].bank / 2 != ing_owned_pair(p, model.log_writes[i].cycle))
    spare++;
  return spare;
endfunction

// One 64-byte frame on port 0 into an empty buffer, which must go to the pair port 0 owns in its
// write cycle. Its write lag phases the fill.
task automatic ing_calibrate();
  /*verilator no_inline_task*/
  int id;
  int writes_before;
  longint end_ns;
  cell_write_t w;
  writes_before = model.log_writes.size();
  id = model.frames.size();
  model.send_directed(0, IngCalibrationDest, 0, MinFrame);
  end_ns = longint'(timebase_ns) + 1000;
  while (model.log_writes.size() == writes_before && longint'(timebase_ns) < end_ns) @(posedge clk);
  check(model.log_writes.size() > writes_before, "the calibration frame was never written");
  if (model.log_writes.size() == writes_before) return;
  w = model.log_writes[writes_before];
  check(w.id == id && w.index == 0, $sformatf(
        "the calibration write carries frame %0d cell %0d, expected frame %0d", w.id, w.index, id));
  ing_write_lag = int'(w.cycle - model.frames[id].arrive_last_cycle);
  $display("calibration: last beat in cycle %0d, written in cycle %0d to bank %0d (lag %0d), t 0 in cycle %0d",
           model.frames[id].arrive_last_cycle, w.cycle, w.bank, ing_write_lag, ing_t_origin);
  check(w.bank / 2 == ing_owned_pair(0, w.cycle), $sformatf(
        "a lone cell of port 0 in cycle %0d went to pair %0d, the port owns pair %0d", w.cycle,
        w.bank / 2, ing_owned_pair(0, w.cycle)));
  @(posedge clk);
endtask

// ROW 15 FILL
// Six lossy ports, each with a 64-byte frame every NUM_PAIRS cycles of every lossy class to its
// own row, phased so that port p writes pair p + 2. No schedule runs, so every circuit is
// closed, and the packet-path sink never takes a beat.
task automatic ing_fill(output longint fill_start, output longint fill_end);
  /*verilator no_inline_task*/
  logic [31:0] free_cells;
  int lowest;
  longint quiet_since;
  longint end_ns;
  int lossy_mask;
  int target;
  int hits;
  int writes;
  int spare;

  traffic.sink_mode[NUM_PORTS] = 2;
  traffic.sink_ready_pct = 0;
  traffic.xoff_delay_ns = adm_mac_delay();
  lossy_mask = disc_lossy_mask();
  traffic.period_origin = ing_t_origin + longint'(IngFirstPair - 1 - ing_write_lag);
  for (int p = 0; p < IngLossyPorts; p++) begin
    traffic.port_dest[p] = p;
    traffic.port_len[p] = MinFrame;
    traffic.port_classes[p] = lossy_mask;
    traffic.period_cycles[p] = NUM_PAIRS;
    traffic.load_pct[p] = 100;
  end
  fill_start = longint'(cycle);
  for (int p = 0; p < IngLossyPorts; p++) traffic.enable[p] = 1;

  // until the admission refuses every frame
  lowest = NUM_CELLS;
  quiet_since = longint'(timebase_ns);
  end_ns = longint'(timebase_ns) + IngFillLimitNs;
  while (longint'(timebase_ns) < quiet_since + IngFillQuietNs && longint'(timebase_ns) < end_ns)
  begin
    wait_ns(200);
    read_reg(RegFreeCells, free_cells);
    if (int'(free_cells) < lowest) begin
      lowest = int'(free_cells);
      quiet_since = longint'(timebase_ns);
    end
  end
  fill_end = longint'(cycle);
  $display("fill: %0d cycles, FREE_CELLS %0d, steady for %0d ns", fill_end - fill_start, lowest,
           longint'(timebase_ns) - quiet_since);

  // every early cell in its own pair
  for (int p = 0; p < IngLossyPorts; p++) begin
    target = p + IngFirstPair;
    hits = 0;
    writes = 0;
    foreach (model.log_writes[i])
    if (model.log_writes[i].port == p && model.log_writes[i].cycle >= fill_start &&
        model.log_writes[i].cycle < fill_start + IngPhaseCheckNs * 12 / 25) begin
      writes++;
      if (model.log_writes[i].bank / 2 == target) hits++;
    end
    spare = ing_spare_writes(p, fill_start, fill_end);
    $display("port %0d: %0d of %0d early cells in pair %0d, %0d spare-pair writes in the fill", p,
             hits, writes, target, spare);
    check(writes > 0 && hits == writes, $sformatf(
          "port %0d: %0d of %0d cells at the start of the fill in pair %0d", p, hits, writes, target
          ));
  end
endtask

// Spare-pair writes of every port, printed, and the spare writes the fill must make. Each of
// the 36 lossy (port, class) counts may reach the free shared pool, so a port may store
// shared x 6 / 37 cells, more than its pair holds above the floor. Ports 6 and 7 are idle, so
// pairs 0 and 1 are open to the lossy ports as spares.
task automatic ing_report_spare(input longint fill_start, input longint fill_end);
  /*verilator no_inline_task*/
  int spare_fill;
  int spare_all;
  int classes;
  int admitted;
  int room;
  spare_fill = 0;
  spare_all  = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    spare_fill += ing_spare_writes(p, fill_start, fill_end);
    spare_all += ing_spare_writes(p, 0, longint'(cycle));
  end
  classes = $countones(disc_lossy_mask());
  admitted = model.shared_pool() * classes / (IngLossyPorts * classes + 1);
  $display("spare-pair writes: %0d in the fill, %0d in all", spare_fill, spare_all);
  room = 2 * (BANK_DEPTH - model.lossy_floor);
  $display("lossy cells a port may store: about %0d, its pair above the floor: %0d", admitted,
           room);
  if (admitted > room) check(spare_fill > 0, "no spare-pair write while the lossy pairs were full");
  ing_check_lending(fill_start, fill_end);
  ing_check_waits(fill_start, fill_end);
endtask

// A lossy cell written later than the cycle it was ready in, while both banks of the pair its
// port owned then were at the floor, left its port needy in that cycle. Ports 6 and 7 are idle
// in the fill, so the pairs they own are unused, and while one of those has a bank above the
// floor by more than the 3 cells the specification allows the match must lend a pair in that
// cycle. Bank free counts come from the writes, since the fill frees nothing.
task automatic ing_check_lending(input longint from_cycle, input longint to_cycle);
  /*verilator no_inline_task*/
  int written[NUM_BANKS];
  int waiting_port[longint];
  bit lent[longint];
  int needy_cycles;
  int lending_cycles;
  int missed;
  int refunds;
  int next;
  int own;
  bit needy;
  bit usable;
  longint ready;
  cell_write_t w;

  refunds = 0;
  foreach (model.log_refunds[i])
  if (model.log_refunds[i].cycle >= from_cycle && model.log_refunds[i].cycle < to_cycle) refunds++;
  check(refunds == 0, $sformatf("%0d refunds in the fill, which discards no stored cell", refunds));
  foreach (model.log_writes[i]) begin
    w = model.log_writes[i];
    if (w.cycle < from_cycle || w.cycle >= to_cycle) continue;
    if (w.bank / 2 != ing_owned_pair(w.port, w.cycle)) lent[w.cycle] = 1;
    if (w.port >= IngLossyPorts || w.id < 0) continue;
    ready = model.frames[w.id].arrive_last_cycle + ing_write_lag;
    if (w.cycle > ready) waiting_port[ready * 64 + w.port] = w.port;
  end

  foreach (written[b]) written[b] = 0;
  next = 0;
  needy_cycles = 0;
  lending_cycles = 0;
  missed = 0;
  foreach (waiting_port[key]) begin
    ready = key / 64;
    while (next < model.log_writes.size() && model.log_writes[next].cycle < ready) begin
      written[model.log_writes[next].bank]++;
      next++;
    end
    own = ing_owned_pair(waiting_port[key], ready);
    needy = BANK_DEPTH - written[2*own] <= model.lossy_floor &&
        BANK_DEPTH - written[2*own+1] <= model.lossy_floor;
    usable = 0;
    for (int q = IngLossyPorts; q < NUM_PORTS; q++)
    for (int b = 0; b < 2; b++)
    if (BANK_DEPTH - written[2*ing_owned_pair(q, ready)+b] > model.lossy_floor + 3) usable = 1;
    if (!needy || !usable) continue;
    needy_cycles++;
    if (lent.exists(ready)) begin
      lending_cycles++;
    end else begin
      missed++;
      if (missed <= 5)
        $display("cycle %0d: port %0d waits with its pair %0d at the floor and pairs %0d and %0d unused above it, no pair lent",
                 ready, waiting_port[key], own, ing_owned_pair(IngLossyPorts, ready),
                 ing_owned_pair(IngLossyPorts + 1, ready));
    end
  end
  $display("needy lossy cells with an unused pair above the floor: %0d, lent a pair in their cycle: %0d",
           needy_cycles, lending_cycles);
  check(missed == 0, $sformatf("%0d needy cells found no pair lent in their cycle", missed));
endtask

// A cell may wait only while no bank open to its port has a free cell (above the floor, with
// the margin of 3 cells, for a lossy cell), while the queue manager holds the port off with 4
// frame ends waiting, or while its port passes a low own pair over. The pass is judged on status
// two cycles old, so the low mark and the queue length are given a margin of 8 cells and 2
// entries. Each lossy frame of the fill is one cell, so it has no links, and a cell
// written later than the cycle it was ready in waited there. The count of waiting frame ends
// takes every frame stored before that cycle and not yet enqueued, so one frame end of margin is
// given for the enqueue of a frame just written.
task automatic ing_check_waits(input longint from_cycle, input longint to_cycle);
  /*verilator no_inline_task*/
  int written[NUM_BANKS];
  cell_write_t delayed[$];
  int stored[NUM_PORTS];
  int enqueued[NUM_PORTS];
  int next;
  int own;
  int waiting_ends;
  int queued;
  int passed;
  longint pair_free;
  longint all_free;
  int checked;
  int wrong;
  longint ready;
  cell_write_t w;

  foreach (model.log_writes[i]) begin
    w = model.log_writes[i];
    if (w.cycle < from_cycle || w.cycle >= to_cycle || w.port >= IngLossyPorts || w.id < 0)
      continue;
    ready = model.frames[w.id].arrive_last_cycle + ing_write_lag;
    if (w.cycle > ready) begin
      w.cycle = ready;
      delayed.push_back(w);
    end
  end

  delayed.sort() with (item.cycle);
  foreach (written[b]) written[b] = 0;
  foreach (stored[p]) begin
    stored[p]   = 0;
    enqueued[p] = 0;
  end
  next = 0;
  checked = 0;
  passed = 0;
  wrong = 0;
  foreach (delayed[k]) begin
    ready = delayed[k].cycle;
    while (next < model.log_writes.size() && model.log_writes[next].cycle < ready) begin
      written[model.log_writes[next].bank]++;
      stored[model.log_writes[next].port]++;
      next++;
    end
    foreach (enqueued[p])
    while (enqueued[p] < ing_enqueues[p].size() && ing_enqueues[p][enqueued[p]] < ready)
      enqueued[p]++;
    own = ing_owned_pair(delayed[k].port, ready);
    if (BANK_DEPTH - written[2*own] <= model.lossy_floor + 3 &&
        BANK_DEPTH - written[2*own+1] <= model.lossy_floor + 3)
      continue;
    waiting_ends = stored[delayed[k].port] - enqueued[delayed[k].port];
    checked++;
    if (waiting_ends >= 3) continue;

    // Passed low pair
    all_free = 0;
    foreach (written[b]) all_free += BANK_DEPTH - written[b];
    pair_free = 2 * BANK_DEPTH - written[2*own] - written[2*own+1];
    queued = 0;
    for (int i = next; i < model.log_writes.size() && model.log_writes[i].cycle < ready + 400; i++)
    if (model.log_writes[i].port == delayed[k].port && model.log_writes[i].id >= 0 &&
        model.frames[model.log_writes[i].id].arrive_last_cycle + ing_write_lag <= ready)
      queued++;
    if (8 * NUM_BANKS / 2 * (pair_free - 8) < 7 * all_free && queued < SkipLevel + 2) begin
      passed++;
      continue;
    end
    wrong++;
    if (wrong <= 5)
      $display("cycle %0d: port %0d holds frame %0d with %0d and %0d free cells in the banks of its pair %0d and %0d frame ends waiting",
               ready, delayed[k].port, delayed[k].id, BANK_DEPTH - written[2*own],
               BANK_DEPTH - written[2*own+1], own, waiting_ends);
  end
  $display("lossy cells of the fill written later than their cycle: %0d, with their own pair above the floor: %0d, of which behind a passed low pair: %0d, without a hold-off: %0d",
           delayed.size(), checked, passed, wrong);
  check(wrong == 0, $sformatf("%0d lossy cells waited with their own pair above the floor", wrong));
endtask

// Lossy cells never take the last LOSSY_FLOOR free cells of a bank. Nothing is freed while the
// circuits are closed, so the free cells of a bank before each write follow from the writes
// before it.
task automatic ing_check_floor(input longint from_cycle, input longint to_cycle);
  /*verilator no_inline_task*/
  int written[NUM_BANKS];
  int lowest;
  int below;
  cell_write_t w;
  foreach (written[b]) written[b] = 0;
  lowest = BANK_DEPTH;
  below = 0;
  foreach (model.log_refunds[i])
  if (model.log_refunds[i].cycle >= from_cycle && model.log_refunds[i].cycle < to_cycle) below++;
  check(below == 0, $sformatf("%0d refunds while the circuits were closed, the floor is not judged",
                              below));
  below = 0;
  foreach (model.log_writes[i]) begin
    w = model.log_writes[i];
    if (w.cycle >= to_cycle) break;
    if (w.cycle >= from_cycle && w.id >= 0 && !model.lossless[model.frames[w.id].cls]) begin
      if (BANK_DEPTH - written[w.bank] - 1 < lowest) lowest = BANK_DEPTH - written[w.bank] - 1;
      if (BANK_DEPTH - written[w.bank] <= model.lossy_floor) begin
        below++;
        if (below <= 5)
          $display("cycle %0d: port %0d wrote a lossy cell to bank %0d with %0d free cells", w.cycle,
                   w.port, w.bank, BANK_DEPTH - written[w.bank]);
      end
    end
    written[w.bank]++;
  end
  $display("fewest free cells a lossy write left in a bank: %0d (LOSSY_FLOOR %0d)", lowest,
           model.lossy_floor);
  check(below == 0, $sformatf("%0d lossy cells took a bank's last LOSSY_FLOOR cells", below));
endtask

task automatic ing_check_logs(input longint from_cycle, input longint to_cycle, input string what);
  /*verilator no_inline_task*/
  model.log_check(from_cycle, to_cycle);
  foreach (model.log_messages[i]) $display("cell log: %s", model.log_messages[i]);
  $display("%s: %0d log refunds due in cycles %0d to %0d, %0d exactly on time, %0d errors", what,
           model.log_expected, from_cycle, to_cycle, model.log_matched, model.log_errors);
  check(model.log_errors == 0, $sformatf("%s: %0d log refund errors", what, model.log_errors));
endtask

// Circuits open, sinks take every beat, every frame leaves
task automatic ing_drain_and_check();
  /*verilator no_inline_task*/
  foreach (traffic.enable[p]) traffic.enable[p] = 0;
  foreach (traffic.period_cycles[p]) traffic.period_cycles[p] = 0;
  disc_stop_ports();
  traffic.sink_mode[NUM_PORTS] = 0;
  rate_open_circuits();
  drain(drain_limit_ns);
  adm_final_checks();
  $display("lossless frames lost: %0d (target 0)", adm_lossless_lost());
  rate_report_discards();
endtask

// ROW 15 CASE
// The fill, then lossless 65-byte frames at line rate from port 6, or from every port, with the
// MAC at the longest pause delay of the contract. The lossy ports go on with the fill meanwhile.
task automatic test_ing_row15(input bit every_port);
  /*verilator no_inline_task*/
  longint start_cycle;
  longint fill_start;
  longint fill_end;
  longint closed_end;
  start_cycle = longint'(cycle);
  ends_with_drain = 0;
  check_drain_start = 0;
  check_utilization = 0;
  fork
    rate_watch_ready();
  join_none
  ing_need_probes();
  ing_calibrate();
  ing_fill(fill_start, fill_end);

  for (int p = 0; p < NUM_PORTS; p++)
  if (every_port || p == IngLosslessPort) begin
    traffic.period_cycles[p] = 0;
    traffic.port_dest[p] = p;
    traffic.port_len[p] = MinFrame + 1;
    traffic.port_classes[p] = every_port ? disc_lossless_mask() : (1 << IngLosslessClass);
    traffic.load_pct[p] = 100;
    traffic.enable[p] = 1;
  end
  wait_ns(IngLosslessNs);
  closed_end = longint'(cycle);
  ing_drain_and_check();
  ing_report_spare(fill_start, fill_end);
  ing_check_floor(fill_start, closed_end);
  rate_report_ingress(0);
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

// DISCARDS AT THE HIGHEST RATE
// Every port at bus rate with errored or oversize frames. The cell that holds the last beat of
// an errored frame is not stored, so 287-beat frames (9,184 bytes) store 143 cells in 287
// cycles, and an oversize frame of 289 beats (9,217 to 9,248 bytes) stores 144. Both come
// within 0.002 of the half cell a cycle that bounds any port, and 65-byte errored frames store
// one cell in three cycles.
task automatic test_ing_discard();
  /*verilator no_inline_task*/
  int kind;
  int len;
  int apart;
  longint start_cycle;
  longint burst_start;
  longint burst_end;
  longint last_write;
  longint due_end;
  longint back_cycle;
  longint end_ns;
  int written;
  int returned;
  int written_all;
  int returned_all;
  int stored;
  logic [31:0] free_cells;

  if (!$value$plusargs("disc_kind=%d", kind)) kind = DiscKindError;
  if (!$value$plusargs("disc_len=%d", len)) len = IngLongError;
  if (!$value$plusargs("disc_apart=%d", apart)) apart = 0;
  start_cycle = longint'(cycle);
  ends_with_drain = 0;
  fork
    rate_watch_ready();
  join_none
  ing_need_probes();

  traffic.len_min = len;
  traffic.len_max = len;
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_DESTS - 1;
  traffic.bad_pct = 100;
  traffic.bad_kind = kind;
  burst_start = longint'(cycle);
  disc_start_ports(apart);
  wait_ns(traffic_ns);
  burst_end = longint'(cycle);
  disc_stop_ports();

  // every refund due, then the free count back
  last_write = burst_start;
  foreach (model.log_writes[i])
  if (model.log_writes[i].cycle > last_write) last_write = model.log_writes[i].cycle;
  due_end = last_write + model.log_delay + 1;
  while (longint'(cycle) <= due_end) @(posedge clk);
  back_cycle = -1;
  end_ns = longint'(timebase_ns) + IngRecoverNs;
  while (back_cycle < 0 && longint'(timebase_ns) < end_ns) begin
    read_reg(RegFreeCells, free_cells);
    if (free_cells == NUM_CELLS) back_cycle = longint'(cycle);
  end
  check(back_cycle >= 0, $sformatf("FREE_CELLS %0d of %0d, %0d ns after the last refund was due",
                                   free_cells, NUM_CELLS, IngRecoverNs));
  $display("last write in cycle %0d, last refund due in cycle %0d, FREE_CELLS back by cycle %0d",
           last_write, due_end - 1, back_cycle);

  // return rate against the write rate, port by port
  written_all  = 0;
  returned_all = 0;
  stored = (kind == DiscKindOversize) ? cells_of(MaxFrame) : cells_of(len) - 1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    model.log_rates(p, burst_start, burst_end, written, returned);
    written_all += written;
    returned_all += returned;
    $display("port %0d: %0d cells written in %0d cycles (%.4f a cycle), %0d returned one delay later",
             p, written, burst_end - burst_start, real'(written) / real'(burst_end - burst_start),
             returned);
    check(written > 0 && returned == written, $sformatf(
          "port %0d: %0d cells returned against %0d written", p, returned, written));
  end
  $display("return rate %.4f cells a cycle, write rate %.4f (highest a port can discard %0d/%0d x %0d ports = %.4f)",
           real'(returned_all) / real'(burst_end - burst_start),
           real'(written_all) / real'(burst_end - burst_start), stored,
           (len + BeatBytes - 1) / BeatBytes, NUM_PORTS,
           real'(NUM_PORTS * stored) / real'((len + BeatBytes - 1) / BeatBytes));

  // good frames afterwards, whose cells must never be refunded by a log
  ing_check_logs(burst_start, longint'(cycle), "discard burst");
  traffic.bad_kind = -1;
  rate_open_circuits();
  disc_good_traffic();
  rate_report_discards();
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

// PARITY FILL
// Port p starts a 1,230-byte lossy frame every 48 cycles (line rate) from cycle c + p, so every
// port ends its cells in the cycles in which it owns a pair of one parity. Lossless frames of
// 64 to 200 bytes then come from every port at line rate, with a MAC delay drawn at each XOFF
// rise from 0 to 1 us. No lossless frame may be lost, and no port may count DROP_NOBUF.
localparam int IngParityFrames = 86;
localparam int IngParityLen = 1230;
localparam int IngParityPeriod = 48;  // cycles of one 1,230-byte frame at line rate
localparam int IngParityLead = 8;  // cycles from the setup to the first start
localparam int IngBurstNs = 8000;
localparam int IngBurstLenMax = 200;
localparam int IngBurstShortPct = 80;  // frames of 65 bytes, the rest of 64 to 200

task automatic test_ing_parity_fill();
  /*verilator no_inline_task*/
  longint start_cycle;
  longint origin;
  longint burst_start;
  longint first_loss;
  logic [31:0] v;
  int pair_cells[NUM_PAIRS];
  string line;
  int refused;
  int refused_mid;
  int fill_free;
  int lost[NUM_PORTS];
  int lost_all;
  int nobuf;

  start_cycle = longint'(cycle);
  ends_with_drain = 0;
  ing_need_probes();

  // lossy fill
  traffic.dest_lo = 0;
  traffic.dest_hi = NUM_DESTS - 1;
  @(negedge clk);
  origin = longint'(cycle) + IngParityLead;
  traffic.period_origin = origin;
  for (int p = 0; p < NUM_PORTS; p++) begin
    traffic.port_len[p] = IngParityLen;
    traffic.port_classes[p] = disc_lossy_mask();
    traffic.period_cycles[p] = IngParityPeriod;
    traffic.period_skew[p] = p;
    traffic.port_frames[p] = IngParityFrames;
    traffic.load_pct[p] = 100;
    traffic.enable[p] = 1;
  end
  while (longint'(cycle) < origin + IngParityFrames * IngParityPeriod + NUM_PORTS) @(posedge clk);
  for (int p = 0; p < NUM_PORTS; p++)
  check(traffic.port_frames[p] == 0, $sformatf(
        "port %0d sent %0d of its %0d fill frames", p, IngParityFrames - traffic.port_frames[p],
        IngParityFrames));

  foreach (pair_cells[k]) pair_cells[k] = 0;
  foreach (model.log_writes[i])
  if (model.log_writes[i].cycle >= origin) pair_cells[model.log_writes[i].bank/2]++;
  line = "fill: cells written to pairs 0 to 7:";
  foreach (pair_cells[k]) line = $sformatf("%s %0d", line, pair_cells[k]);
  $display("%s", line);
  read_reg(RegFreeCells, v);
  fill_free = int'(v);
  disc_sum_drops(PortDropSop, refused);
  disc_sum_drops(PortDropMid, refused_mid);
  refused += refused_mid;
  $display("fill: %0d cells in use, %0d lossy frames refused", NUM_CELLS - fill_free, refused);

  // lossless burst
  @(negedge clk);
  traffic.xoff_delay_ns = 0;
  traffic.xoff_delay_max_ns = adm_mac_delay();
  traffic.len_min = MinFrame;
  traffic.len_max = IngBurstLenMax;
  traffic.port_len_pct = IngBurstShortPct;
  for (int p = 0; p < NUM_PORTS; p++) begin
    traffic.port_len[p] = MinFrame + 1;
    traffic.port_classes[p] = disc_lossless_mask();
    traffic.period_cycles[p] = 0;
    traffic.port_frames[p] = -1;
  end
  burst_start = longint'(cycle);
  disc_polling = 1;
  fork
    disc_poll_free();
  join_none
  wait_ns(IngBurstNs);
  disc_polling = 0;
  disc_stop_ports();

  // drain on the default schedule
  start_default_schedule(slot_ns, 1000);
  drain(drain_limit_ns);
  adm_final_checks();

  // every port, lossless frames lost and DROP_NOBUF
  lost_all = 0;
  first_loss = -1;
  foreach (lost[p]) lost[p] = 0;
  foreach (model.frames[i])
  if (model.counted(i) && model.frames[i].fate == FATE_ELIGIBLE &&
      model.frames[i].departures == 0 && model.lossless[model.frames[i].cls]) begin
    lost[model.frames[i].port]++;
    lost_all++;
    if (first_loss < 0 || model.frames[i].arrive_last_cycle < first_loss)
      first_loss = model.frames[i].arrive_last_cycle;
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    read_reg(16'(RegPortCounters + 16'h40 * p + PortDropNobuf), v);
    nobuf = int'(v);
    $display("port %0d: %0d lossless frames lost, DROP_NOBUF %0d", p, lost[p], nobuf);
    check(lost[p] == 0, $sformatf("port %0d lost %0d lossless frames", p, lost[p]));
    check(nobuf == 0, $sformatf("port %0d DROP_NOBUF %0d", p, nobuf));
  end
  if (first_loss >= 0)
    $display("first lossless frame lost: last beat %0d cycles into the burst, FREE_CELLS %0d",
             first_loss - burst_start, disc_sample_free[disc_sample_at(first_loss)]);
  $display("lowest FREE_CELLS in the burst: %0d", disc_lowest_free());
  $display("lossless frames lost: %0d (target 0)", lost_all);
  rate_report_discards();
  $display("simulated cycles: %0d", longint'(cycle) - start_cycle);
endtask

task automatic tests_ingress(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "ing_row15": test_ing_row15(0);
    "ing_row15_all": test_ing_row15(1);
    "ing_discard": test_ing_discard();
    "ing_parity_fill": test_ing_parity_fill();
    default: found = 1'b0;
  endcase
endtask
