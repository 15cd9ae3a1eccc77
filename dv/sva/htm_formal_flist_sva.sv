// Concurrent form of the free-list ownership, count and progress checks of the formal harness.
module htm_formal_flist_sva (
    clk,
    rst_n,
    free_bank_avail,
    free_bank_push,
    ing_free_count,
    track_pop,
    track_held_q,
    list_count_all,
    flight_all,
    flight_total,
    expect_count_q
);

  parameter NUM_PORTS = 2;
  parameter NUM_DESTS = 2;
  parameter NUM_CELLS = 32;
  parameter NUM_BANKS = 4;
  parameter FLIGHT_W = 5;
  parameter PUSH_BOUND = 3;
  parameter AVAIL_BOUND = 4;

  `include "htm_defs.vh"

  localparam int ListW = INDEX_W + 1;
  localparam int FlightMax = (NUM_OUTPUTS + 1) * 2;

  input wire clk;
  input wire rst_n;
  input wire [NUM_BANKS-1:0] free_bank_avail;
  input wire [NUM_BANKS-1:0] free_bank_push;
  input wire [CNT_W-1:0] ing_free_count;
  input wire track_pop;
  input wire track_held_q;
  input wire [NUM_BANKS*ListW-1:0] list_count_all;
  input wire [NUM_BANKS*FLIGHT_W-1:0] flight_all;
  input wire [FLIGHT_W-1:0] flight_total;
  input wire [CNT_W-1:0] expect_count_q;

  wire push_starved = (flight_total != '0) && !(|free_bank_push);

  a_track_owned :
  assert property (@(posedge clk) disable iff (!rst_n) track_pop |-> !track_held_q);

  a_flight_max :
  assert property (@(posedge clk) disable iff (!rst_n) flight_total <= FlightMax);

  a_push_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_starved |-> ##[1:PUSH_BOUND-1] !push_starved);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (ing_free_count == $past(
      expect_count_q
  )));

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      wire [ListW-1:0] list_count = list_count_all[b*ListW+:ListW];
      wire [FLIGHT_W-1:0] flight = flight_all[b*FLIGHT_W+:FLIGHT_W];
      wire hidden = (list_count != '0) && !free_bank_avail[b];

      a_avail_backed :
      assert property (@(posedge clk) disable iff (!rst_n) free_bank_avail[b] |-> list_count != '0);

      a_push_given :
      assert property (@(posedge clk) disable iff (!rst_n) free_bank_push[b] |-> flight != '0);

      a_avail_progress :
      assert property (@(posedge clk) disable iff (!rst_n) hidden |-> ##[1:AVAIL_BOUND-1] !hidden);
    end
  endgenerate

endmodule
