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
    csr_sched_commit,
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
  `include "htm_csr_map.vh"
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
  output reg csr_sched_commit;  // access phase of a COMMIT write that sets SCHEDULE
  input wire [2:0] sched_commit_done;
  output wire csr_sch_rd;
  output wire [SCH_ADDR_W-1:0] csr_sch_addr;
  output wire csr_sch_wr;
  output wire [WORD_W-1:0] csr_sch_wdata;
  output wire [3:0] csr_sch_strb;
  input wire [WORD_W-1:0] sched_csr_rdata;
  input wire sched_csr_busy;  // schedule copy, shadow accesses and COMMIT writes wait
  output wire [NSLOT_W-1:0] csr_num_slots_shadow;
  output wire [TIME_W-1:0] csr_epoch_shadow;
  output wire [NS_W-1:0] csr_guard_shadow;
  output wire [REMAP_W-1:0] csr_remap_shadow;
  output wire [THR_BUS_W-1:0] csr_thr_shadow;

  // PLAIN REGISTERS
  output wire [TPB_W-1:0] csr_tpb;
  output wire [OVH_W-1:0] csr_overhead;
  output wire [LEAD_W-1:0] csr_preselect_ns;
  output wire [LEAD_W-1:0] csr_handback_ns;
  output wire [THR_W-1:0] csr_lossy_floor;
  output wire [NUM_CLASSES*PRIO_W-1:0] csr_prio;
  output wire [NUM_CLASSES*QUANTUM_W-1:0] csr_quantum;
  output wire [NUM_CLASSES*NS_W-1:0] csr_starve_ns;
  output wire [NUM_CLASSES*QUANTA_W-1:0] csr_pause_quanta;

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
  // then drives PRDATA from registers.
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
  wire thr_refuse;  // the shadow reservations leave less than MIN_SHARED
  reg hold_q;  // access phase held with PREADY low
  reg sch_fresh_q;  // the schedule word read last cycle is outside the copy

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
  wire acc_thr_refused = acc_commit && dec_strb_q[0] && dec_wdata_q[TBL_THR] && thr_refuse;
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

  // PLAIN REGISTERS
  wire [WORD_W-1:0] rd_glb;
  wire [WORD_W-1:0] rd_cls;
  wire [WORD_W-1:0] rd_thr;
  reg  [WORD_W-1:0] prdata_glb_q;
  reg  [WORD_W-1:0] prdata_cls_q;
  reg  [WORD_W-1:0] prdata_thr_q;
  reg  [WORD_W-1:0] err_status_q;
  reg  [WORD_W-1:0] err_enable_q;

  // WRITE MERGE
  // A write replaces the enabled byte lanes of the word as it read back in the setup phase.
  // Only APB writes change these registers, so that word is still current.
  wire [WORD_W-1:0] rd_word = prdata_glb_q | prdata_cls_q | prdata_thr_q;
  wire [WORD_W-1:0] wr_word = (rd_word & ~lane_mask) | wr_bits;

  htm_csr_regs #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .setup_thr           (in_thr),
      .setup_glb           (setup_glb),
      .setup_class         (setup_class),
      .setup_cls_reg       (setup_cls_reg),
      .wr_glb              (wr_glb),
      .wr_cls              (wr_cls),
      .wr_thr              (wr_thr),
      .acc_glb             (acc_glb),
      .acc_class           (acc_class),
      .acc_cls_reg         (acc_cls_reg),
      .wr_word             (wr_word),
      .csr_commit_pending  (csr_commit_pending),
      .err_status          (err_status_q),
      .err_enable          (err_enable_q),
      .csr_num_slots_shadow(csr_num_slots_shadow),
      .csr_epoch_shadow    (csr_epoch_shadow),
      .csr_guard_shadow    (csr_guard_shadow),
      .csr_thr_shadow      (csr_thr_shadow),
      .csr_tpb             (csr_tpb),
      .csr_overhead        (csr_overhead),
      .csr_preselect_ns    (csr_preselect_ns),
      .csr_handback_ns     (csr_handback_ns),
      .csr_lossy_floor     (csr_lossy_floor),
      .csr_prio            (csr_prio),
      .csr_quantum         (csr_quantum),
      .csr_starve_ns       (csr_starve_ns),
      .csr_pause_quanta    (csr_pause_quanta),
      .sched_act_num_slots (sched_act_num_slots),
      .sched_act_epoch     (sched_act_epoch),
      .sched_act_guard     (sched_act_guard),
      .adm_thr_active      (adm_thr_active),
      .sched_running       (sched_running),
      .sched_slot          (sched_slot),
      .ing_free_count      (ing_free_count),
      .regs_rd_glb         (rd_glb),
      .regs_rd_cls         (rd_cls),
      .regs_rd_thr         (rd_thr)
  );

  // THRESHOLD COMMIT CHECK
  htm_csr_res #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_DESTS(NUM_DESTS),
      .NUM_CELLS(NUM_CELLS),
      .NUM_BANKS(NUM_BANKS)
  ) u_res (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_thr_shadow(csr_thr_shadow),
      .res_class     (dec_class_q),
      .res_cls_reg   (acc_cls_reg),
      .res_wr        (wr_thr),
      .res_wdata     (dec_wdata_q),
      .res_strb      (dec_strb_q),
      .res_refuse    (thr_refuse)
  );

  // SETUP-PHASE WRITES
  // A write to the low byte of a global register, seen in its setup phase
  wire setup_glb_write = PSEL && !PENABLE && PWRITE && in_glb && PSTRB[0];

  // COUNTER CLEAR
  // Decoded in the setup phase, so that the counters clear at the end of the access phase and
  // the next access reads zero. A CTRL write never waits or errs.
  reg counter_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_clear_q <= 1'b0;
    end else begin
      counter_clear_q <= setup_glb_write && (setup_glb == GLB_CTRL) && PWDATA[0];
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

  // Flagged from the setup phase, so that the packet path can hold back its starts from the
  // access phase on. The flag stays up while the write waits for the schedule copy.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_sched_commit <= 1'b0;
    end else begin
      csr_sched_commit <= (setup_glb_write && (setup_glb == GLB_COMMIT) && PWDATA[TBL_SCHED]) ||
          (csr_sched_commit && acc_phase && acc_wait);
    end
  end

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
  wire err_enable_wr = wr_glb && (acc_glb == GLB_ERR_ENABLE);
  wire [ERR_W-1:0] err_enable_next = err_enable_wr ? wr_word[ERR_W-1:0] : err_enable_q[ERR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= {WORD_W{1'b0}};
      err_enable_q <= {WORD_W{1'b0}};
      irq          <= 1'b0;
    end else begin
      err_status_q <= {{(WORD_W - ERR_W) {1'b0}}, err_next};
      err_enable_q <= {{(WORD_W - ERR_W) {1'b0}}, err_enable_next};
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
  wire [WORD_W-1:0] rd_cnt_port;
  wire [WORD_W-1:0] rd_cnt_out;
  wire [WORD_W-1:0] rd_cnt_glb;
  wire [WORD_W-1:0] rd_cnt_hold;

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
      .cnt_rd_port     (rd_cnt_port),
      .cnt_rd_out      (rd_cnt_out),
      .cnt_rd_glb      (rd_cnt_glb),
      .cnt_rd_hold     (rd_cnt_hold),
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
  // The read word is kept in a register per group, so that the late setup-phase address passes
  // no final group select. Their OR is the read data. The plain groups load in the setup phase
  // of writes as well, because a write merges into the word they hold, and the access phase of
  // a write masks them. Every unmapped word of the plain groups reads zero, and the other words
  // are gated by their own range decode.
  reg [WORD_W-1:0] prdata_rmp_q;
  reg [WORD_W-1:0] prdata_port_q;
  reg [WORD_W-1:0] prdata_out_q;
  reg [WORD_W-1:0] prdata_cglb_q;
  reg [WORD_W-1:0] prdata_hold_q;

  wire setup = PSEL && !PENABLE;
  wire setup_read = setup && !PWRITE;
  wire rd_rmp_ok = (in_rmp || in_rma) && dest_mapped;
  wire rd_hold_ok = (cnt_port_mapped && (setup_cnt_port_reg == 4'd2)) ||
      (cnt_out_mapped && (setup_cnt_out_reg == 3'd2));

  // Loaded in every cycle, reset included, like the decode flops.
  always @(posedge clk) begin
    prdata_glb_q  <= (setup && in_glb) ? rd_glb : {WORD_W{1'b0}};
    prdata_cls_q  <= (setup && in_cls) ? rd_cls : {WORD_W{1'b0}};
    prdata_thr_q  <= (setup && (in_thr || in_tha)) ? rd_thr : {WORD_W{1'b0}};
    prdata_rmp_q  <= (setup_read && rd_rmp_ok) ? (in_rmp ? rd_rmp : rd_rma) : {WORD_W{1'b0}};
    prdata_port_q <= (setup_read && cnt_port_mapped) ? rd_cnt_port : {WORD_W{1'b0}};
    prdata_out_q  <= (setup_read && cnt_out_mapped) ? rd_cnt_out : {WORD_W{1'b0}};
    prdata_cglb_q <= (setup_read && cnt_glb_mapped) ? rd_cnt_glb : {WORD_W{1'b0}};
    prdata_hold_q <= (setup_read && rd_hold_ok) ? rd_cnt_hold : {WORD_W{1'b0}};
  end

  // Schedule words come from the RAM output of the sched unit.
  wire acc_sch_read = !dec_write_q && dec_mapped_q && (dec_grp_q[GRP_SCH] || dec_grp_q[GRP_SCA]);

  wire [WORD_W-1:0] rd_plain = dec_write_q ? {WORD_W{1'b0}} : rd_word;

  assign PRDATA = acc_sch_read ? sched_csr_rdata : (rd_plain | prdata_rmp_q |
      prdata_port_q | prdata_out_q | prdata_cglb_q | prdata_hold_q);
  assign PSLVERR = apb_access && acc_error;
  assign csr_sch_wr = acc_wr && dec_grp_q[GRP_SCH];
  assign csr_sch_wdata = dec_wdata_q;
  assign csr_sch_strb = dec_strb_q;

endmodule
