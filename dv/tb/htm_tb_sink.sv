// Sink of one uplink or of the packet path, handing every transferred beat to the scoreboard.

// SINK PLANS AND TRUNCATION FIGURES
package htm_tb_sink_pkg;
  localparam int TruncLag = 4;
  localparam int SweepCycles = 48;  // the last 100 ns before a deadline
  localparam int MaxOutputs = 17;

  typedef enum int {
    BEAT_FIRST,
    BEAT_MIDDLE,
    BEAT_LAST
  } beat_kind_e;

  // sweep of sink mode 5: stall start, kind of the stalled beat and stall length per slot
  int sweep_index[MaxOutputs];
  int stall_hits[3][SweepCycles+1];  // stalls begun, by beat kind and cycles before D
  int stalls_past_lag;  // stalls that held a beat of a frame in progress past D + TRUNC_LAG

  // the truncation rule as seen on every uplink
  int rule_frames;  // frames in progress at D
  int rule_truncated;  // of those, ended by a truncating beat
  int rule_late_max = -1;  // latest truncating beat offered, in cycles after D
  int rule_bound_max = -1 << 30;  // latest truncating beat offered, in cycles after its bound
  int rule_violations;

  // sink mode 7: held first beats and the time to spare when each was taken
  localparam int CloseSpareMin = 0;  // ns
  localparam int CloseSpareSteps = 10;
  int close_holds;
  int close_spare_hits[CloseSpareSteps];

  // sink mode 8: tready low from hold_from to hold_to, both cycles included
  longint hold_from[MaxOutputs];
  longint hold_to[MaxOutputs];
endpackage

