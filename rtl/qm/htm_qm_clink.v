// Cell-link RAM banks, shared by the ingress link writes and the walkers' link reads.
module htm_qm_clink (
    clk,
    rst_n,
    ing_qm_link_valid,
    ing_qm_link_cell,
    ing_qm_link_next,
    qm_ing_link_ready,
    lnk_rd_valid,
    lnk_rd_first,
    lnk_rd_cell,
    lnk_rd_bank,
    lnk_rd_granted,
    lnk_rd_data_valid,
    lnk_rd_data
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  // Not every unit uses every shared definition.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_READERS = 2 * NUM_OUTPUTS;  // two chains per walker
  localparam WR_SLOTS = 2;  // link writes held per port
  localparam NUM_WRITERS = NUM_PORTS * WR_SLOTS;
  localparam NUM_WR_PAIRS = NUM_WRITERS / 2;
  localparam NUM_RD_PAIRS = NUM_READERS / 2;
  localparam NUM_WR_QUADS = (NUM_WR_PAIRS + 1) / 2;
  localparam NUM_RD_QUADS = (NUM_RD_PAIRS + 1) / 2;
  localparam [NUM_BANKS-1:0] BANK_ONE = 1;

  input wire clk;
  input wire rst_n;

  // INGRESS LINK WRITES
  input wire [NUM_PORTS-1:0] ing_qm_link_valid;
  input wire [NUM_PORTS*CELL_W-1:0] ing_qm_link_cell;
  input wire [NUM_PORTS*CELL_W-1:0] ing_qm_link_next;
  output wire [NUM_PORTS-1:0] qm_ing_link_ready;

  // WALKER LINK READS
  input wire [NUM_READERS-1:0] lnk_rd_valid;
  input wire [NUM_OUTPUTS-1:0] lnk_rd_first;  // the even chain's read holds a first request
  input wire [NUM_READERS*CELL_W-1:0] lnk_rd_cell;
  input wire [NUM_READERS*NUM_BANKS-1:0] lnk_rd_bank;  // one-hot
  output wire [NUM_READERS-1:0] lnk_rd_granted;
  output wire [NUM_READERS-1:0] lnk_rd_data_valid;
  output wire [NUM_READERS*CELL_W-1:0] lnk_rd_data;

  // Every held write requests its bank, and a bank with a write request grants
  // no read. A read therefore never overtakes a write that transferred before
  // it was granted. The one exception is a first read (below), which waits only
  // for the writes held at its bank when it was raised.

  reg [NUM_PORTS-1:0] link_ready_q;
  reg [NUM_WRITERS-1:0] wslot_valid_q;
  reg [NUM_WRITERS*CELL_W-1:0] wslot_cell_q;
  reg [NUM_WRITERS*CELL_W-1:0] wslot_next_q;
  reg [NUM_WRITERS*NUM_BANKS-1:0] wslot_bank_q;  // one-hot
  reg [NUM_BANKS*NUM_WRITERS-1:0] wr_grant_q;  // bank-major
  reg [NUM_BANKS*NUM_READERS-1:0] rd_grant_q;  // bank-major
  wire [NUM_BANKS*NUM_WRITERS-1:0] wr_grant;
  wire [NUM_BANKS*NUM_READERS-1:0] rd_grant;
  wire [NUM_WRITERS-1:0] wslot_granted;
  wire [NUM_BANKS*CELL_W-1:0] bank_rdata;
  wire [CELL_W-1:0] bank_rdata_by_id[0:NUM_BANKS-1];
  reg [NUM_WR_PAIRS-1:0] wr_last_q;  // the second of the pair was granted last
  reg [NUM_RD_PAIRS-1:0] rd_last_q;
  reg [NUM_BANKS*NUM_WR_QUADS-1:0] wr_quad_last_q;  // per bank, the second pair was granted last
  reg [NUM_BANKS*NUM_RD_QUADS-1:0] rd_quad_last_q;
  reg [NUM_READERS-1:0] rd_data_valid_q;
  reg [NUM_READERS*BANK_W-1:0] rd_data_bank_q;

  genvar b;
  genvar w;
  genvar r;
  genvar p;
  genvar g;

  // WRITE SLOTS
  // A port fills its lower free slot. A granted slot is freed one cycle after
  // the grant, because the bank takes its address from the slot in that cycle.
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      wire [WR_SLOTS-1:0] port_slot_valid = wslot_valid_q[p*WR_SLOTS+:WR_SLOTS];
      wire [WR_SLOTS-1:0] port_slot_granted = wslot_granted[p*WR_SLOTS+:WR_SLOTS];
      wire port_push = ing_qm_link_valid[p] && link_ready_q[p];
      wire [WR_SLOTS-1:0] port_free = ~port_slot_valid;
      wire [WR_SLOTS-1:0] port_fill = port_free & (~port_free + 1'b1);
      wire [WR_SLOTS-1:0] port_load = port_push ? port_fill : {WR_SLOTS{1'b0}};
      wire [WR_SLOTS-1:0] port_valid_next = (port_slot_valid & ~port_slot_granted) | port_load;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wslot_valid_q[p*WR_SLOTS+:WR_SLOTS] <= {WR_SLOTS{1'b0}};
          link_ready_q[p] <= 1'b0;
        end else begin
          wslot_valid_q[p*WR_SLOTS+:WR_SLOTS] <= port_valid_next;
          link_ready_q[p] <= ~&port_valid_next;
        end
      end

      for (w = 0; w < WR_SLOTS; w = w + 1) begin : g_slot
        always @(posedge clk) begin
          if (port_load[w]) begin
            wslot_cell_q[(p*WR_SLOTS+w)*CELL_W+:CELL_W] <= ing_qm_link_cell[p*CELL_W+:CELL_W];
            wslot_next_q[(p*WR_SLOTS+w)*CELL_W+:CELL_W] <= ing_qm_link_next[p*CELL_W+:CELL_W];
            wslot_bank_q[(p*WR_SLOTS+w)*NUM_BANKS+:NUM_BANKS] <=
                BANK_ONE << ing_qm_link_cell[p*CELL_W+INDEX_W+:BANK_W];
          end
        end
      end
    end
  endgenerate

  assign qm_ing_link_ready = link_ready_q;

  // FIRST READS
  // A first read notes the slots that hold a write to its bank when it is raised, and once
  // those have been granted it may go ahead of newer writes. Its own entry was written
  // before the frame was enqueued, so no newer write can name it.
  reg [NUM_OUTPUTS*NUM_WRITERS-1:0] first_older_q;
  reg [NUM_OUTPUTS-1:0] first_seen_q;
  reg [NUM_OUTPUTS-1:0] first_clear_q;  // no older write waits at the read's bank
  wire [NUM_OUTPUTS-1:0] first_req;

  genvar o;
  generate
    for (o = 0; o < NUM_OUTPUTS; o = o + 1) begin : g_first
      localparam EVEN = o * 2;
      wire raised = lnk_rd_valid[EVEN] && lnk_rd_first[o] && !lnk_rd_granted[EVEN];
      wire [BANK_W-1:0] read_bank = lnk_rd_cell[EVEN*CELL_W+INDEX_W+:BANK_W];
      reg [NUM_WRITERS-1:0] same_bank;
      wire [NUM_WRITERS-1:0] older_next;
      integer i;

      always @(*) begin
        for (i = 0; i < NUM_WRITERS; i = i + 1) begin
          same_bank[i] = wslot_valid_q[i] && (wslot_cell_q[i*CELL_W+INDEX_W+:BANK_W] == read_bank);
        end
      end

      assign older_next = (first_seen_q[o] ? first_older_q[o*NUM_WRITERS+:NUM_WRITERS] : same_bank) &
          ~wslot_granted;
      assign first_req[o] = lnk_rd_valid[EVEN] && lnk_rd_first[o] && first_clear_q[o];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          first_seen_q[o]  <= 1'b0;
          first_clear_q[o] <= 1'b0;
        end else begin
          first_seen_q[o]  <= raised;
          first_clear_q[o] <= raised && (older_next == {NUM_WRITERS{1'b0}});
        end
      end

      always @(posedge clk) begin
        first_older_q[o*NUM_WRITERS+:NUM_WRITERS] <= older_next;
      end
    end
  endgenerate

  // BANK ARBITRATION
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      wire [NUM_WRITERS-1:0] bank_wr_req;
      wire [NUM_READERS-1:0] bank_rd_req;
      wire [NUM_OUTPUTS-1:0] bank_first_req;
      wire [NUM_OUTPUTS-1:0] bank_first_pick;
      wire [NUM_READERS-1:0] bank_first_grant;
      reg bank_first_took_q;  // a first read went ahead of a waiting write
      wire [NUM_WRITERS-1:0] bank_wr_pick;
      wire [NUM_READERS-1:0] bank_rd_pick;
      reg [INDEX_W-1:0] bank_addr;
      reg [CELL_W-1:0] bank_wdata;
      integer i;
      wire                   bank_en = |wr_grant_q[b*NUM_WRITERS+:NUM_WRITERS] ||
                                       |rd_grant_q[b*NUM_READERS+:NUM_READERS];
      wire bank_we = |wr_grant_q[b*NUM_WRITERS+:NUM_WRITERS];

      // A request granted last cycle is still presented, so it is masked here.
      for (w = 0; w < NUM_WRITERS; w = w + 1) begin : g_wr_req
        assign bank_wr_req[w] = wslot_valid_q[w] && wslot_bank_q[w*NUM_BANKS+b] &&
            !wr_grant_q[b*NUM_WRITERS+w];
      end

      for (r = 0; r < NUM_READERS; r = r + 1) begin : g_rd_req
        assign bank_rd_req[r] = lnk_rd_valid[r] && lnk_rd_bank[r*NUM_BANKS+b] &&
            !rd_grant_q[b*NUM_READERS+r];
      end

      for (o = 0; o < NUM_OUTPUTS; o = o + 1) begin : g_first_req
        assign bank_first_req[o] = first_req[o] && bank_rd_req[2*o];
        assign bank_first_grant[2*o] = bank_first_pick[o];
        assign bank_first_grant[2*o+1] = 1'b0;
      end

      // Requesters are arbitrated in a tree: the two slots of a port, or the
      // two chains of a walker, form a pair, and two pairs a quad. A round
      // robin picks a quad, and at each level below it the member that was not
      // granted last goes first. This keeps the round robin short.
      wire [2*NUM_WR_QUADS-1:0] bank_wr_pair_req_all;
      wire [2*NUM_RD_QUADS-1:0] bank_rd_pair_req_all;
      // The pick of a missing pair is unused.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*NUM_WR_QUADS-1:0] bank_wr_pair_pick_all;
      wire [2*NUM_RD_QUADS-1:0] bank_rd_pair_pick_all;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [NUM_WR_QUADS-1:0] bank_wr_quad_req;
      wire bank_wr_any = |bank_wr_quad_req;
      wire [NUM_RD_QUADS-1:0] bank_rd_quad_req;
      wire [NUM_WR_QUADS-1:0] bank_wr_quad_pick;
      wire [NUM_RD_QUADS-1:0] bank_rd_quad_pick;
      // A first read takes the bank from a waiting write at most every other cycle.
      wire bank_first_any = (|bank_first_req) && !(bank_first_took_q && bank_wr_any);

      for (g = 0; g < NUM_WR_PAIRS; g = g + 1) begin : g_wr_pair
        wire [1:0] pair_req = bank_wr_req[2*g+:2];
        wire take_second = pair_req[1] && (!pair_req[0] || !wr_last_q[g]);

        assign bank_wr_pair_req_all[g] = |pair_req;
        assign bank_wr_pick[2*g] = bank_wr_pair_pick_all[g] && !take_second;
        assign bank_wr_pick[2*g+1] = bank_wr_pair_pick_all[g] && take_second;
      end

      for (g = 0; g < NUM_RD_PAIRS; g = g + 1) begin : g_rd_pair
        wire [1:0] pair_req = bank_rd_req[2*g+:2];
        wire take_second = pair_req[1] && (!pair_req[0] || !rd_last_q[g]);

        assign bank_rd_pair_req_all[g] = |pair_req;
        assign bank_rd_pick[2*g] = bank_rd_pair_pick_all[g] && !take_second;
        assign bank_rd_pick[2*g+1] = bank_rd_pair_pick_all[g] && take_second;
      end

      // An odd pair count leaves the last quad with one pair.
      if (2 * NUM_WR_QUADS > NUM_WR_PAIRS) begin : g_wr_pad
        assign bank_wr_pair_req_all[2*NUM_WR_QUADS-1] = 1'b0;
      end

      if (2 * NUM_RD_QUADS > NUM_RD_PAIRS) begin : g_rd_pad
        assign bank_rd_pair_req_all[2*NUM_RD_QUADS-1] = 1'b0;
      end

      for (g = 0; g < NUM_WR_QUADS; g = g + 1) begin : g_wr_quad
        wire [1:0] quad_req = bank_wr_pair_req_all[2*g+:2];
        wire take_second = quad_req[1] && (!quad_req[0] || !wr_quad_last_q[b*NUM_WR_QUADS+g]);

        wire second_granted;

        if (4 * g + 2 < NUM_WRITERS) begin : g_second
          assign second_granted = |wr_grant_q[b*NUM_WRITERS+(4*g+2)+:2];
        end else begin : g_none
          assign second_granted = 1'b0;
        end

        assign bank_wr_quad_req[g] = |quad_req;
        assign bank_wr_pair_pick_all[2*g] = bank_wr_quad_pick[g] && !take_second;
        assign bank_wr_pair_pick_all[2*g+1] = bank_wr_quad_pick[g] && take_second;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            wr_quad_last_q[b*NUM_WR_QUADS+g] <= 1'b0;
          end else if (second_granted) begin
            wr_quad_last_q[b*NUM_WR_QUADS+g] <= 1'b1;
          end else if (|wr_grant_q[b*NUM_WRITERS+4*g+:2]) begin
            wr_quad_last_q[b*NUM_WR_QUADS+g] <= 1'b0;
          end
        end
      end

      for (g = 0; g < NUM_RD_QUADS; g = g + 1) begin : g_rd_quad
        wire [1:0] quad_req = bank_rd_pair_req_all[2*g+:2];
        wire take_second = quad_req[1] && (!quad_req[0] || !rd_quad_last_q[b*NUM_RD_QUADS+g]);

        wire second_granted;

        if (4 * g + 2 < NUM_READERS) begin : g_second
          assign second_granted = |rd_grant_q[b*NUM_READERS+(4*g+2)+:2];
        end else begin : g_none
          assign second_granted = 1'b0;
        end

        assign bank_rd_quad_req[g] = |quad_req;
        assign bank_rd_pair_pick_all[2*g] = bank_rd_quad_pick[g] && !take_second;
        assign bank_rd_pair_pick_all[2*g+1] = bank_rd_quad_pick[g] && take_second;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            rd_quad_last_q[b*NUM_RD_QUADS+g] <= 1'b0;
          end else if (second_granted) begin
            rd_quad_last_q[b*NUM_RD_QUADS+g] <= 1'b1;
          end else if (|rd_grant_q[b*NUM_READERS+4*g+:2]) begin
            rd_quad_last_q[b*NUM_RD_QUADS+g] <= 1'b0;
          end
        end
      end

      htm_rr_arb #(
          .N(NUM_WR_QUADS)
      ) u_wr_arb (
          .clk   (clk),
          .rst_n (rst_n),
          .req   (bank_wr_quad_req),
          .accept(bank_wr_any && !bank_first_any),
          .grant (bank_wr_quad_pick)
      );

      htm_rr_arb #(
          .N(NUM_RD_QUADS)
      ) u_rd_arb (
          .clk   (clk),
          .rst_n (rst_n),
          .req   (bank_rd_quad_req),
          .accept(!bank_wr_any && !bank_first_any),
          .grant (bank_rd_quad_pick)
      );

      htm_rr_arb #(
          .N(NUM_OUTPUTS)
      ) u_first_arb (
          .clk   (clk),
          .rst_n (rst_n),
          .req   (bank_first_req),
          .accept(bank_first_any),
          .grant (bank_first_pick)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_first_took_q <= 1'b0;
        end else begin
          bank_first_took_q <= bank_first_any && bank_wr_any;
        end
      end

      // First reads, then writes, then the other reads
      assign wr_grant[b*NUM_WRITERS+:NUM_WRITERS] = bank_first_any ? {NUM_WRITERS{1'b0}} : bank_wr_pick;
      assign rd_grant[b*NUM_READERS+:NUM_READERS] = bank_first_any ? bank_first_grant :
          (bank_wr_any ? {NUM_READERS{1'b0}} : bank_rd_pick);

      // ACCESS
      always @(*) begin
        bank_addr  = {INDEX_W{1'b0}};
        bank_wdata = {CELL_W{1'b0}};
        for (i = 0; i < NUM_WRITERS; i = i + 1) begin
          if (wr_grant_q[b*NUM_WRITERS+i]) begin
            bank_addr  = bank_addr | wslot_cell_q[i*CELL_W+:INDEX_W];
            bank_wdata = bank_wdata | wslot_next_q[i*CELL_W+:CELL_W];
          end
        end
        for (i = 0; i < NUM_READERS; i = i + 1) begin
          if (rd_grant_q[b*NUM_READERS+i]) begin
            bank_addr = bank_addr | lnk_rd_cell[i*CELL_W+:INDEX_W];
          end
        end
      end

      assign bank_rdata_by_id[b] = bank_rdata[b*CELL_W+:CELL_W];

      htm_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(CELL_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en),
          .we   (bank_we),
          .addr (bank_addr),
          .wdata(bank_wdata),
          .rdata(bank_rdata[b*CELL_W+:CELL_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_grant_q <= {(NUM_BANKS * NUM_WRITERS) {1'b0}};
      rd_grant_q <= {(NUM_BANKS * NUM_READERS) {1'b0}};
    end else begin
      wr_grant_q <= wr_grant;
      rd_grant_q <= rd_grant;
    end
  end

  // PAIR ORDER
  generate
    for (g = 0; g < NUM_WR_PAIRS; g = g + 1) begin : g_wr_last
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_last_q[g] <= 1'b0;
        end else if (wslot_granted[2*g+1]) begin
          wr_last_q[g] <= 1'b1;
        end else if (wslot_granted[2*g]) begin
          wr_last_q[g] <= 1'b0;
        end
      end
    end

    for (g = 0; g < NUM_RD_PAIRS; g = g + 1) begin : g_rd_last
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_last_q[g] <= 1'b0;
        end else if (lnk_rd_granted[2*g+1]) begin
          rd_last_q[g] <= 1'b1;
        end else if (lnk_rd_granted[2*g]) begin
          rd_last_q[g] <= 1'b0;
        end
      end
    end
  endgenerate

  // GRANTS BACK TO REQUESTERS
  generate
    for (w = 0; w < NUM_WRITERS; w = w + 1) begin : g_wr_done
      wire [NUM_BANKS-1:0] slot_grants;
      for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_col
        assign slot_grants[b] = wr_grant_q[b*NUM_WRITERS+w];
      end
      assign wslot_granted[w] = |slot_grants;
    end

    for (r = 0; r < NUM_READERS; r = r + 1) begin : g_rd_done
      wire [NUM_BANKS-1:0] reader_grants;
      for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_col
        assign reader_grants[b] = rd_grant_q[b*NUM_READERS+r];
      end
      assign lnk_rd_granted[r] = |reader_grants;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_data_valid_q[r] <= 1'b0;
        end else begin
          rd_data_valid_q[r] <= lnk_rd_granted[r] && lnk_rd_valid[r];
        end
      end

      always @(posedge clk) begin
        if (lnk_rd_granted[r]) begin
          rd_data_bank_q[r*BANK_W+:BANK_W] <= lnk_rd_cell[r*CELL_W+INDEX_W+:BANK_W];
        end
      end

      // READ RETURN
      assign lnk_rd_data[r*CELL_W+:CELL_W] = bank_rdata_by_id[rd_data_bank_q[r*BANK_W+:BANK_W]];
      assign lnk_rd_data_valid[r] = rd_data_valid_q[r];
    end
  endgenerate

endmodule
