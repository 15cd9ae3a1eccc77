// Cell walker against its copy with mutant m23, same inputs, equal outputs in every cycle.
module htm_mutant_m23 (
    clk,
    rst_n,
    frm_valid,
    frm_desc,
    frm_voq,
    frm_seq,
    close_req,
    busy_valid,
    busy_seq,
    req_ready,
    lnk_rd_granted,
    lnk_rd_data_valid,
    lnk_rd_data
);

  parameter NUM_PORTS = 8;
  parameter NUM_DESTS = 64;
  parameter NUM_CELLS = 32768;
  parameter NUM_BANKS = 16;

  /* verilator lint_off UNUSEDPARAM */
  `include "htm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CHAINS = 2;
  localparam CHAIN_DEPTH = 4;

  input wire clk;
  input wire rst_n;
  input wire frm_valid;
  input wire [DESC_W-1:0] frm_desc;
  input wire [VOQ_W-1:0] frm_voq;
  input wire [SEQ_W-1:0] frm_seq;
  input wire close_req;
  input wire busy_valid;
  input wire [SEQ_W-1:0] busy_seq;
  input wire req_ready;
  input wire [CHAINS-1:0] lnk_rd_granted;
  input wire [CHAINS-1:0] lnk_rd_data_valid;
  input wire [CHAINS*CELL_W-1:0] lnk_rd_data;

  // ORIGINAL
  wire gold_frm_full;
  wire gold_close_ack;
  wire gold_req_valid;
  wire [CELL_W-1:0] gold_req_cell;
  wire [META_W-1:0] gold_req_meta;
  wire [CHAINS-1:0] gold_lnk_rd_valid;
  wire [CHAINS*CELL_W-1:0] gold_lnk_rd_cell;
  wire [CHAINS*NUM_BANKS-1:0] gold_lnk_rd_bank;

  htm_qm_walker #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DESTS  (NUM_DESTS),
      .NUM_CELLS  (NUM_CELLS),
      .NUM_BANKS  (NUM_BANKS),
      .FRAME_SLOTS(DISP_MAX)
  ) gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .frm_valid        (frm_valid),
      .frm_desc         (frm_desc),
      .frm_voq          (frm_voq),
      .frm_seq          (frm_seq),
      .frm_full         (gold_frm_full),
      .close_req        (close_req),
      .close_ack        (gold_close_ack),
      .busy_valid       (busy_valid),
      .busy_seq         (busy_seq),
      .req_valid        (gold_req_valid),
      .req_cell         (gold_req_cell),
      .req_meta         (gold_req_meta),
      .req_ready        (req_ready),
      .lnk_rd_valid     (gold_lnk_rd_valid),
      .lnk_rd_cell      (gold_lnk_rd_cell),
      .lnk_rd_bank      (gold_lnk_rd_bank),
      .lnk_rd_granted   (lnk_rd_granted),
      .lnk_rd_data_valid(lnk_rd_data_valid),
      .lnk_rd_data      (lnk_rd_data)
  );

  // MUTANT
  wire mut_frm_full;
  wire mut_close_ack;
  wire mut_req_valid;
  wire [CELL_W-1:0] mut_req_cell;
  wire [META_W-1:0] mut_req_meta;
  wire [CHAINS-1:0] mut_lnk_rd_valid;
  wire [CHAINS*CELL_W-1:0] mut_lnk_rd_cell;
  wire [CHAINS*NUM_BANKS-1:0] mut_lnk_rd_bank;

  htm_qm_walker_mutant #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DESTS  (NUM_DESTS),
      .NUM_CELLS  (NUM_CELLS),
      .NUM_BANKS  (NUM_BANKS),
      .FRAME_SLOTS(DISP_MAX)
  ) mut (
      .clk              (clk),
      .rst_n            (rst_n),
      .frm_valid        (frm_valid),
      .frm_desc         (frm_desc),
      .frm_voq          (frm_voq),
      .frm_seq          (frm_seq),
      .frm_full         (mut_frm_full),
      .close_req        (close_req),
      .close_ack        (mut_close_ack),
      .busy_valid       (busy_valid),
      .busy_seq         (busy_seq),
      .req_valid        (mut_req_valid),
      .req_cell         (mut_req_cell),
      .req_meta         (mut_req_meta),
      .req_ready        (req_ready),
      .lnk_rd_valid     (mut_lnk_rd_valid),
      .lnk_rd_cell      (mut_lnk_rd_cell),
      .lnk_rd_bank      (mut_lnk_rd_bank),
      .lnk_rd_granted   (lnk_rd_granted),
      .lnk_rd_data_valid(lnk_rd_data_valid),
      .lnk_rd_data      (lnk_rd_data)
  );

  // STATE OF THE TWO COPIES
  // Every flop and FIFO word is compared, and the frame queue pointers stay below its depth,
  // which is not a power of two. The chain flags may differ only while no context is
  // active, because only an active context reads them and every load writes them. WEAK lets
  // them differ at any time, to show that induction needs this.
  reg same_state;
  reg same_chain_more;
  integer c;
  integer i;

  always @(*) begin
    same_state = (gold.ctx_active_q == mut.ctx_active_q) && (gold.ctx_last_q == mut.ctx_last_q) &&
        (gold.ctx_tail_bytes_q == mut.ctx_tail_bytes_q) && (gold.ctx_port_q == mut.ctx_port_q) &&
        (gold.ctx_voq_q == mut.ctx_voq_q) && (gold.ctx_seq_q == mut.ctx_seq_q) &&
        (gold.fetch_req_q == mut.fetch_req_q) && (gold.fetch_wait_q == mut.fetch_wait_q) &&
        (gold.fetch_cell_q == mut.fetch_cell_q) && (gold.tail_idx_q == mut.tail_idx_q) &&
        (gold.chain_done_q == mut.chain_done_q) && (gold.fetch_bank_q == mut.fetch_bank_q) &&
        (gold.emit_chain_q == mut.emit_chain_q) && (gold.out_valid_q == mut.out_valid_q) &&
        (gold.out_cell_q == mut.out_cell_q) && (gold.out_meta_q == mut.out_meta_q) &&
        (gold.close_ack_q == mut.close_ack_q) &&
        (gold.u_frames.fifo_wr_ptr == mut.u_frames.fifo_wr_ptr) &&
        (gold.u_frames.fifo_rd_ptr == mut.u_frames.fifo_rd_ptr) &&
        (gold.u_frames.fifo_count == mut.u_frames.fifo_count) &&
        (gold.u_frames.fifo_wr_ptr < DISP_MAX) && (gold.u_frames.fifo_rd_ptr < DISP_MAX) &&
        (gold.g_chain[0].u_cells.fifo_wr_ptr == mut.g_chain[0].u_cells.fifo_wr_ptr) &&
        (gold.g_chain[0].u_cells.fifo_rd_ptr == mut.g_chain[0].u_cells.fifo_rd_ptr) &&
        (gold.g_chain[0].u_cells.fifo_count == mut.g_chain[0].u_cells.fifo_count) &&
        (gold.g_chain[1].u_cells.fifo_wr_ptr == mut.g_chain[1].u_cells.fifo_wr_ptr) &&
        (gold.g_chain[1].u_cells.fifo_rd_ptr == mut.g_chain[1].u_cells.fifo_rd_ptr) &&
        (gold.g_chain[1].u_cells.fifo_count == mut.g_chain[1].u_cells.fifo_count);
    for (i = 0; i < DISP_MAX; i = i + 1) begin
      same_state = same_state && (gold.u_frames.fifo_mem[i] == mut.u_frames.fifo_mem[i]);
    end
    for (i = 0; i < CHAIN_DEPTH; i = i + 1) begin
      same_state = same_state &&
          (gold.g_chain[0].u_cells.fifo_mem[i] == mut.g_chain[0].u_cells.fifo_mem[i]) &&
          (gold.g_chain[1].u_cells.fifo_mem[i] == mut.g_chain[1].u_cells.fifo_mem[i]);
    end

    same_chain_more = 1'b1;
    for (c = 0; c < CHAINS; c = c + 1) begin
`ifndef WEAK
      same_chain_more = same_chain_more && ((gold.chain_more_q[c] == mut.chain_more_q[c]) ||
          !gold.ctx_active_q);
`endif
    end
  end

  // RESET IN CYCLE 0
  // Both copies start from one arbitrary state, as two identical chips would.
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  always @(*) begin
    if (first) begin
      assume (!rst_n);
      assume (same_state);
      assume (gold.chain_more_q == mut.chain_more_q);
    end
  end

  // EQUAL OUTPUTS
  always @(*) begin
    if (!first) begin
      assert (gold_frm_full == mut_frm_full);
      assert (gold_close_ack == mut_close_ack);
      assert (gold_req_valid == mut_req_valid);
      assert (gold_req_cell == mut_req_cell);
      assert (gold_req_meta == mut_req_meta);
      assert (gold_lnk_rd_valid == mut_lnk_rd_valid);
      assert (gold_lnk_rd_cell == mut_lnk_rd_cell);
      assert (gold_lnk_rd_bank == mut_lnk_rd_bank);
      assert (same_state);
      assert (same_chain_more);
    end
  end

endmodule
