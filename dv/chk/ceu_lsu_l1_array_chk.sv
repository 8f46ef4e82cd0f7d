// L1 array checker

`include "ceu_defs.vh"

module ceu_lsu_l1_array_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    read_valid,
    input logic                    store_valid,
    input logic [             1:0] store_way,
    input logic                    update_valid,
    input logic [             1:0] update_way,
    input logic                    install_valid,
    input logic [             1:0] install_way,
    input logic [`CEU_L1_WAYS-1:0] way_write,
    input logic [`CEU_L1_WAYS-1:0] late_write,
    input logic [`CEU_L1_WAYS-1:0] data_ok_reg
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  // Writers of the data RAM never share a cycle where the held write data
  // has one register for them
  a_install_alone :
  assert property (@(posedge clk) disable iff (in_reset)
      install_valid |-> !update_valid && !store_valid);
  a_update_store_apart :
  assert property (@(posedge clk) disable iff (in_reset)
      update_valid && store_valid |-> update_way != store_way);

  // A write reaches its RAM exactly one cycle later
  a_write_late :
  assert property (@(posedge clk) disable iff (in_reset) $past(
      rst_n
  ) |-> late_write == $past(
      way_write
  ));
  a_install_way :
  assert property (@(posedge clk) disable iff (in_reset) install_valid |=> late_write[$past(
      install_way
  )]);

  // A read beside a write of its way, or a write of the cycle before, is refused
  a_refuse_read :
  assert property (@(posedge clk) disable iff (in_reset)
      read_valid && (|(way_write | late_write)) |=>
      !(|(data_ok_reg & $past(
      way_write | late_write
  ))));

endmodule

bind ceu_lsu_l1_array ceu_lsu_l1_array_chk u_array_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .read_valid   (read_valid),
    .store_valid  (store_valid),
    .store_way    (store_way),
    .update_valid (update_valid),
    .update_way   (update_way),
    .install_valid(install_valid),
    .install_way  (install_way),
    .way_write    (way_write),
    .late_write   (late_write),
    .data_ok_reg  (data_ok_reg)
);
