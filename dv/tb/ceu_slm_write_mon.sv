// SLM RAM write monitor

`include "ceu_defs.vh"

// Bound to every RAM wrapper, it counts the write cycles of those that lie inside the SLM. A
// store or atomic shows at the SLM only as such a write, because the faulting context's window
// is zeroed by its next ENABLE and no other context can read it.
module ceu_slm_write_mon #(
    parameter int WE_W = 1
) (
    input logic            clk,
    input logic            en,
    input logic [WE_W-1:0] we
);

  import ceu_tb_pkg::*;

  bit in_slm = 0;

  initial begin
    string path = $sformatf("%m");
    for (int i = 0; i + 7 <= path.len(); i++)
    if (path.substr(i, i + 6) == ".u_slm.") in_slm = 1;
    if (in_slm) ceu_slm_obs::rams++;
  end

  always @(posedge clk) if (in_slm && en && (we != '0)) ceu_slm_obs::writes++;

endmodule

bind ceu_ram_sp ceu_slm_write_mon #(
    .WE_W(WIDTH / SLICE_W)
) u_slm_write_mon (
    .clk(clk),
    .en (en),
    .we (we)
);

bind ceu_ram_1r1w ceu_slm_write_mon #(
    .WE_W(1)
) u_slm_write_mon (
    .clk(clk),
    .en (wr_en),
    .we (wr_en)
);
