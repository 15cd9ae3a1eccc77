// Bank writes of the ingress, counted while a test asks for them.

package htm_tb_bank_pkg;
  localparam int MaxBanks = 64;
  bit counting;
  longint writes[MaxBanks];

  function automatic void clear();
    counting = 0;
    foreach (writes[b]) writes[b] = 0;
  endfunction
endpackage

module htm_tb_bank_monitor #(
    parameter int NUM_BANKS = 16
) (
    input wire clk,
    input wire [NUM_BANKS-1:0] bank_wr_mask
);
  always @(posedge clk)
    if (htm_tb_bank_pkg::counting)
      for (int b = 0; b < NUM_BANKS; b++)
        if (bank_wr_mask[b]) htm_tb_bank_pkg::writes[b]++;
endmodule

`ifndef HTM_GLS
bind htm_ing htm_tb_bank_monitor #(
    .NUM_BANKS(NUM_BANKS)
) u_tb_bank_monitor (
    .clk         (clk),
    .bank_wr_mask(ing_bank_wr_mask)
);
`endif