module htm_tb_sink #(
    parameter int OUTPUT  = 0,
    parameter int PORT_W  = 3,
    parameter int DEST_W  = 6,
    parameter int TUSER_W = 13
) (
    input wire clk,
    input wire rst_n,
    input wire run,
    input wire [63:0] cycle,
    input wire [63:0] timebase_ns,
    input wire [255:0] tdata,
    input wire [31:0] tkeep,
    input wire tlast,
    input wire [TUSER_W-1:0] tuser,
    input wire tvalid,
    output logic tready
);
  import htm_tb_pkg::*;
  import htm_tb_ref_pkg::*;
  import htm_tb_sb_pkg::*;
  import htm_tb_sink_pkg::*;

  localparam int ClassLsb = 0;
  localparam int DestLsb = 3;
  localparam int SourceLsb = DestLsb + DEST_W;
  localparam int ErrorBit = SourceLsb + PORT_W;
  localparam int StallLeadNs = 300;
  localparam int StallTailNs = 50;
  localparam int SweepGiveUp = 8;  // cycles past the deadline a sweep stall may still begin
  localparam int CloseStallNs = 150;

  htm_tb_rng rng;
  int credit;
  int stall_left;
  bit holding;  // a beat offered and not yet taken
  bit slot_running;
  longint slot_deadline;
  longint offer_cycle;  // first cycle the beat now offered was offered

  // frame in progress on the port, from its first offer
  bit in_frame;
  int frame_window;
  longint first_offer;
  bit frame_counted;  // in progress at D
  bit lag_pending;  // the beat offered at D + TRUNC_LAG is not taken yet
  longint bound;  // the truncating beat is offered no later than this, -1 while unknown

  int sweep_window;  // last window given a sweep stall
  int hold_window;  // last window whose first offered beat was held
  int stall_window;  // window of the present stall of mode 7
  bit stall_done;
  longint release_cycle;
  longint release_spare;

  initial rng = null;

  // The controller moves to the next slot at a rising edge, so its deadline is read at the
  // falling edge to keep both simulators in step.
  always @(negedge clk) begin
    slot_running  <= tb_htm_top.u_optical.running;
    slot_deadline <= tb_htm_top.u_optical.deadline;
  end

  // D of a window: the deadline cycle, or the cycle after circuit_down, whichever comes first
  function automatic longint close_cycle(input int w);
    longint d;
    if (w < 0) return -1;
    d = model.windows[w].deadline_cycle;
    if (model.windows[w].down_cycle >= 0 && (d < 0 || model.windows[w].down_cycle + 1 < d))
      d = model.windows[w].down_cycle + 1;
    return d;
  endfunction

  function automatic void rule_error(input string what);
    rule_violations++;
    check(0, $sformatf("uplink %0d cycle %0d: %s", OUTPUT, cycle, what));
  endfunction

  // Kind of the beat the port will offer next, seen after this cycle's transfer
  function automatic beat_kind_e next_kind(input bit held);
    int remaining;
    if (held) return !sb.st[OUTPUT].active ? BEAT_FIRST : tlast ? BEAT_LAST : BEAT_MIDDLE;
    if (!sb.st[OUTPUT].active) return BEAT_FIRST;
    if (sb.st[OUTPUT].id < 0) return BEAT_MIDDLE;
    remaining = model.frames[sb.st[OUTPUT].id].len - sb.st[OUTPUT].offset;
    return (remaining <= BeatBytes) ? BEAT_LAST : BEAT_MIDDLE;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    longint c;
    longint d;
    longint deadline_cycle;
    bit new_offer;
    int w;
    int plan;
    int offset;
    int held_id;
    if (!rst_n) begin
      tready <= (traffic != null) && traffic.sink_ready_in_reset;
      credit = 0;
      stall_left = 0;
      holding = 0;
      in_frame = 0;
      lag_pending = 0;
      sweep_window = -1;
      hold_window = -1;
      stall_window = -1;
      stall_done = 0;
      release_cycle = -1;
    end else begin
      if (rng == null) rng = new(traffic.seed * 64 + 48 + OUTPUT);
      c = longint'(cycle);
      new_offer = tvalid && !holding;
      if (new_offer) offer_cycle = c;

      // FRAME START
      if (new_offer && !in_frame) begin
        in_frame = 1;
        first_offer = c;
        frame_window = (OUTPUT < model.num_ports) ? model.open_window[OUTPUT] : -1;
        frame_counted = 0;
        lag_pending = 0;
        bound = -1;
        sb.frame_held[OUTPUT] = 0;
        if (OUTPUT < model.num_ports) sb.offer_window[OUTPUT] = frame_window;
      end

      // TRUNCATION RULE
      // D is known one edge ahead, because the controller model records both events then.
      d = in_frame ? close_cycle(frame_window) : -1;
      if (in_frame && d >= 0 && c >= d) begin
        if (first_offer > d) begin
          if (new_offer && c == first_offer)
            rule_error($sformatf(
                       "first beat offered %0d cycles after D (cycle %0d, %s)",
                       c - d,
                       d,
                       (model.windows[frame_window].down_cycle + 1 == d) ? "circuit_down" :
                           "deadline"
                       ));
        end else begin
          if (!frame_counted) begin
            frame_counted = 1;
            rule_frames++;
          end
          if (new_offer && tlast && tuser[ErrorBit] && c - d > rule_late_max)
            rule_late_max = int'(c - d);
          if (new_offer && c > d + TruncLag) begin
            if (!(tlast && tuser[ErrorBit]))
              rule_error($sformatf(
                         "beat offered %0d cycles after D (cycle %0d) is not the truncating beat (tlast %0d, marker %0d)",
                         c - d,
                         d,
                         tlast,
                         tuser[ErrorBit]
                         ));
            if (bound >= 0 && c - bound > rule_bound_max) rule_bound_max = int'(c - bound);
          end
          if (c == d + TruncLag) begin
            if (tvalid) lag_pending = 1;
            else bound = d + TruncLag + 1;
          end
          if (bound >= 0 && c == bound && !tvalid)
            rule_error($sformatf(
                       "frame still open with no beat offered at cycle %0d, D %0d (bound %0d)",
                       c,
                       d,
                       bound
                       ));
        end
      end

      // TRANSFER
      deadline_cycle = (frame_window >= 0) ? model.windows[frame_window].deadline_cycle : -1;
      if (tvalid && !tready && in_frame && (deadline_cycle < 0 || c < deadline_cycle))
        sb.frame_held[OUTPUT] = 1;
      if (tvalid && tready) begin
        sb.offer_cycle[OUTPUT] = offer_cycle;
        sb.beat(OUTPUT, tdata, tkeep, tlast, tuser[ErrorBit], int'(tuser[SourceLsb+:PORT_W]),
                int'(tuser[DestLsb+:DEST_W]), int'(tuser[ClassLsb+:3]), c, longint'(timebase_ns));
        if (lag_pending) begin
          lag_pending = 0;
          bound = (c + 1 > d + TruncLag + 1) ? c + 1 : d + TruncLag + 1;
          if (c > d + TruncLag && !tlast) stalls_past_lag++;
        end
        if (tlast) begin
          if (frame_counted && tuser[ErrorBit]) rule_truncated++;
          in_frame = 0;
        end
      end
      holding = tvalid && !tready;

      // READY FOR THE NEXT CYCLE
      if (tvalid && tready)
        credit = credit - CreditScale * ($countones(tkeep) + (tlast ? FrameOverhead : 0));
      if (credit < CreditScale * 2 * BeatBytes) credit = credit + LineCreditPerCycle;
      if (!run) tready <= traffic.sink_ready_in_reset;
      else
        case (traffic.sink_mode[OUTPUT])
          1: tready <= credit >= 0;
          2: tready <= rng.percent(traffic.sink_ready_pct);
          3: begin
            // stalls of random length at random times
            if (stall_left > 0) stall_left--;
            else if (rng.percent(traffic.sink_stall_pct))
              stall_left = rng.range(1, traffic.sink_stall_max);
            tready <= (stall_left == 0);
          end
          4: begin
            // nearly stopped around the deadline, so frames in flight run into it
            if (slot_running && longint'(timebase_ns) + StallLeadNs >= slot_deadline &&
                longint'(timebase_ns) < slot_deadline + StallTailNs)
              tready <= rng.percent(10);
            else tready <= 1'b1;
          end
          5: begin
            // paced to line rate, with one stall a window begun on a beat of the planned kind
            w = (OUTPUT < model.num_ports) ? model.open_window[OUTPUT] : -1;
            if (stall_left > 0) stall_left--;
            else if (w >= 0 && w != sweep_window) begin
              deadline_cycle = (model.windows[w].deadline_ns * 12 + 24) / 25;
              plan = sweep_index[OUTPUT];
              offset = int'(deadline_cycle - (c + 1));
              if (offset < -SweepGiveUp) begin
                sweep_window = w;
                sweep_index[OUTPUT]++;
              end else if (offset <= plan % (SweepCycles + 1) &&
                           next_kind(tvalid && !tready) == beat_kind_e'((plan / (SweepCycles + 1)) % 3)) begin
                stall_left = 1 + (plan * 29) % 64;
                if (offset >= 0) stall_hits[(plan/(SweepCycles+1))%3][offset]++;
                sweep_window = w;
                sweep_index[OUTPUT]++;
              end
            end
            tready <= (stall_left == 0) && credit >= 0;
          end
          6: begin
            // the first beat offered in a window waits one cycle
            w = (OUTPUT < model.num_ports) ? model.open_window[OUTPUT] : -1;
            if (w >= 0 && w != hold_window) begin
              if (tvalid) hold_window = w;
              tready <= tvalid;
            end else tready <= 1'b1;
          end
          7: begin
            // In the last CloseStallNs of a window, hold the first beat of the next frame and
            // take it when the frame has a set number of ns to spare, one more ns at each
            // hold. Other beats there wait one cycle each.
            w = (OUTPUT < model.num_ports) ? model.open_window[OUTPUT] : -1;
            if (w != stall_window) begin
              stall_window = w;
              stall_done = 0;
              release_cycle = -1;
            end
            if (w < 0 || stall_done ||
                cycle_to_ns(c + 1) + CloseStallNs < model.windows[w].deadline_ns) begin
              tready <= 1'b1;
            end else if (tvalid && tready) begin
              if (release_cycle >= 0) begin
                stall_done = 1;
                if (release_spare >= CloseSpareMin &&
                    release_spare < CloseSpareMin + CloseSpareSteps)
                  close_spare_hits[release_spare-CloseSpareMin]++;
              end
              tready <= stall_done;
            end else if (tvalid && sb.st[OUTPUT].active) begin
              tready <= 1'b1;
            end else if (tvalid) begin
              if (release_cycle < 0) begin
                held_id = sb.decode_header(tdata, tkeep);
                release_spare = CloseSpareMin + close_holds % CloseSpareSteps;
                close_holds++;
                release_cycle = c + 1;
                if (held_id >= 0)
                  while (cycle_to_ns(release_cycle + 1) + model.frame_wire_ns(
                      model.frames[held_id].len) + release_spare <= model.windows[w].deadline_ns)
                    release_cycle++;
                if (held_id >= 0)
                  release_spare = model.windows[w].deadline_ns - cycle_to_ns(release_cycle) -
                      model.frame_wire_ns(model.frames[held_id].len);
              end
              tready <= (c + 1 >= release_cycle);
            end else begin
              tready <= 1'b0;
            end
          end
          8: tready <= c + 1 < hold_from[OUTPUT] || c + 1 > hold_to[OUTPUT];
          default: tready <= 1'b1;
        endcase
    end
  end

endmodule
