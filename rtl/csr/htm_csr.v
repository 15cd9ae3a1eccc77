// APB4 register block: plain registers, shadow tables, commit requests, error status and counters.
module htm_csr (
    clk,
    rst_n,
    PSEL,
    PENABLE,
    PWRITE,
    PADDR,
    PWDATA,
    PSTRB,
    PPROT,
    PRDATA,
    PREADY,
    PSLVERR,
    irq,
    csr_commit_pending,
    sched_commit_done,
    csr_sch_rd,
    csr_sch_addr,
    csr_sch_wr,
    csr_sch_wdata,
    csr_sch_strb,
    sched_csr_rdata,
    sched_csr_busy,
    csr_num_slots_shadow,
    csr_epoch_shadow,
    csr_guard_shadow,
    csr_remap_shadow,
    csr_thr_shadow,
    csr_tpb,
    csr_overhead,
    csr_preselect_ns,
    csr_handback_ns,
    csr_lossy_floor,
    csr_prio,
    csr_quantum,
    csr_starve_ns,
    csr_pause_quanta,
    sched_act_num_slots,
    sched_act_epoch,
    sched_act_guard,
    sched_act_remap,
    adm_thr_active,
    sched_running,
    sched_slot,
    ing_free_count,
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
  localparam ADDR_W = (ROW_W > 6) ? ROW_W : 6;  // low word address bits for the access-phase writes
  localparam SCH_ADDR_W = 1 + SLOT_W + 5;  // {active copy, slot, word}
  localparam REMAP_W = NUM_DESTS * ROW_W;
  localparam NSLOT_W = 7;
  localparam TPB_W = 24;
  localparam OVH_W = 8;
  localparam LEAD_W = 16;
  localparam TXB_W = 6;

  // REGISTER GROUPS
  localparam GRP_GLB = 0;  // 0x0000 global registers
  localparam GRP_CLS = 1;  // 0x0100 per-class plain registers
  localparam GRP_THR = 2;  // 0x0200 threshold shadows
  localparam GRP_THA = 3;  // 0x0300 active thresholds
  localparam GRP_RMP = 4;  // 0x0800 remap shadow
  localparam GRP_RMA = 5;  // 0x0A00 active remap
  localparam GRP_CNT = 6;  // 0x1000 counters
  localparam GRP_SCH = 7;  // 0x4000 schedule shadow
  localparam GRP_SCA = 8;  // 0x6000 active schedule
  localparam NUM_GRPS = 9;

  // COMMIT TABLES, bit order of COMMIT and of csr_commit_pending
  localparam TBL_SCHED = 0;
  localparam TBL_REMAP = 1;
  localparam TBL_THR = 2;

  // GLOBAL REGISTER WORDS
  localparam GLB_ID = 0;
  localparam GLB_CONFIG = 1;
  localparam GLB_CTRL = 2;
  localparam GLB_STATUS = 3;
  localparam GLB_COMMIT = 4;
  localparam GLB_ERR_STATUS = 5;
  localparam GLB_ERR_ENABLE = 6;
  localparam GLB_FREE_CELLS = 7;
  localparam GLB_EPOCH_LO = 8;
  localparam GLB_EPOCH_HI = 9;
  localparam GLB_GUARD_NS = 10;
  localparam GLB_NUM_SLOTS = 11;
  localparam GLB_TIME_PER_BYTE = 12;
  localparam GLB_WIRE_OVERHEAD = 13;
  localparam GLB_PRESELECT_NS = 14;
  localparam GLB_HANDBACK_NS = 15;
  localparam GLB_SHARED_FLOOR = 16;
  localparam GLB_MIN_SHARED = 17;
  localparam GLB_LOSSY_FLOOR = 18;
  localparam GLB_EPOCH_LO_ACT = 24;
  localparam GLB_EPOCH_HI_ACT = 25;
  localparam GLB_GUARD_NS_ACT = 26;
  localparam GLB_NUM_SLOTS_ACT = 27;
  localparam GLB_SHARED_FLOOR_ACT = 28;
  localparam GLB_MIN_SHARED_ACT = 29;

  // PER-CLASS WORDS
  localparam CLS_PRIO = 0;
  localparam CLS_WDRR_QUANTUM = 1;
  localparam CLS_STARVE_NS = 2;
  localparam CLS_PAUSE_QUANTA = 3;
  localparam CLS_LOSSLESS = 4;
  localparam CLS_XOFF_THR = 5;
  localparam CLS_XON_THR = 6;
  localparam CLS_ALPHA_HEADROOM = 7;
  localparam HEADROOM_FIELD_LSB = 16;

  // ERR_STATUS BITS
  localparam ERR_DUP_ROW = 0;
  localparam ERR_THR_REFUSED = 1;
  localparam ERR_HEADROOM = 2;
  localparam ERR_APB = 3;
  localparam ERR_W = 4;

  // RESET VALUES
  localparam [WORD_W-1:0] ID_VALUE = 32'h4854_4D31;
  localparam [NS_W-1:0] RST_GUARD = 100;
  localparam [TPB_W-1:0] RST_TPB = 5243;
  localparam [OVH_W-1:0] RST_OVERHEAD = 20;
  localparam [LEAD_W-1:0] RST_PRESELECT = 256;
  localparam [LEAD_W-1:0] RST_HANDBACK = 1024;
  localparam [QUANTUM_W-1:0] RST_QUANTUM = 9216;
  localparam [QUANTA_W-1:0] RST_PAUSE = 16'hFFFF;
  localparam [31:0] RST_XOFF_WORD = RST_XOFF_THR;
  localparam [31:0] RST_XON_WORD = RST_XON_THR;
  localparam [31:0] RST_HEADROOM_WORD = RST_HEADROOM;
  localparam [31:0] RST_FLOOR_WORD = RST_FLOOR;
  localparam [31:0] RST_MIN_WORD = RST_MIN_SHARED;
  localparam [31:0] CFG_PORTS = NUM_PORTS;
  localparam [31:0] CFG_DESTS = NUM_DESTS - 1;
  localparam [31:0] CFG_CELLS_LOG2 = CELL_W;
  localparam [31:0] CFG_BANKS = NUM_BANKS;
  localparam [WORD_W-1:0] CONFIG_VALUE = {
    6'd0, CFG_BANKS[5:0], CFG_CELLS_LOG2[3:0], CFG_DESTS[7:0], 3'd0, CFG_PORTS[4:0]
  };

  function [THR_BUS_W-1:0] thr_reset_value;
    input integer unused;
    integer c;
    begin
      thr_reset_value = {THR_BUS_W{1'b0}};
      for (c = 0; c < NUM_CLASSES; c = c + 1) begin
        thr_reset_value[c*THR_CLASS_W+THR_LOSSLESS_LSB] = (c == 3) || (c == 4);
        thr_reset_value[c*THR_CLASS_W+THR_XOFF_LSB+:THR_W] = RST_XOFF_WORD[THR_W-1:0];
        thr_reset_value[c*THR_CLASS_W+THR_XON_LSB+:THR_W] = RST_XON_WORD[THR_W-1:0];
        thr_reset_value[c*THR_CLASS_W+THR_ALPHA_LSB+:ALPHA_W] = 4;
        thr_reset_value[c*THR_CLASS_W+THR_HEADROOM_LSB+:THR_W] = RST_HEADROOM_WORD[THR_W-1:0];
      end
      thr_reset_value[THR_FLOOR_LSB+:THR_W] = RST_FLOOR_WORD[THR_W-1:0];
      thr_reset_value[THR_MIN_LSB+:THR_W]   = RST_MIN_WORD[THR_W-1:0];
    end
  endfunction

  localparam [THR_BUS_W-1:0] THR_RESET = thr_reset_value(0);

  // APB
  input wire clk;
  input wire rst_n;
  input wire PSEL;
  input wire PENABLE;
  input wire PWRITE;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [15:0] PADDR;  // byte address, the low two bits are ignored
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [WORD_W-1:0] PWDATA;
  input wire [3:0] PSTRB;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] PPROT;  // protection type is not checked
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [WORD_W-1:0] PRDATA;
  output wire PREADY;
  output wire PSLVERR;
  output reg irq;

  // COMMITS AND SHADOWS
  output wire [2:0] csr_commit_pending;
  input wire [2:0] sched_commit_done;
  output wire csr_sch_rd;
  output wire [SCH_ADDR_W-1:0] csr_sch_addr;
  output wire csr_sch_wr;
  output wire [WORD_W-1:0] csr_sch_wdata;
  output wire [3:0] csr_sch_strb;
  input wire [WORD_W-1:0] sched_csr_rdata;
  input wire sched_csr_busy;  // schedule copy, shadow accesses and COMMIT writes wait
  output reg [NSLOT_W-1:0] csr_num_slots_shadow;
  output reg [TIME_W-1:0] csr_epoch_shadow;
  output reg [NS_W-1:0] csr_guard_shadow;
  output wire [REMAP_W-1:0] csr_remap_shadow;
  output reg [THR_BUS_W-1:0] csr_thr_shadow;

  // PLAIN REGISTERS
  output reg [TPB_W-1:0] csr_tpb;
  output reg [OVH_W-1:0] csr_overhead;
  output reg [LEAD_W-1:0] csr_preselect_ns;
  output reg [LEAD_W-1:0] csr_handback_ns;
  output reg [THR_W-1:0] csr_lossy_floor;
  output reg [NUM_CLASSES*PRIO_W-1:0] csr_prio;
  output reg [NUM_CLASSES*QUANTUM_W-1:0] csr_quantum;
  output reg [NUM_CLASSES*NS_W-1:0] csr_starve_ns;
  output reg [NUM_CLASSES*QUANTA_W-1:0] csr_pause_quanta;

  // READBACK
  input wire [NSLOT_W-1:0] sched_act_num_slots;
  input wire [TIME_W-1:0] sched_act_epoch;
  input wire [NS_W-1:0] sched_act_guard;
  input wire [REMAP_W-1:0] sched_act_remap;
  input wire [THR_BUS_W-1:0] adm_thr_active;
  input wire sched_running;
  input wire [SLOT_W-1:0] sched_slot;
  input wire [CNT_W-1:0] ing_free_count;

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

  integer k;

  // ADDRESS DECODE
  // The address is decoded and the read word selected in the setup phase. The access phase
  // then drives PRDATA from a register.
  wire [5:0] setup_glb = PADDR[7:2];
  wire [CLASS_W-1:0] setup_class = PADDR[7:5];
  wire [2:0] setup_cls_reg = PADDR[4:2];
  wire [4:0] setup_slot_word = PADDR[6:2];
  wire [6:0] setup_dest = PADDR[8:2];
  wire [4:0] setup_cnt_port = PADDR[10:6];
  wire [3:0] setup_cnt_port_reg = PADDR[5:2];
  wire [4:0] setup_cnt_out = PADDR[9:5];
  wire [2:0] setup_cnt_out_reg = PADDR[4:2];
  wire [1:0] setup_cnt_glb_reg = PADDR[3:2];

  wire in_glb = (PADDR[15:8] == 8'h00);
  wire in_cls = (PADDR[15:8] == 8'h01);
  wire in_thr = (PADDR[15:8] == 8'h02);
  wire in_tha = (PADDR[15:8] == 8'h03);
  wire in_rmp = (PADDR[15:9] == 7'b0000_100);
  wire in_rma = (PADDR[15:9] == 7'b0000_101);
  wire in_cnt_port = (PADDR[15:11] == 5'b0001_0);
  wire in_cnt_out = (PADDR[15:10] == 6'b0001_10);
  wire in_cnt_glb = (PADDR[15:4] == 12'h1C0);
  wire in_sch = (PADDR[15:13] == 3'b010);
  wire in_sca = (PADDR[15:13] == 3'b011);

  wire glb_mapped = (setup_glb <= GLB_LOSSY_FLOOR) ||
      ((setup_glb >= GLB_EPOCH_LO_ACT) && (setup_glb <= GLB_MIN_SHARED_ACT));
  wire glb_ro = (setup_glb == GLB_ID) || (setup_glb == GLB_CONFIG) || (setup_glb == GLB_STATUS) ||
      (setup_glb == GLB_FREE_CELLS) || (setup_glb >= GLB_EPOCH_LO_ACT);
  wire glb_sched = (setup_glb >= GLB_EPOCH_LO) && (setup_glb <= GLB_NUM_SLOTS);
  wire glb_thr = (setup_glb == GLB_SHARED_FLOOR) || (setup_glb == GLB_MIN_SHARED);
  wire dest_mapped = ({25'd0, setup_dest} < NUM_DESTS);
  wire cnt_port_mapped = in_cnt_port && ({27'd0, setup_cnt_port} < P) && (setup_cnt_port_reg <= 4'd11);
  wire cnt_out_mapped = in_cnt_out && ({27'd0, setup_cnt_out} < O) && (setup_cnt_out_reg <= 3'd4);
  wire cnt_glb_mapped = in_cnt_glb && (setup_cnt_glb_reg <= 2'd2);
  wire slot_word_mapped = ({27'd0, setup_slot_word} <= P);

  wire [NUM_GRPS-1:0] setup_grp;
  assign setup_grp[GRP_GLB] = in_glb;
  assign setup_grp[GRP_CLS] = in_cls;
  assign setup_grp[GRP_THR] = in_thr;
  assign setup_grp[GRP_THA] = in_tha;
  assign setup_grp[GRP_RMP] = in_rmp;
  assign setup_grp[GRP_RMA] = in_rma;
  assign setup_grp[GRP_CNT] = in_cnt_port || in_cnt_out || in_cnt_glb;
  assign setup_grp[GRP_SCH] = in_sch;
  assign setup_grp[GRP_SCA] = in_sca;

  wire setup_mapped = (in_glb && glb_mapped) ||
      (in_cls && (setup_cls_reg < CLS_LOSSLESS)) ||
      ((in_thr || in_tha) && (setup_cls_reg >= CLS_LOSSLESS)) ||
      ((in_rmp || in_rma) && dest_mapped) ||
      cnt_port_mapped || cnt_out_mapped || cnt_glb_mapped ||
      ((in_sch || in_sca) && slot_word_mapped);
  wire setup_ro = (in_glb && glb_ro) || in_tha || in_rma || setup_grp[GRP_CNT] || in_sca;

  wire [2:0] setup_tbl;
  assign setup_tbl[TBL_SCHED] = (in_glb && glb_sched) || in_sch;
  assign setup_tbl[TBL_REMAP] = in_rmp;
  assign setup_tbl[TBL_THR]   = (in_glb && glb_thr) || in_thr;

  // Plain flops, loaded in every cycle, reset included, so that a setup phase in the last cycle
  // of reset is followed by its access phase in the first cycle after it.
  reg                   dec_access_q;
  reg [     ADDR_W-1:0] dec_addr_q;
  reg                   dec_write_q;
  reg [     WORD_W-1:0] dec_wdata_q;
  reg [            3:0] dec_strb_q;
  reg [   NUM_GRPS-1:0] dec_grp_q;
  reg                   dec_mapped_q;
  reg                   dec_ro_q;
  reg [            2:0] dec_tbl_q;
  reg [NUM_CLASSES-1:0] dec_class_q;  // one-hot class, for the reservation sum

  always @(posedge clk) begin
    dec_access_q <= PSEL && !PENABLE;
    dec_addr_q   <= PADDR[ADDR_W+1:2];
    dec_write_q  <= PWRITE;
    dec_wdata_q  <= PWDATA;
    dec_strb_q   <= PSTRB;
    dec_grp_q    <= setup_grp;
    dec_mapped_q <= setup_mapped;
    dec_ro_q     <= setup_ro;
    dec_tbl_q    <= setup_tbl;
    dec_class_q  <= {{(NUM_CLASSES - 1) {1'b0}}, 1'b1} << PADDR[7:5];
  end

  // ACCESS PHASE
  reg [2:0] pending_q;
  reg thr_refuse_q;
  reg hold_q;  // access phase held with PREADY low
  reg sch_fresh_q;  // the schedule word read last cycle is outside the copy
  reg [WORD_W-1:0] prdata_q;
  reg [WORD_W-1:0] rd_word_q;  // setup-phase word, for the byte-lane merge of a write

  // State changes take the access from the registered setup so that no APB input reaches a
  // counter or register. Only schedule shadow accesses and COMMIT writes ever wait, and only
  // during the schedule copy.
  wire acc_phase = dec_access_q || hold_q;
  wire [5:0] acc_glb = dec_addr_q[5:0];
  wire [CLASS_W-1:0] acc_class = dec_addr_q[5:3];
  wire [2:0] acc_cls_reg = dec_addr_q[2:0];
  wire acc_commit = dec_grp_q[GRP_GLB] && (acc_glb == GLB_COMMIT);
  wire acc_sch = dec_grp_q[GRP_SCH] && dec_mapped_q;
  wire acc_wait = (acc_sch && !sch_fresh_q) || (acc_commit && dec_write_q && sched_csr_busy);
  wire apb_access = acc_phase && !acc_wait;
  wire acc_pending_conflict = |(dec_tbl_q & pending_q);
  wire acc_thr_refused = acc_commit && dec_strb_q[0] && dec_wdata_q[TBL_THR] && thr_refuse_q;
  wire               acc_error = !dec_mapped_q || (dec_write_q && (dec_ro_q || acc_pending_conflict || acc_thr_refused));
  wire acc_wr = apb_access && dec_write_q && !acc_error;
  wire acc_err_pulse = apb_access && acc_error;
  wire wr_glb = acc_wr && dec_grp_q[GRP_GLB];
  wire wr_cls = acc_wr && dec_grp_q[GRP_CLS];
  wire wr_thr = acc_wr && dec_grp_q[GRP_THR];

  wire [WORD_W-1:0] lane_mask = {
    {8{dec_strb_q[3]}}, {8{dec_strb_q[2]}}, {8{dec_strb_q[1]}}, {8{dec_strb_q[0]}}
  };
  wire [WORD_W-1:0] wr_bits = dec_wdata_q & lane_mask;

  // PREADY follows the synchronized reset, the only flop that is high in the first cycle after it.
  assign PREADY = rst_n && !(acc_phase && acc_wait);

  // SCHEDULE PORT
  // The word is read in the setup phase and returns in the access phase. A shadow access that
  // met the copy reads again once the copy has ended and completes in the cycle after.
  wire setup_sch = PSEL && !PENABLE && (in_sch || in_sca) && slot_word_mapped;
  wire sch_reread = acc_phase && acc_sch && !sch_fresh_q && !sched_csr_busy;

  assign csr_sch_rd   = setup_sch || sch_reread;
  assign csr_sch_addr = {in_sca, PADDR[12:2]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= acc_phase && acc_wait;
    end
  end

  // A decode flop, loaded in every cycle like the others.
  always @(posedge clk) begin
    sch_fresh_q <= csr_sch_rd && !sched_csr_busy;
  end

  // GLOBAL READ VIEW
  reg [WORD_W-1:0] err_status_q;
  reg [WORD_W-1:0] err_enable_q;
  reg [WORD_W-1:0] rd_glb;

  always @(*) begin
    rd_glb = {WORD_W{1'b0}};
    case (setup_glb)
      GLB_ID: rd_glb = ID_VALUE;
      GLB_CONFIG: rd_glb = CONFIG_VALUE;
      GLB_STATUS: rd_glb = {{(WORD_W - 14) {1'b0}}, sched_slot, 7'd0, sched_running};
      GLB_COMMIT: rd_glb = {{(WORD_W - 3) {1'b0}}, pending_q};
      GLB_ERR_STATUS: rd_glb = err_status_q;
      GLB_ERR_ENABLE: rd_glb = err_enable_q;
      GLB_FREE_CELLS: rd_glb = {{(WORD_W - CNT_W) {1'b0}}, ing_free_count};
      GLB_EPOCH_LO: rd_glb = csr_epoch_shadow[WORD_W-1:0];
      GLB_EPOCH_HI: rd_glb = csr_epoch_shadow[TIME_W-1:WORD_W];
      GLB_GUARD_NS: rd_glb = csr_guard_shadow;
      GLB_NUM_SLOTS: rd_glb = {{(WORD_W - NSLOT_W) {1'b0}}, csr_num_slots_shadow};
      GLB_TIME_PER_BYTE: rd_glb = {{(WORD_W - TPB_W) {1'b0}}, csr_tpb};
      GLB_WIRE_OVERHEAD: rd_glb = {{(WORD_W - OVH_W) {1'b0}}, csr_overhead};
      GLB_PRESELECT_NS: rd_glb = {{(WORD_W - LEAD_W) {1'b0}}, csr_preselect_ns};
      GLB_HANDBACK_NS: rd_glb = {{(WORD_W - LEAD_W) {1'b0}}, csr_handback_ns};
      GLB_LOSSY_FLOOR: rd_glb = {{(WORD_W - THR_W) {1'b0}}, csr_lossy_floor};
      GLB_SHARED_FLOOR: rd_glb = {{(WORD_W - THR_W) {1'b0}}, csr_thr_shadow[THR_FLOOR_LSB+:THR_W]};
      GLB_MIN_SHARED: rd_glb = {{(WORD_W - THR_W) {1'b0}}, csr_thr_shadow[THR_MIN_LSB+:THR_W]};
      GLB_EPOCH_LO_ACT: rd_glb = sched_act_epoch[WORD_W-1:0];
      GLB_EPOCH_HI_ACT: rd_glb = sched_act_epoch[TIME_W-1:WORD_W];
      GLB_GUARD_NS_ACT: rd_glb = sched_act_guard;
      GLB_NUM_SLOTS_ACT: rd_glb = {{(WORD_W - NSLOT_W) {1'b0}}, sched_act_num_slots};
      GLB_SHARED_FLOOR_ACT:
      rd_glb = {{(WORD_W - THR_W) {1'b0}}, adm_thr_active[THR_FLOOR_LSB+:THR_W]};
      GLB_MIN_SHARED_ACT: rd_glb = {{(WORD_W - THR_W) {1'b0}}, adm_thr_active[THR_MIN_LSB+:THR_W]};
      default: rd_glb = {WORD_W{1'b0}};
    endcase
  end

  // CLASS READ VIEWS
  function [WORD_W-1:0] thr_word;
    input [THR_BUS_W-1:0] table_bus;
    input [CLASS_W-1:0] cls;
    input [2:0] reg_sel;
    reg [THR_CLASS_W-1:0] fields;
    begin
      fields   = table_bus[cls*THR_CLASS_W+:THR_CLASS_W];
      thr_word = {WORD_W{1'b0}};
      case (reg_sel)
        CLS_LOSSLESS: thr_word[0] = fields[THR_LOSSLESS_LSB];
        CLS_XOFF_THR: thr_word[THR_W-1:0] = fields[THR_XOFF_LSB+:THR_W];
        CLS_XON_THR: thr_word[THR_W-1:0] = fields[THR_XON_LSB+:THR_W];
        CLS_ALPHA_HEADROOM: begin
          thr_word[ALPHA_W-1:0] = fields[THR_ALPHA_LSB+:ALPHA_W];
          thr_word[HEADROOM_FIELD_LSB+:THR_W] = fields[THR_HEADROOM_LSB+:THR_W];
        end
        default: thr_word = {WORD_W{1'b0}};
      endcase
    end
  endfunction

  reg [WORD_W-1:0] rd_cls;

  always @(*) begin
    rd_cls = {WORD_W{1'b0}};
    case (setup_cls_reg)
      CLS_PRIO: rd_cls[PRIO_W-1:0] = csr_prio[setup_class*PRIO_W+:PRIO_W];
      CLS_WDRR_QUANTUM: rd_cls[QUANTUM_W-1:0] = csr_quantum[setup_class*QUANTUM_W+:QUANTUM_W];
      CLS_STARVE_NS: rd_cls[NS_W-1:0] = csr_starve_ns[setup_class*NS_W+:NS_W];
      CLS_PAUSE_QUANTA: rd_cls[QUANTA_W-1:0] = csr_pause_quanta[setup_class*QUANTA_W+:QUANTA_W];
      default: rd_cls = {WORD_W{1'b0}};
    endcase
  end

  wire [WORD_W-1:0] rd_thr = thr_word(csr_thr_shadow, setup_class, setup_cls_reg);
  wire [WORD_W-1:0] rd_tha = thr_word(adm_thr_active, setup_class, setup_cls_reg);

  // WRITE MERGE
  // A write replaces the enabled byte lanes of the word as it read back in the setup phase.
  // Only APB writes change these registers, so that word is still current.
  wire [WORD_W-1:0] glb_merged = (rd_word_q & ~lane_mask) | wr_bits;
  wire [WORD_W-1:0] cls_merged = glb_merged;
  wire [WORD_W-1:0] thr_merged = glb_merged;

  // GLOBAL REGISTERS
  // The clear is registered before it fans out to every counter, so the counters clear in the
  // cycle after the access phase. Events reach them a cycle late as well, which makes the
  // increment lost to a clear the one of the access-phase cycle.
  reg counter_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_clear_q <= 1'b0;
    end else begin
      counter_clear_q <= wr_glb && (acc_glb == GLB_CTRL) && wr_bits[0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_epoch_shadow     <= {TIME_W{1'b0}};
      csr_guard_shadow     <= RST_GUARD;
      csr_num_slots_shadow <= {NSLOT_W{1'b0}};
      csr_tpb              <= RST_TPB;
      csr_overhead         <= RST_OVERHEAD;
      csr_preselect_ns     <= RST_PRESELECT;
      csr_handback_ns      <= RST_HANDBACK;
      csr_lossy_floor      <= RST_LOSSY_FLOOR[THR_W-1:0];
      err_enable_q         <= {WORD_W{1'b0}};
    end else if (wr_glb) begin
      case (acc_glb)
        GLB_EPOCH_LO: csr_epoch_shadow[WORD_W-1:0] <= glb_merged;
        GLB_EPOCH_HI: csr_epoch_shadow[TIME_W-1:WORD_W] <= glb_merged;
        GLB_GUARD_NS: csr_guard_shadow <= glb_merged;
        GLB_NUM_SLOTS: csr_num_slots_shadow <= glb_merged[NSLOT_W-1:0];
        GLB_TIME_PER_BYTE: csr_tpb <= glb_merged[TPB_W-1:0];
        GLB_WIRE_OVERHEAD: csr_overhead <= glb_merged[OVH_W-1:0];
        GLB_PRESELECT_NS: csr_preselect_ns <= glb_merged[LEAD_W-1:0];
        GLB_HANDBACK_NS: csr_handback_ns <= glb_merged[LEAD_W-1:0];
        GLB_LOSSY_FLOOR: csr_lossy_floor <= glb_merged[THR_W-1:0];
        GLB_ERR_ENABLE: err_enable_q <= {{(WORD_W - ERR_W) {1'b0}}, glb_merged[ERR_W-1:0]};
        default: ;
      endcase
    end
  end

  // PER-CLASS REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NUM_CLASSES; k = k + 1) begin
        csr_prio[k*PRIO_W+:PRIO_W]             <= k[PRIO_W-1:0];
        csr_quantum[k*QUANTUM_W+:QUANTUM_W]    <= RST_QUANTUM;
        csr_starve_ns[k*NS_W+:NS_W]            <= {NS_W{1'b0}};
        csr_pause_quanta[k*QUANTA_W+:QUANTA_W] <= RST_PAUSE;
      end
    end else if (wr_cls) begin
      case (acc_cls_reg)
        CLS_PRIO: csr_prio[acc_class*PRIO_W+:PRIO_W] <= cls_merged[PRIO_W-1:0];
        CLS_WDRR_QUANTUM: csr_quantum[acc_class*QUANTUM_W+:QUANTUM_W] <= cls_merged[QUANTUM_W-1:0];
        CLS_STARVE_NS: csr_starve_ns[acc_class*NS_W+:NS_W] <= cls_merged[NS_W-1:0];
        CLS_PAUSE_QUANTA:
        csr_pause_quanta[acc_class*QUANTA_W+:QUANTA_W] <= cls_merged[QUANTA_W-1:0];
        default: ;
      endcase
    end
  end

  // THRESHOLD SHADOW
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_thr_shadow <= THR_RESET;
    end else if (wr_thr) begin
      case (acc_cls_reg)
        CLS_LOSSLESS: csr_thr_shadow[acc_class*THR_CLASS_W+THR_LOSSLESS_LSB] <= thr_merged[0];
        CLS_XOFF_THR:
        csr_thr_shadow[acc_class*THR_CLASS_W+THR_XOFF_LSB+:THR_W] <= thr_merged[THR_W-1:0];
        CLS_XON_THR:
        csr_thr_shadow[acc_class*THR_CLASS_W+THR_XON_LSB+:THR_W] <= thr_merged[THR_W-1:0];
        CLS_ALPHA_HEADROOM: begin
          csr_thr_shadow[acc_class*THR_CLASS_W+THR_ALPHA_LSB+:ALPHA_W] <= thr_merged[ALPHA_W-1:0];
          csr_thr_shadow[acc_class*THR_CLASS_W+THR_HEADROOM_LSB+:THR_W] <= thr_merged[HEADROOM_FIELD_LSB+:THR_W];
        end
        default: ;
      endcase
    end else if (wr_glb && (acc_glb == GLB_SHARED_FLOOR)) begin
      csr_thr_shadow[THR_FLOOR_LSB+:THR_W] <= glb_merged[THR_W-1:0];
    end else if (wr_glb && (acc_glb == GLB_MIN_SHARED)) begin
      csr_thr_shadow[THR_MIN_LSB+:THR_W] <= glb_merged[THR_W-1:0];
    end
  end

  // THRESHOLD COMMIT CHECK
  // The sum of HEADROOM over lossless classes follows every shadow write, and the check of
  // the reservations against MIN_SHARED is registered in the cycle after. Both are done before
  // the next APB access phase can write COMMIT. To keep the write cycle to one mux and one add,
  // the sum without each class is registered ahead of it. This relies on an access phase never
  // following another at once, which holds with zero wait states.
  localparam SUM_W = THR_W + CLASS_W;
  localparam RES_W = SUM_W + 5 + 1;
  localparam [31:0] CELLS_WORD = NUM_CELLS;
  localparam [31:0] PORTS_WORD = NUM_PORTS;
  localparam [31:0] RST_SUM_WORD = 2 * RST_HEADROOM;
  localparam [31:0] RST_REST_LOSSLESS = RST_HEADROOM;
  localparam RST_REFUSE = ((NUM_PORTS * 2 * RST_HEADROOM + RST_MIN_SHARED > NUM_CELLS) && (RST_MIN_SHARED != 0)) ? 1 : 0;

  reg [SUM_W-1:0] res_sum_q;
  reg [NUM_CLASSES*SUM_W-1:0] res_rest_q;  // sum less the reservation of each class

  reg [SUM_W-1:0] res_rest;
  reg [THR_W-1:0] res_old_headroom;
  reg res_old_lossless;

  always @(*) begin
    res_rest = {SUM_W{1'b0}};
    res_old_headroom = {THR_W{1'b0}};
    res_old_lossless = 1'b0;
    for (k = 0; k < NUM_CLASSES; k = k + 1) begin
      if (dec_class_q[k]) begin
        res_rest = res_rest | res_rest_q[k*SUM_W+:SUM_W];
        res_old_headroom = res_old_headroom | csr_thr_shadow[k*THR_CLASS_W+THR_HEADROOM_LSB+:THR_W];
        res_old_lossless = res_old_lossless | csr_thr_shadow[k*THR_CLASS_W+THR_LOSSLESS_LSB];
      end
    end
  end

  wire [THR_W-1:0] res_wr_headroom = {
    dec_strb_q[3] ? dec_wdata_q[31:24] : res_old_headroom[15:8],
    dec_strb_q[2] ? dec_wdata_q[23:16] : res_old_headroom[7:0]
  };
  wire res_wr_lossless = dec_strb_q[0] ? dec_wdata_q[0] : res_old_lossless;
  wire res_new_lossless = (acc_cls_reg == CLS_LOSSLESS) ? res_wr_lossless : res_old_lossless;
  wire [THR_W-1:0] res_new_headroom = (acc_cls_reg == CLS_ALPHA_HEADROOM) ? res_wr_headroom : res_old_headroom;
  wire [SUM_W-1:0] res_new = res_new_lossless ? {{(SUM_W - THR_W) {1'b0}}, res_new_headroom} : {SUM_W{1'b0}};

  wire [THR_W-1:0] shadow_min = csr_thr_shadow[THR_MIN_LSB+:THR_W];
  wire [RES_W-1:0] shadow_need = {{(RES_W - SUM_W) {1'b0}}, res_sum_q} * PORTS_WORD[RES_W-1:0] +
      {{(RES_W - THR_W) {1'b0}}, shadow_min};
  wire shadow_refuse = (shadow_need > CELLS_WORD[RES_W-1:0]) && (shadow_min != {THR_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_sum_q    <= RST_SUM_WORD[SUM_W-1:0];
      thr_refuse_q <= (RST_REFUSE != 0);
    end else begin
      if (wr_thr) begin
        res_sum_q <= res_rest + res_new;
      end
      thr_refuse_q <= shadow_refuse;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NUM_CLASSES; k = k + 1) begin
        res_rest_q[k*SUM_W+:SUM_W] <= ((k == 3) || (k == 4)) ? RST_REST_LOSSLESS[SUM_W-1:0] : RST_SUM_WORD[SUM_W-1:0];
      end
    end else begin
      for (k = 0; k < NUM_CLASSES; k = k + 1) begin
        res_rest_q[k*SUM_W+:SUM_W] <= res_sum_q - (csr_thr_shadow[k*THR_CLASS_W+THR_LOSSLESS_LSB] ?
            {{(SUM_W - THR_W) {1'b0}}, csr_thr_shadow[k*THR_CLASS_W+THR_HEADROOM_LSB+:THR_W]} :
            {SUM_W{1'b0}});
      end
    end
  end

  // COMMIT REQUESTS
  // A request in the cycle of its own done pulse stays pending for the next boundary.
  wire [2:0] commit_set = (wr_glb && acc_commit) ? wr_bits[2:0] : 3'b000;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 3'b000;
    end else begin
      pending_q <= (pending_q & ~sched_commit_done) | commit_set;
    end
  end

  assign csr_commit_pending = pending_q;

  // ERROR STATUS AND INTERRUPT
  reg [ERR_W-1:0] err_set;
  reg headroom_drop;

  always @(*) begin
    headroom_drop = 1'b0;
    for (k = 0; k < P; k = k + 1) begin
      headroom_drop = headroom_drop || ing_ev_drop[k*NUM_DROPS+DROP_HEADROOM];
    end
    err_set                  = {ERR_W{1'b0}};
    err_set[ERR_DUP_ROW]     = |sched_ev_dup_row;
    err_set[ERR_THR_REFUSED] = apb_access && acc_thr_refused;
    err_set[ERR_HEADROOM]    = headroom_drop;
    err_set[ERR_APB]         = acc_err_pulse;
  end

  wire [ERR_W-1:0] err_clear = (wr_glb && (acc_glb == GLB_ERR_STATUS)) ? wr_bits[ERR_W-1:0] : {ERR_W{1'b0}};
  wire [ERR_W-1:0] err_next = (err_status_q[ERR_W-1:0] & ~err_clear) | err_set;
  wire [ERR_W-1:0] err_enable_next = (wr_glb && (acc_glb == GLB_ERR_ENABLE)) ? glb_merged[ERR_W-1:0] : err_enable_q[ERR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= {WORD_W{1'b0}};
      irq          <= 1'b0;
    end else begin
      err_status_q <= {{(WORD_W - ERR_W) {1'b0}}, err_next};
      irq          <= |(err_next & err_enable_next);
    end
  end

  // REMAP TABLE
  wire [WORD_W-1:0] rd_rmp;
  wire [WORD_W-1:0] rd_rma;

  htm_csr_tbl #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_tbl (
      .clk             (clk),
      .rst_n           (rst_n),
      .tbl_wr_remap    (acc_wr && dec_grp_q[GRP_RMP]),
      .tbl_wr_dest     (dec_addr_q[ROW_W-1:0]),
      .tbl_wdata       (dec_wdata_q),
      .tbl_strb        (dec_strb_q),
      .tbl_rd_dest     (setup_dest[ROW_W-1:0]),
      .csr_remap_shadow(csr_remap_shadow),
      .sched_act_remap (sched_act_remap),
      .tbl_rd_remap    (rd_rmp),
      .tbl_rd_remap_act(rd_rma)
  );

  // COUNTERS
  wire [WORD_W-1:0] rd_cnt;

  htm_csr_cnt #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_cnt (
      .clk             (clk),
      .rst_n           (rst_n),
      .cnt_clear       (counter_clear_q),
      .cnt_rd_addr     (PADDR[15:2]),
      .cnt_rd_access   (PSEL && !PENABLE && !PWRITE && (cnt_port_mapped || cnt_out_mapped)),
      .cnt_rd_data     (rd_cnt),
      .ing_ev_rx_frame (ing_ev_rx_frame),
      .ing_ev_rx_bytes (ing_ev_rx_bytes),
      .ing_ev_drop     (ing_ev_drop),
      .adm_ev_xoff_rise(adm_ev_xoff_rise),
      .rd_ev_tx_frame  (rd_ev_tx_frame),
      .rd_ev_tx_bytes  (rd_ev_tx_bytes),
      .rd_ev_trunc     (rd_ev_trunc),
      .drn_ev_rewind   (drn_ev_rewind),
      .drn_ev_starved  (drn_ev_starved),
      .sched_ev_commit (sched_ev_commit),
      .sched_ev_dup_row(sched_ev_dup_row)
  );

  // READ DATA
  // The read word is kept in three registers, plain registers, remap and counters, so that
  // the late setup-phase address passes no final group select. Their OR is the read data.
  // Every unmapped word of the plain groups reads zero, and the remap and counter words are
  // gated by their own range decode.
  reg [WORD_W-1:0] rd_plain;
  reg [WORD_W-1:0] prdata_rmp_q;
  reg [WORD_W-1:0] prdata_cnt_q;

  always @(*) begin
    rd_plain = {WORD_W{1'b0}};
    if (setup_grp[GRP_GLB]) rd_plain = rd_plain | rd_glb;
    if (setup_grp[GRP_CLS]) rd_plain = rd_plain | rd_cls;
    if (setup_grp[GRP_THR]) rd_plain = rd_plain | rd_thr;
    if (setup_grp[GRP_THA]) rd_plain = rd_plain | rd_tha;
  end

  wire setup_read = PSEL && !PENABLE && !PWRITE;
  wire rd_rmp_ok = (in_rmp || in_rma) && dest_mapped;
  wire rd_cnt_ok = cnt_port_mapped || cnt_out_mapped || cnt_glb_mapped;

  // Loaded in every cycle, reset included, like the decode flops.
  always @(posedge clk) begin
    prdata_q <= setup_read ? rd_plain : {WORD_W{1'b0}};
    prdata_rmp_q <= (setup_read && rd_rmp_ok) ? (in_rmp ? rd_rmp : rd_rma) : {WORD_W{1'b0}};
    prdata_cnt_q <= (setup_read && rd_cnt_ok) ? rd_cnt : {WORD_W{1'b0}};
    rd_word_q <= rd_plain;
  end

  // Schedule words come from the RAM output of the sched unit.
  wire acc_sch_read = !dec_write_q && dec_mapped_q && (dec_grp_q[GRP_SCH] || dec_grp_q[GRP_SCA]);

  assign PRDATA = acc_sch_read ? sched_csr_rdata : (prdata_q | prdata_rmp_q | prdata_cnt_q);
  assign PSLVERR = apb_access && acc_error;
  assign csr_sch_wr = acc_wr && dec_grp_q[GRP_SCH];
  assign csr_sch_wdata = dec_wdata_q;
  assign csr_sch_strb = dec_strb_q;

endmodule
