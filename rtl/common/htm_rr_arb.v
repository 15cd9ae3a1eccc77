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

  generate
    if (N == 1) begin : g_single
      assign grant = req;

      wire arb_unused = &{1'b0, clk, rst_n, accept};
    end else begin : g_multi
      reg  [N-1:0] arb_mask;  // requesters after the last grant
      wire [N-1:0] arb_req_masked = req & arb_mask;
      wire [N-1:0] arb_grant_masked;
      wire [N-1:0] arb_grant_plain;
      wire [N-1:0] arb_below_grant;

      // LOWEST SET BIT
      assign arb_grant_masked = arb_req_masked & (~arb_req_masked + 1'b1);
      assign arb_grant_plain  = req & (~req + 1'b1);
      assign grant            = (|arb_req_masked) ? arb_grant_masked : arb_grant_plain;
      assign arb_below_grant  = grant - 1'b1;

      // POINTER UPDATE
      // An empty mask after the top requester wins means all requesters are eligible again.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          arb_mask <= {N{1'b1}};
        end else if (accept && (|req)) begin
          if (grant[N-1]) begin
            arb_mask <= {N{1'b1}};
          end else begin
            arb_mask <= ~(arb_below_grant | grant);
          end
        end
      end
    end
  endgenerate

endmodule
