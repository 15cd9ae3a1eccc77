// APB4 master with read and write tasks, run one transfer at a time or back to back.
module htm_tb_apb (
    input wire clk,
    output logic PSEL,
    output logic PENABLE,
    output logic PWRITE,
    output logic [15:0] PADDR,
    output logic [31:0] PWDATA,
    output logic [3:0] PSTRB,
    output logic [2:0] PPROT,
    input wire [31:0] PRDATA,
    input wire PREADY,
    input wire PSLVERR
);
  import htm_tb_pkg::*;

  localparam int MaxWait = 400;  // a PREADY that stays low longer than this never rises
  localparam int SchedCopyCycles = 80;
  localparam logic [15:0] RegCommit = 16'h0010;
  localparam logic [15:0] ShadowFirst = 16'h4000;
  localparam logic [15:0] ShadowLast = 16'h5FFC;

  bit busy;

  // SCHEDULE COPY WINDOWS AND WAIT FIGURES
  longint copy_start[$];  // boundary cycles of applied schedule commits
  longint done_cycle;  // cycle whose closing edge completed the last transfer
  int waited_accesses;
  int longest_wait;
  longint longest_wait_addr;
  longint latest_end_after_copy;  // completion cycle minus the boundary cycle, at most 80

  // The controller model reports the boundary cycle of every schedule commit it applies.
  function automatic void note_copy(input longint boundary_cycle);
    copy_start.push_back(boundary_cycle);
    if (copy_start.size() > 16) void'(copy_start.pop_front());
  endfunction

  function automatic void clear_waits();
    waited_accesses = 0;
    longest_wait = 0;
    longest_wait_addr = 0;
    latest_end_after_copy = -1;
  endfunction

  // Only a schedule shadow entry or a COMMIT write may wait, and only until the copy that
  // follows a schedule commit has ended. PADDR bits [1:0] take no part in the decode.
  function automatic void check_wait(input bit write, input logic [15:0] addr,
                                     input longint first_cycle, input longint end_cycle,
                                     input int waits);
    bit may_wait;
    longint boundary;
    logic [15:0] word;
    if (waits == 0) return;
    waited_accesses++;
    if (waits > longest_wait) begin
      longest_wait = waits;
      longest_wait_addr = addr;
    end
    word = addr & 16'hFFFC;
    may_wait = (word >= ShadowFirst && word <= ShadowLast) || (write && word == RegCommit);
    boundary = -1;
    foreach (copy_start[i])
    if (copy_start[i] <= end_cycle && copy_start[i] + SchedCopyCycles >= first_cycle)
      boundary = copy_start[i];
    if (boundary >= 0 && end_cycle - boundary > latest_end_after_copy)
      latest_end_after_copy = end_cycle - boundary;
    check(may_wait, $sformatf(
          "APB %s of %h took %0d wait states, only schedule shadow entries and COMMIT writes wait",
          write ? "write" : "read", addr, waits));
    check(boundary >= 0 && end_cycle <= boundary + SchedCopyCycles, $sformatf(
          "APB %s of %h waited %0d cycles and completed in cycle %0d, %s",
          write ? "write" : "read",
          addr,
          waits,
          end_cycle,
          (boundary < 0) ? "with no schedule copy running" :
              $sformatf("%0d cycles after the boundary cycle %0d", end_cycle - boundary, boundary)
          ));
  endfunction

  initial begin
    PSEL = 1'b0;
    PENABLE = 1'b0;
    PWRITE = 1'b0;
    PADDR = '0;
    PWDATA = '0;
    PSTRB = '0;
    PPROT = '0;
    busy = 0;
    clear_waits();
  end

  // REQUEST AND ENGINE
  // Callers post a list of transfers and wait. The engine runs the list with no idle cycle
  // between transfers, each setup phase in the cycle after the previous access completed.
  typedef struct {
    bit write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
  } transfer_t;

  bit req_valid;
  transfer_t req_list[$];
  longint req_setup_cycle;  // cycle of the first setup phase, -1 for the next one
  logic [31:0] rsp_rdata[$];
  bit rsp_err[$];

  // Figures of the last list
  longint setup_cycles[$];
  longint done_cycles[$];
  int wait_counts[$];

  task automatic access_list(input transfer_t list[$], input longint setup_cycle,
                             output logic [31:0] rdata[$], output bit err[$]);
    while (busy) @(posedge clk);
    busy = 1;
    req_list = list;
    req_setup_cycle = setup_cycle;
    req_valid = 1;
    wait (!req_valid);
    rdata = rsp_rdata;
    err   = rsp_err;
    busy  = 0;
  endtask

  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    transfer_t list[$];
    logic [31:0] rdata_list[$];
    bit err_list[$];
    list.push_back('{write: write, addr: addr, wdata: wdata, strb: strb});
    access_list(list, -1, rdata_list, err_list);
    rdata = rdata_list[0];
    err   = err_list[0];
  endtask

  // Setup on one edge, access on the next, sampled before the edge that completes it.
  initial begin
    int waits;
    longint first_cycle;
    transfer_t t;
    req_valid = 0;
    forever begin
      wait (req_valid);
      rsp_rdata.delete();
      rsp_err.delete();
      setup_cycles.delete();
      done_cycles.delete();
      wait_counts.delete();
      if (req_setup_cycle >= 0) begin
        @(negedge clk);
        while (longint'(tb_htm_top.cycle) + 1 < req_setup_cycle) @(negedge clk);
        check(longint'(tb_htm_top.cycle) + 1 == req_setup_cycle, $sformatf(
              "APB setup phase asked for cycle %0d, already past in cycle %0d", req_setup_cycle,
              tb_htm_top.cycle));
      end
      @(posedge clk);
      foreach (req_list[k]) begin
        t = req_list[k];
        PSEL <= 1'b1;
        PENABLE <= 1'b0;
        PWRITE <= t.write;
        PADDR <= t.addr;
        PWDATA <= t.write ? t.wdata : 32'h0;
        PSTRB <= t.write ? t.strb : 4'h0;
        PPROT <= 3'b000;
        @(posedge clk);
        PENABLE <= 1'b1;
        waits = 0;
        @(negedge clk);
        first_cycle = longint'(tb_htm_top.cycle);
        forever begin
          if (PREADY === 1'b1) break;
          waits++;
          if (waits > MaxWait) break;
          @(posedge clk);
          @(negedge clk);
        end
        done_cycle = longint'(tb_htm_top.cycle);
        check(waits <= MaxWait, $sformatf("APB access to %h: PREADY never rose", t.addr));
        check_wait(t.write, t.addr, first_cycle, done_cycle, waits);
        rsp_rdata.push_back(PRDATA);
        rsp_err.push_back(PSLVERR);
        setup_cycles.push_back(first_cycle - 1);
        done_cycles.push_back(done_cycle);
        wait_counts.push_back(waits);
        @(posedge clk);
        if (k == req_list.size() - 1) begin
          PSEL <= 1'b0;
          PENABLE <= 1'b0;
        end
      end
      req_valid = 0;
    end
  end

  task automatic write(input logic [15:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    access (1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic write_strb(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output bit err);
    logic [31:0] unused;
    access (1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output bit err);
    access (1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  // Write that must be accepted
  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    bit err;
    write(addr, data, err);
    check(!err, $sformatf("write %h to %h refused", data, addr));
  endtask

  task automatic read_ok(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    read(addr, data, err);
    check(!err, $sformatf("read of %h refused", addr));
  endtask

  // A write and a read whose setup phase is the cycle after the write completes
  task automatic write_then_read(input logic [15:0] write_addr, input logic [31:0] data,
                                 input logic [15:0] read_addr, output logic [31:0] rdata,
                                 output bit write_err, output bit read_err);
    transfer_t list[$];
    logic [31:0] rdata_list[$];
    bit err_list[$];
    list.push_back('{write: 1'b1, addr: write_addr, wdata: data, strb: 4'hF});
    list.push_back('{write: 1'b0, addr: read_addr, wdata: 32'h0, strb: 4'h0});
    access_list(list, -1, rdata_list, err_list);
    write_err = err_list[0];
    read_err = err_list[1];
    rdata = rdata_list[1];
  endtask

  // Writes back to back, the first setup phase in the given cycle or -1 for the next one
  task automatic write_list_at(input longint setup_cycle, input logic [15:0] addrs[$],
                               input logic [31:0] data[$], output bit err[$]);
    transfer_t list[$];
    logic [31:0] unused[$];
    foreach (addrs[k]) list.push_back('{write: 1'b1, addr: addrs[k], wdata: data[k], strb: 4'hF});
    access_list(list, setup_cycle, unused, err);
  endtask

  // A read whose setup phase is the given cycle
  task automatic read_at(input longint setup_cycle, input logic [15:0] addr,
                         output logic [31:0] data, output bit err);
    transfer_t list[$];
    logic [31:0] rdata_list[$];
    bit err_list[$];
    list.push_back('{write: 1'b0, addr: addr, wdata: 32'h0, strb: 4'h0});
    access_list(list, setup_cycle, rdata_list, err_list);
    data = rdata_list[0];
    err  = err_list[0];
  endtask

endmodule
