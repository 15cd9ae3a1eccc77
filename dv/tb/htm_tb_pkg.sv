package htm_tb_pkg;

  // FRAME AND LINE CONSTANTS
  localparam int MinFrame = 64;
  localparam int MaxFrame = 9216;
  localparam int BeatBytes = 32;
  localparam int CellBytes = 64;
  localparam int HeaderBytes = 16;
  localparam int NumClasses = 8;
  localparam int FrameOverhead = 20;
  localparam byte unsigned HeaderMagic = 8'hA5;

  // Line rate in 1/24 byte per cycle: 12.5 bytes/ns x 25/12 ns x 24.
  localparam int LineCreditPerCycle = 625;
  localparam int CreditScale = 24;

  // FRAME FATES
  typedef enum int {
    FATE_PENDING,
    FATE_ELIGIBLE,
    FATE_DROP_DEST,
    FATE_DROP_OVERSIZE,
    FATE_DROP_ERROR,
    FATE_DROP_RUNT,
    FATE_ABORTED
  } fate_e;

  // One ingress frame as the stimulus made it
  typedef struct {
    int unsigned id;
    int port;
    int dest;
    int cls;
    int unsigned seq;
    int len;
    bit err;
    fate_e fate;
    longint arrive_first_cycle;
    longint arrive_last_cycle;
    longint arrive_last_ns;
    int generation;  // reset count at arrival
    // departure
    int departures;
    int out;
    bit truncated;
    longint leave_first_cycle;
    longint leave_first_ns;
    longint leave_last_cycle;
    longint leave_last_ns;
    int window;
  } frame_t;

  // CHECK ACCOUNTING
  int unsigned checks_passed;
  int unsigned checks_failed;
  int unsigned failure_print_limit = 40;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= failure_print_limit) $error("check failed: %s", what);
      else if (checks_failed == failure_print_limit + 1)
        $error("check failed: %s (further failures are counted only)", what);
    end
  endfunction

  function automatic void summary();
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
  endfunction

  // RANDOM NUMBERS
  // Each model keeps its own generator so a seed gives the same stimulus in every simulator.
  class htm_tb_rng;
    int unsigned state;

    function new(int unsigned seed);
      state = seed * 32'h9E3779B9 + 32'h7F4A7C15;
      if (state == 0) state = 32'h1234567;
      void'(next());
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    // uniform in lo..hi
    function int range(int lo, int hi);
      if (hi <= lo) return lo;
      return lo + int'(next() % int'(hi - lo + 1));
    endfunction

    function bit percent(int pct);
      return int'(next() % 100) < pct;
    endfunction
  endclass

  // PAYLOAD
  // Byte i of frame id; bytes below HeaderBytes carry the header instead.
  function automatic byte unsigned pattern_byte(int unsigned id, int i);
    int unsigned mix;
    mix = id * 32'd2654435761 + i * 32'd40503 + (i >> 8) * 32'd97;
    return mix[23:16] ^ mix[7:0];
  endfunction

  function automatic byte unsigned frame_byte(int unsigned id, int port, int dest, int cls,
                                              int unsigned seq, int len, int i);
    case (i)
      0: return id[7:0];
      1: return id[15:8];
      2: return id[23:16];
      3: return id[31:24];
      4: return seq[7:0];
      5: return seq[15:8];
      6: return seq[23:16];
      7: return seq[31:24];
      8: return port[7:0];
      9: return dest[7:0];
      10: return cls[7:0];
      11: return HeaderMagic;
      12: return len[7:0];
      13: return len[15:8];
      14: return ~id[7:0];
      15: return ~id[15:8];
      default: return pattern_byte(id, i);
    endcase
  endfunction

  // Beats are built in a class so that each MAC calls one routine instead of an unrolled copy.
  class htm_tb_payload;
    static function logic [255:0] beat_data(int unsigned id, int port, int dest, int cls,
                                            int unsigned seq, int len, int offset);
      logic [255:0] data;
      for (int k = 0; k < BeatBytes; k++)
      data[8*k+:8] = (offset + k < len) ? frame_byte(id, port, dest, cls, seq, len, offset + k) :
          8'h00;
      return data;
    endfunction

    static function logic [31:0] beat_keep(int len, int offset);
      logic [31:0] keep;
      for (int k = 0; k < BeatBytes; k++) keep[k] = (offset + k < len);
      return keep;
    endfunction
  endclass

  // WIRE TIME
  // ceil((len + overhead) x time_per_byte / 65536) ns
  function automatic longint wire_ns(int len, int overhead, int time_per_byte);
    longint product;
    product = longint'(len + overhead) * longint'(time_per_byte);
    return (product + 65535) >>> 16;
  endfunction

  function automatic int cells_of(int len);
    return (len + CellBytes - 1) / CellBytes;
  endfunction

  // TRAFFIC SETTINGS
  // One object shared by the MAC and sink models, changed by the test between phases.
  class htm_tb_traffic;
    bit enable[];
    int load_pct[];  // of line rate
    int len_min;
    int len_max;
    int len_edge_pct;  // frames of 64, 65 or MaxFrame bytes whatever the range
    int dest_lo;
    int dest_hi;
    int port_dest[];  // one destination per port, negative for the range above
    int port_len[];  // one frame length per port, negative for the range
    int port_len_pct;  // share of the frames that take port_len, the rest from the range
    int port_frames[];  // frames a port may still start, negative for no limit
    bit class_enable[NumClasses];
    int bad_pct;  // frames with a discard reason of the stimulus
    int port_bad_pct[];  // per port, negative for bad_pct
    int port_classes[];  // per port, a mask of classes, negative for class_enable alone
    int bad_kind;  // 0 error bit, 1 runt, 2 oversize, 3 destination, negative for any
    bit allow_dest_error;
    int xoff_delay_ns;  // MAC response to XOFF, negative ignores XOFF
    int xoff_delay_max_ns;  // above xoff_delay_ns, a delay drawn at each XOFF rise
    int cell_gap;  // idle cycles between the cells of a frame, 0 for back-to-back beats
    // Sink modes: 0 always ready, 1 line rate, 2 random, 3 random stalls, 4 nearly stopped
    // around each deadline, 5 line rate with one planned stall a window, 6 first beat of each
    // window held a cycle, 7 first beats near the deadline held to a set time to spare, 8 low
    // over a span of cycles
    int sink_mode[];
    bit sink_ready_in_reset;  // tready high through the reset period as well
    int period_cycles[];  // per port, a frame start exactly every N cycles, 0 for paced load
    int period_skew[];  // per port, cycles added to period_origin
    longint period_origin;  // a cycle in which a periodic port may start a frame
    int sink_ready_pct;
    int sink_stall_pct;  // chance a cycle starts a stall
    int sink_stall_max;  // longest stall in cycles
    int seed;

    function new(int ports);
      enable = new[ports];
      load_pct = new[ports];
      port_dest = new[ports];
      port_len = new[ports];
      port_bad_pct = new[ports];
      port_classes = new[ports];
      sink_mode = new[ports + 1];
      period_cycles = new[ports];
      period_skew = new[ports];
      port_frames = new[ports];
      foreach (enable[p]) begin
        enable[p]    = 0;
        load_pct[p]  = 100;
        port_dest[p] = -1;
        port_len[p] = -1;
        port_bad_pct[p] = -1;
        port_classes[p] = -1;
        period_cycles[p] = 0;
        period_skew[p] = 0;
        port_frames[p] = -1;
      end
      port_len_pct = 100;
      period_origin = 0;
      foreach (sink_mode[o]) sink_mode[o] = 0;
      sink_ready_in_reset = 0;
      len_min = MinFrame;
      len_max = MaxFrame;
      len_edge_pct = 0;
      dest_lo = 0;
      dest_hi = 0;
      foreach (class_enable[c]) class_enable[c] = 1;
      bad_pct = 0;
      bad_kind = -1;
      allow_dest_error = 0;
      xoff_delay_ns = 500;
      xoff_delay_max_ns = -1;
      cell_gap = 0;
      sink_ready_pct = 70;
      sink_stall_pct = 2;
      sink_stall_max = 40;
      seed = 1;
    endfunction
  endclass

  htm_tb_traffic traffic;

  // timebase_ns as the testbench drives it
  function automatic longint cycle_to_ns(longint cycle);
    return (cycle * 25) / 12;
  endfunction

endpackage
