// APB4 master with read and write tasks; one transfer at a time.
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
  // follows a schedule commit has ended.
  function automatic void check_wait(input bit write, input logic [15:0] addr,
                                     input longint first_cycle, input longint end_cycle,
                                     input int waits);
    bit may_wait;
    longint boundary;
    if (waits == 0) return;
    waited_accesses++;
    if (waits > longest_wait) begin
      longest_wait = waits;
      longest_wait_addr = addr;
    end
    may_wait = (addr >= ShadowFirst && addr <= ShadowLast) || (write && addr == RegCommit);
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
  // Callers post one request and wait; the engine below runs every transfer.
  bit req_valid;
  bit req_write;
  logic [15:0] req_addr;
  logic [31:0] req_wdata;
  logic [3:0] req_strb;
  logic [31:0] rsp_rdata;
  bit rsp_err;

  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    while (busy) @(posedge clk);
    busy = 1;
    req_write = write;
    req_addr = addr;
    req_wdata = wdata;
    req_strb = strb;
    req_valid = 1;
    wait (!req_valid);
    rdata = rsp_rdata;
    err   = rsp_err;
    busy  = 0;
  endtask

  // Setup on one edge, access on the next, sampled before the edge that completes it.
  initial begin
    int waits;
    longint first_cycle;
    req_valid = 0;
    forever begin
      wait (req_valid);
      @(posedge clk);
      PSEL <= 1'b1;
      PENABLE <= 1'b0;
      PWRITE <= req_write;
      PADDR <= req_addr;
      PWDATA <= req_write ? req_wdata : 32'h0;
      PSTRB <= req_write ? req_strb : 4'h0;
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
      check(waits <= MaxWait, $sformatf("APB access to %h: PREADY never rose", req_addr));
      check_wait(req_write, req_addr, first_cycle, done_cycle, waits);
      rsp_rdata = PRDATA;
      rsp_err   = PSLVERR;
      @(posedge clk);
      PSEL <= 1'b0;
      PENABLE <= 1'b0;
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

endmodule
