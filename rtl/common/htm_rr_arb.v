// Round-robin arbiter, one grant a cycle, priority moves past the accepted grant.
module htm_rr_arb #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         accept,
    output wire [N-1:0] grant
);

  reg  [  N-1:0] arb_mask;  // requesters at or after the pointer
  wire [  N-1:0] arb_req_masked = req & arb_mask;
  wire [  N-1:0] arb_grant_masked;
  wire [  N-1:0] arb_grant_plain;

  // LOWEST SET BIT
  assign arb_grant_masked = arb_req_masked & (~arb_req_masked + 1'b1);
  assign arb_grant_plain  = req & (~req + 1'b1);
  assign grant            = (|arb_req_masked) ? arb_grant_masked : arb_grant_plain;

  // POINTER UPDATE
  // The new mask keeps every requester above the granted one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask <= {N{1'b1}};
    end else if (accept && (|req)) begin
      arb_mask <= ~((grant << 1) - 1'b1) & ~grant;
      if ((grant << 1) == {N{1'b0}}) begin
        arb_mask <= {N{1'b1}};
      end
    end
  end

endmodule
