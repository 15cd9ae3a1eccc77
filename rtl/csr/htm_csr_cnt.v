// Event counters of the register block with their read mux and byte-counter holding register.
module htm_csr_cnt (
    clk,
    rst_n,
    cnt_clear,
    cnt_rd_addr,
    cnt_rd_access,
    cnt_rd_port,
    cnt_rd_out,
    cnt_rd_glb,
    cnt_rd_hold,
    ing_ev_rx_frame,
    ing_ev_rx_bytes,
    ing_ev_drop,
    adm_ev_xoff_rise,
    rd_ev_tx_frame,
    rd_ev_tx_bytes,
    rd_ev_trunc,
    drn_ev_rewind,
    drn_ev_starved,
    sched_ev_commit,
    sched_ev_dup_row
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  // Not every unit uses every shared definition.
  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam P = NUM_PORTS;
  localparam O = NUM_OUTPUTS;
  localparam WORD_W = 32;
  localparam ADDR_W = 14;  // word address, PADDR[15:2]
  localparam TXB_W = 6;
  localparam DUP_W = $clog2(P + 1);

  // COUNTER WORDS
  localparam PORT_SLOTS = 32;  // PADDR[10:6]
  localparam PORT_REGS = 16;  // PADDR[5:2]
  localparam OUT_SLOTS = 32;  // PADDR[9:5]
  localparam OUT_REGS = 8;  // PADDR[4:2]
  localparam GLB_REGS = 4;  // PADDR[3:2]
  localparam REG_RX_FRAMES = 0;
  localparam REG_RX_BYTES_LO = 1;
  localparam REG_RX_BYTES_HI = 2;
  localparam REG_DROP_BASE = 3;  // DROP_ERROR, then the other reasons in DROP_* order
  localparam REG_XOFF_EVENTS = 11;
  localparam REG_TX_FRAMES = 0;
  localparam REG_TX_BYTES_LO = 1;
  localparam REG_TX_BYTES_HI = 2;
  localparam REG_TRUNCATED = 3;
  localparam REG_REWOUND = 4;
  localparam REG_COMMITS = 0;
  localparam REG_DUP_ROW = 1;
  localparam REG_STARVED = 2;

  input wire clk;
  input wire rst_n;
  input wire cnt_clear;
  input wire [ADDR_W-1:0] cnt_rd_addr;
  input wire cnt_rd_access;
  output wire [WORD_W-1:0] cnt_rd_port;  // high byte-counter words read zero
  output wire [WORD_W-1:0] cnt_rd_out;
  output wire [WORD_W-1:0] cnt_rd_glb;
  output wire [WORD_W-1:0] cnt_rd_hold;

  // EVENTS
  input wire [P-1:0] ing_ev_rx_frame;
  input wire [P*LEN_W-1:0] ing_ev_rx_bytes;
  input wire [P*NUM_DROPS-1:0] ing_ev_drop;
  input wire [P-1:0] adm_ev_xoff_rise;
  input wire [O-1:0] rd_ev_tx_frame;
  input wire [O*TXB_W-1:0] rd_ev_tx_bytes;
  input wire [O-1:0] rd_ev_trunc;
  input wire [O-1:0] drn_ev_rewind;
  input wire drn_ev_starved;
  input wire sched_ev_commit;
  input wire [P-1:0] sched_ev_dup_row;

  genvar gp, gr;
  integer k;

  // EVENT REGISTERS
  // Events are counted one cycle after they arrive, which keeps the byte-counter adds whole
  // cycles long.
  reg [P-1:0] ev_rx_frame_q;
  reg [P*LEN_W-1:0] ev_rx_bytes_q;
  reg [P*NUM_DROPS-1:0] ev_drop_q;
  reg [P-1:0] ev_xoff_rise_q;
  reg [O-1:0] ev_tx_frame_q;
  reg [O*TXB_W-1:0] ev_tx_bytes_q;
  reg [O-1:0] ev_trunc_q;
  reg [O-1:0] ev_rewind_q;
  reg ev_starved_q;
  reg ev_commit_q;
  reg [P-1:0] ev_dup_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_rx_frame_q  <= {P{1'b0}};
      ev_rx_bytes_q  <= {(P * LEN_W) {1'b0}};
      ev_drop_q      <= {(P * NUM_DROPS) {1'b0}};
      ev_xoff_rise_q <= {P{1'b0}};
      ev_tx_frame_q  <= {O{1'b0}};
      ev_tx_bytes_q  <= {(O * TXB_W) {1'b0}};
      ev_trunc_q     <= {O{1'b0}};
      ev_rewind_q    <= {O{1'b0}};
      ev_starved_q   <= 1'b0;
      ev_commit_q    <= 1'b0;
      ev_dup_row_q   <= {P{1'b0}};
    end else begin
      ev_rx_frame_q  <= ing_ev_rx_frame;
      ev_rx_bytes_q  <= ing_ev_rx_bytes;
      ev_drop_q      <= ing_ev_drop;
      ev_xoff_rise_q <= adm_ev_xoff_rise;
      ev_tx_frame_q  <= rd_ev_tx_frame;
      ev_tx_bytes_q  <= rd_ev_tx_bytes;
      ev_trunc_q     <= rd_ev_trunc;
      ev_rewind_q    <= drn_ev_rewind;
      ev_starved_q   <= drn_ev_starved;
      ev_commit_q    <= sched_ev_commit;
      ev_dup_row_q   <= sched_ev_dup_row;
    end
  end

  wire [PORT_SLOTS*PORT_REGS*WORD_W-1:0] port_view;
  wire [OUT_SLOTS*OUT_REGS*WORD_W-1:0] out_view;
  wire [GLB_REGS*WORD_W-1:0] glb_view;
  wire [PORT_SLOTS*WORD_W-1:0] port_bytes_hi;
  wire [OUT_SLOTS*WORD_W-1:0] out_bytes_hi;
  wire [PORT_SLOTS-1:0] port_carry;
  wire [OUT_SLOTS-1:0] out_carry;

  // PORT COUNTERS
  generate
    for (gp = 0; gp < PORT_SLOTS; gp = gp + 1) begin : g_port
      if (gp < P) begin : g_used
        reg [WORD_W-1:0] rx_frames_q;
        reg [WORD_W-1:0] rx_bytes_lo_q;
        reg [WORD_W-1:0] rx_bytes_hi_q;
        reg rx_carry_q;  // carry of the low word, added to the high word a cycle later
        reg [WORD_W-1:0] xoff_events_q;
        reg [NUM_DROPS*WORD_W-1:0] drop_q;
        wire [WORD_W:0] rx_bytes_sum = {1'b0, rx_bytes_lo_q} +
            {{(WORD_W + 1 - LEN_W) {1'b0}}, ev_rx_bytes_q[gp*LEN_W+:LEN_W]};

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            rx_frames_q   <= {WORD_W{1'b0}};
            rx_bytes_lo_q <= {WORD_W{1'b0}};
            rx_bytes_hi_q <= {WORD_W{1'b0}};
            rx_carry_q    <= 1'b0;
            xoff_events_q <= {WORD_W{1'b0}};
          end else if (cnt_clear) begin
            rx_frames_q   <= {WORD_W{1'b0}};
            rx_bytes_lo_q <= {WORD_W{1'b0}};
            rx_bytes_hi_q <= {WORD_W{1'b0}};
            rx_carry_q    <= 1'b0;
            xoff_events_q <= {WORD_W{1'b0}};
          end else begin
            rx_bytes_hi_q <= rx_bytes_hi_q + {{(WORD_W - 1) {1'b0}}, rx_carry_q};
            rx_carry_q    <= 1'b0;
            if (ev_rx_frame_q[gp]) begin
              rx_frames_q   <= rx_frames_q + 1'b1;
              rx_bytes_lo_q <= rx_bytes_sum[WORD_W-1:0];
              rx_carry_q    <= rx_bytes_sum[WORD_W];
            end
            if (ev_xoff_rise_q[gp]) begin
              xoff_events_q <= xoff_events_q + 1'b1;
            end
          end
        end

        for (gr = 0; gr < NUM_DROPS; gr = gr + 1) begin : g_drop
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              drop_q[gr*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
            end else if (cnt_clear) begin
              drop_q[gr*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
            end else if (ev_drop_q[gp*NUM_DROPS+gr]) begin
              drop_q[gr*WORD_W+:WORD_W] <= drop_q[gr*WORD_W+:WORD_W] + 1'b1;
            end
          end
          assign port_view[(gp*PORT_REGS+REG_DROP_BASE+gr)*WORD_W+:WORD_W] = drop_q[gr*WORD_W+:WORD_W];
        end

        assign port_view[(gp*PORT_REGS+REG_RX_FRAMES)*WORD_W+:WORD_W] = rx_frames_q;
        assign port_view[(gp*PORT_REGS+REG_RX_BYTES_LO)*WORD_W+:WORD_W] = rx_bytes_lo_q;
        assign port_view[(gp*PORT_REGS+REG_RX_BYTES_HI)*WORD_W+:WORD_W] = {WORD_W{1'b0}};
        assign port_view[(gp*PORT_REGS+REG_XOFF_EVENTS)*WORD_W+:WORD_W] = xoff_events_q;
        assign port_view[(gp*PORT_REGS+REG_XOFF_EVENTS+1)*WORD_W+:(PORT_REGS-REG_XOFF_EVENTS-1)*WORD_W] = {((PORT_REGS - REG_XOFF_EVENTS - 1) * WORD_W) {1'b0}};
        assign port_bytes_hi[gp*WORD_W+:WORD_W] = rx_bytes_hi_q;
        assign port_carry[gp] = rx_carry_q;
      end else begin : g_none
        assign port_view[gp*PORT_REGS*WORD_W+:PORT_REGS*WORD_W] = {(PORT_REGS * WORD_W) {1'b0}};
        assign port_bytes_hi[gp*WORD_W+:WORD_W] = {WORD_W{1'b0}};
        assign port_carry[gp] = 1'b0;
      end
    end
  endgenerate

  // OUTPUT COUNTERS
  generate
    for (gp = 0; gp < OUT_SLOTS; gp = gp + 1) begin : g_out
      if (gp < O) begin : g_used
        reg [WORD_W-1:0] tx_frames_q;
        reg [WORD_W-1:0] tx_bytes_lo_q;
        reg [WORD_W-1:0] tx_bytes_hi_q;
        reg tx_carry_q;
        reg [WORD_W-1:0] truncated_q;
        reg [WORD_W-1:0] rewound_q;
        wire [WORD_W:0] tx_bytes_sum = {1'b0, tx_bytes_lo_q} +
            {{(WORD_W + 1 - TXB_W) {1'b0}}, ev_tx_bytes_q[gp*TXB_W+:TXB_W]};

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            tx_frames_q   <= {WORD_W{1'b0}};
            tx_bytes_lo_q <= {WORD_W{1'b0}};
            tx_bytes_hi_q <= {WORD_W{1'b0}};
            tx_carry_q    <= 1'b0;
            truncated_q   <= {WORD_W{1'b0}};
            rewound_q     <= {WORD_W{1'b0}};
          end else if (cnt_clear) begin
            tx_frames_q   <= {WORD_W{1'b0}};
            tx_bytes_lo_q <= {WORD_W{1'b0}};
            tx_bytes_hi_q <= {WORD_W{1'b0}};
            tx_carry_q    <= 1'b0;
            truncated_q   <= {WORD_W{1'b0}};
            rewound_q     <= {WORD_W{1'b0}};
          end else begin
            if (ev_tx_frame_q[gp]) begin
              tx_frames_q <= tx_frames_q + 1'b1;
            end
            tx_bytes_lo_q <= tx_bytes_sum[WORD_W-1:0];
            tx_carry_q    <= tx_bytes_sum[WORD_W];
            tx_bytes_hi_q <= tx_bytes_hi_q + {{(WORD_W - 1) {1'b0}}, tx_carry_q};
            if (ev_trunc_q[gp]) begin
              truncated_q <= truncated_q + 1'b1;
            end
            if (ev_rewind_q[gp]) begin
              rewound_q <= rewound_q + 1'b1;
            end
          end
        end

        assign out_view[(gp*OUT_REGS+REG_TX_FRAMES)*WORD_W+:WORD_W] = tx_frames_q;
        assign out_view[(gp*OUT_REGS+REG_TX_BYTES_LO)*WORD_W+:WORD_W] = tx_bytes_lo_q;
        assign out_view[(gp*OUT_REGS+REG_TX_BYTES_HI)*WORD_W+:WORD_W] = {WORD_W{1'b0}};
        assign out_view[(gp*OUT_REGS+REG_TRUNCATED)*WORD_W+:WORD_W] = truncated_q;
        assign out_view[(gp*OUT_REGS+REG_REWOUND)*WORD_W+:WORD_W] = rewound_q;
        assign out_view[(gp*OUT_REGS+REG_REWOUND+1)*WORD_W+:(OUT_REGS-REG_REWOUND-1)*WORD_W] = {((OUT_REGS - REG_REWOUND - 1) * WORD_W) {1'b0}};
        assign out_bytes_hi[gp*WORD_W+:WORD_W] = tx_bytes_hi_q;
        assign out_carry[gp] = tx_carry_q;
      end else begin : g_none
        assign out_view[gp*OUT_REGS*WORD_W+:OUT_REGS*WORD_W] = {(OUT_REGS * WORD_W) {1'b0}};
        assign out_bytes_hi[gp*WORD_W+:WORD_W] = {WORD_W{1'b0}};
        assign out_carry[gp] = 1'b0;
      end
    end
  endgenerate

  // GLOBAL COUNTERS
  reg [WORD_W-1:0] commits_q;
  reg [WORD_W-1:0] dup_row_q;
  reg [WORD_W-1:0] starved_q;
  reg [ DUP_W-1:0] dup_row_count;

  // Pairwise sum tree over the flagged uplinks, four levels at sixteen ports.
  localparam TREE_N = 16;
  reg [TREE_N*DUP_W-1:0] dup_level;
  integer width;

  always @(*) begin
    dup_level = {(TREE_N * DUP_W) {1'b0}};
    for (k = 0; k < P; k = k + 1) begin
      dup_level[k*DUP_W] = ev_dup_row_q[k];
    end
    for (width = TREE_N / 2; width >= 1; width = width / 2) begin
      for (k = 0; k < width; k = k + 1) begin
        dup_level[k*DUP_W+:DUP_W] = dup_level[2*k*DUP_W+:DUP_W] + dup_level[(2*k+1)*DUP_W+:DUP_W];
      end
    end
    dup_row_count = dup_level[DUP_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commits_q <= {WORD_W{1'b0}};
      dup_row_q <= {WORD_W{1'b0}};
      starved_q <= {WORD_W{1'b0}};
    end else if (cnt_clear) begin
      commits_q <= {WORD_W{1'b0}};
      dup_row_q <= {WORD_W{1'b0}};
      starved_q <= {WORD_W{1'b0}};
    end else begin
      if (ev_commit_q) begin
        commits_q <= commits_q + 1'b1;
      end
      dup_row_q <= dup_row_q + {{(WORD_W - DUP_W) {1'b0}}, dup_row_count};
      if (ev_starved_q) begin
        starved_q <= starved_q + 1'b1;
      end
    end
  end

  assign glb_view[REG_COMMITS*WORD_W+:WORD_W] = commits_q;
  assign glb_view[REG_DUP_ROW*WORD_W+:WORD_W] = dup_row_q;
  assign glb_view[REG_STARVED*WORD_W+:WORD_W] = starved_q;
  assign glb_view[(REG_STARVED+1)*WORD_W+:WORD_W] = {WORD_W{1'b0}};

  // READ MUX
  // Address map: 0x1000 + 0x40 p (ports), 0x1800 + 0x20 o (outputs), 0x1C00 (global).
  wire [4:0] rd_port = cnt_rd_addr[8:4];
  wire [3:0] rd_port_reg = cnt_rd_addr[3:0];
  wire [4:0] rd_out = cnt_rd_addr[7:3];
  wire [2:0] rd_out_reg = cnt_rd_addr[2:0];
  wire [1:0] rd_glb_reg = cnt_rd_addr[1:0];
  wire rd_in_ports = (cnt_rd_addr[ADDR_W-1:9] == 5'b00010);

  wire [WORD_W-1:0] rd_port_word = port_view[{rd_port, rd_port_reg}*WORD_W+:WORD_W];
  wire [WORD_W-1:0] rd_out_word = out_view[{rd_out, rd_out_reg}*WORD_W+:WORD_W];
  wire [WORD_W-1:0] rd_glb_word = glb_view[rd_glb_reg*WORD_W+:WORD_W];
  wire [WORD_W-1:0] rd_port_hi = port_bytes_hi[rd_port*WORD_W+:WORD_W];
  wire [WORD_W-1:0] rd_out_hi = out_bytes_hi[rd_out*WORD_W+:WORD_W];

  // HOLDING REGISTER
  // One register serves every byte counter. A low-word read loads it and the high-word read of
  // any byte counter returns it. The load adds the carry that the high word has not yet taken.
  // The load takes two cycles, the selected word in the first and the carry add in the second.
  // A high-word read is at least two cycles after its low-word read. The low-word decode is
  // taken from the registered address, off the path of the late setup-phase address.
  reg [WORD_W-1:0] hold_q;
  reg hold_access_s1;
  reg [ADDR_W-1:8] hold_range_s1;
  reg [3:0] hold_reg_s1;
  reg [WORD_W-1:0] hold_hi_s1;
  reg [WORD_W-1:0] hold_carry_s1;

  wire hold_in_ports = (hold_range_s1[ADDR_W-1:9] == 5'b00010);
  wire hold_in_outs = (hold_range_s1 == 6'b000110);
  wire hold_is_lo = hold_in_ports ? (hold_reg_s1 == REG_RX_BYTES_LO) :
      hold_in_outs ? (hold_reg_s1[2:0] == REG_TX_BYTES_LO) : 1'b0;

  always @(posedge clk) begin
    hold_range_s1 <= cnt_rd_addr[ADDR_W-1:8];
    hold_reg_s1 <= cnt_rd_addr[3:0];
    hold_hi_s1 <= rd_in_ports ? rd_port_hi : rd_out_hi;
    hold_carry_s1 <= {{(WORD_W - 1) {1'b0}}, rd_in_ports ? port_carry[rd_port] : out_carry[rd_out]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_access_s1 <= 1'b0;
      hold_q <= {WORD_W{1'b0}};
    end else begin
      hold_access_s1 <= cnt_rd_access;
      if (hold_access_s1 && hold_is_lo) begin
        hold_q <= hold_hi_s1 + hold_carry_s1;
      end
    end
  end

  assign cnt_rd_hold = hold_q;

  // Each group has its own read register in the register block, so no select between the
  // groups follows the late address. The holding register has a read path of its own.
  assign cnt_rd_port = rd_port_word;
  assign cnt_rd_out  = rd_out_word;
  assign cnt_rd_glb  = rd_glb_word;

endmodule
