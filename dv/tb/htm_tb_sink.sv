// Sink of one uplink or of the packet path, handing every transferred beat to the scoreboard.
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

  localparam int ClassLsb = 0;
  localparam int DestLsb = 3;
  localparam int SourceLsb = DestLsb + DEST_W;
  localparam int ErrorBit = SourceLsb + PORT_W;
  localparam int StallLeadNs = 300;
  localparam int StallTailNs = 50;

  htm_tb_rng rng;
  int credit;
  int stall_left;
  int window;
  longint close_cycle;
  bit holding;  // a beat offered and not yet taken
  bit slot_running;
  longint slot_deadline;
  longint offer_cycle;  // first cycle the beat now transferred was offered

  initial rng = null;

  // The controller moves to the next slot at a rising edge, so its deadline is read at the
  // falling edge to keep both simulators in step.
  always @(negedge clk) begin
    slot_running  <= tb_htm_top.u_optical.running;
    slot_deadline <= tb_htm_top.u_optical.deadline;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
      credit = 0;
      stall_left = 0;
      holding = 0;
    end else begin
      if (rng == null) rng = new(traffic.seed * 64 + 48 + OUTPUT);

      // TRANSFER
      if (tvalid && tready)
        sb.beat(OUTPUT, tdata, tkeep, tlast, tuser[ErrorBit], int'(tuser[SourceLsb+:PORT_W]),
                int'(tuser[DestLsb+:DEST_W]), int'(tuser[ClassLsb+:3]), longint'(cycle),
                longint'(timebase_ns));

      // CLOSE RULE
      // A frame in progress when its uplink closes ends with its next beat, marked. A beat
      // offered up to the cycle after the close was already on its way, and a stalled beat must
      // be held as offered, so only beats first offered later are held to it.
      offer_cycle = holding ? offer_cycle : longint'(cycle);
      holding = tvalid && !tready;
      if (tvalid && tready && OUTPUT < model.num_ports) begin
        window = sb.st[OUTPUT].window;
        if (window >= 0) begin
          close_cycle = model.windows[window].deadline_cycle;
          if (model.windows[window].down_cycle >= 0 &&
              (close_cycle < 0 || model.windows[window].down_cycle < close_cycle))
            close_cycle = model.windows[window].down_cycle;
          if (close_cycle >= 0 && offer_cycle >= close_cycle + 2)
            check(tlast && tuser[ErrorBit], $sformatf(
                  "uplink %0d cycle %0d (offered in cycle %0d): %s in cycle %0d, and this beat (tlast %0d, marker %0d) is not the marked end",
                  OUTPUT,
                  cycle,
                  offer_cycle,
                  (close_cycle == model.windows[window].down_cycle) ? "circuit_down" : "deadline",
                  close_cycle,
                  tlast,
                  tuser[ErrorBit]
                  ));
        end
      end

      // READY FOR THE NEXT CYCLE
      if (tvalid && tready)
        credit = credit - CreditScale * ($countones(tkeep) + (tlast ? FrameOverhead : 0));
      if (credit < CreditScale * 2 * BeatBytes) credit = credit + LineCreditPerCycle;
      if (!run) tready <= 1'b0;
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
          default: tready <= 1'b1;
        endcase
    end
  end

endmodule
