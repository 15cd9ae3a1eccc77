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
  import htm_tb_sb_pkg::*;

  localparam int ClassLsb = 0;
  localparam int DestLsb = 3;
  localparam int SourceLsb = DestLsb + DEST_W;
  localparam int ErrorBit = SourceLsb + PORT_W;

  htm_tb_rng rng;
  int credit;

  initial rng = null;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
      credit = 0;
    end else begin
      if (rng == null) rng = new(traffic.seed * 64 + 48 + OUTPUT);

      // TRANSFER
      if (tvalid && tready)
        sb.beat(OUTPUT, tdata, tkeep, tlast, tuser[ErrorBit], int'(tuser[SourceLsb+:PORT_W]),
                int'(tuser[DestLsb+:DEST_W]), int'(tuser[ClassLsb+:3]), longint'(cycle),
                longint'(timebase_ns));

      // READY FOR THE NEXT CYCLE
      if (tvalid && tready)
        credit = credit - CreditScale * ($countones(tkeep) + (tlast ? FrameOverhead : 0));
      if (credit < CreditScale * 2 * BeatBytes) credit = credit + LineCreditPerCycle;
      if (!run) tready <= 1'b0;
      else
        case (traffic.sink_mode[OUTPUT])
          1: tready <= credit >= 0;
          2: tready <= rng.percent(traffic.sink_ready_pct);
          default: tready <= 1'b1;
        endcase
    end
  end

endmodule
