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

  localparam int MaxWait = 96;
  localparam int CopyCycles = 80;  // SCHED_COPY_CYCLES, the longest wait of a schedule shadow access

  bit busy;
  int wait_limit_hits;

  initial begin
    PSEL = 1'b0;
    PENABLE = 1'b0;
    PWRITE = 1'b0;
    PADDR = '0;
    PWDATA = '0;
    PSTRB = '0;
    PPROT = '0;
    busy = 0;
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
      forever begin
        @(negedge clk);
        if (PREADY === 1'b1) break;
        waits++;
        if (waits > MaxWait) break;
        @(posedge clk);
      end
      check(waits <= MaxWait, $sformatf("APB access to %h: PREADY never rose", req_addr));
      // Schedule shadow accesses and COMMIT writes may wait for the schedule copy.
      if ((req_addr[15:13] == 3'b010) || (req_write && (req_addr == 16'h0010)))
        check(waits < CopyCycles, $sformatf("APB access to %h took %0d wait states", req_addr, waits
              ));
      else check(waits == 0, $sformatf("APB access to %h took %0d wait states", req_addr, waits));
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
