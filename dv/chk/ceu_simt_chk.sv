// SIMT control checker

`include "ceu_defs.vh"

module ceu_simt_chk #(
    parameter int DoneBound = 20,
    parameter int AccessBound = 32,
    parameter int StateW = 16 + 64 + 5 + 16 + 16 + 256 + 256 + 1 + 32
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    launch_valid,
    input logic [ `CEU_SLOT_W-1:0] launch_slot,
    input logic                    grant_valid,
    input logic [ `CEU_SLOT_W-1:0] grant_slot,
    input logic                    redirect_valid,
    input logic [ `CEU_SLOT_W-1:0] redirect_slot,
    input logic                    ctrl_done_valid,
    input logic [ `CEU_SLOT_W-1:0] ctrl_done_slot,
    input logic                    bar_arrive_valid,
    input logic [ `CEU_SLOT_W-1:0] bar_arrive_slot,
    input logic                    exit_valid,
    input logic [ `CEU_SLOT_W-1:0] exit_slot,
    input logic                    fault_valid,
    input logic                    ret_valid,
    // Only the slot and fault fields of the retire word are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  `CEU_RET_W-1:0] ret_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [  `CEU_WARPS-1:0] bar_wait_reg,
    input logic [  `CEU_WARPS-1:0] pending_reg,
    input logic [`CEU_WARPS*5-1:0] depth_reg,
    input logic [`CEU_WARPS*5-1:0] loops_reg,
    input logic                    ex_valid_reg,
    input logic [ `CEU_SLOT_W-1:0] ex_slot_reg,
    input logic [  `CEU_WARPS-1:0] ex_done_reg,
    input logic                    grant_bar,
    input logic                    launch_restore,
    input logic [  `CEU_WARPS-1:0] bar_wait,
    input logic [  `CEU_WARPS-1:0] bar_release,
    input logic                    st_rd_valid,
    input logic                    st_rd_ready,
    input logic [ `CEU_SLOT_W-1:0] st_rd_slot,
    input logic                    st_rd_done,
    input logic [      StateW-1:0] st_fields,
    input logic                    st_ld_valid,
    input logic                    st_ld_ready,
    input logic [ `CEU_SLOT_W-1:0] st_ld_slot,
    input logic                    rd_busy,
    input logic                    ld_busy,
    input logic [ `CEU_SLOT_W-1:0] ld_slot,
    input logic                    ld_writing,
    input logic                    load_apply,
    input logic [ `CEU_SLOT_W-1:0] load_apply_slot,
    input logic                    port_rd_en,
    input logic                    port_wr_en,
    input logic [             7:0] port_wr_addr
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int Warps = `CEU_WARPS;

  logic [Warps-1:0] outstanding;
  logic [Warps-1:0] bar_outstanding;
  int unsigned age[Warps];
  logic [`CEU_SLOT_W-1:0] ret_slot;

  assign ret_slot = ret_bus[`CEU_RET_SLOT];

  // Track the control instruction in flight per warp
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      bar_outstanding <= '0;
      for (int w = 0; w < Warps; w++) age[w] <= 0;
    end else begin
      for (int w = 0; w < Warps; w++) begin
        if (launch_valid && int'(launch_slot) == w) begin
          // A slot freed at a barrier after a save is launched again
          outstanding[w] <= 1'b0;
          bar_outstanding[w] <= 1'b0;
          age[w] <= 0;
        end else if (ret_valid && int'(ret_slot) == w) begin
          outstanding[w] <= 1'b0;
          bar_outstanding[w] <= 1'b0;
          age[w] <= 0;
        end else if (grant_valid && int'(grant_slot) == w) begin
          outstanding[w] <= 1'b1;
          bar_outstanding[w] <= grant_bar;
          age[w] <= 0;
        end else if (outstanding[w] && !bar_wait_reg[w]) begin
          age[w] <= age[w] + 1;
        end
      end
    end
  end

  // At most one control instruction per warp
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (in_reset) grant_valid |-> !outstanding[grant_slot]);

  // Every granted instruction retires exactly once
  a_retire_once :
  assert property (@(posedge clk) disable iff (in_reset) ret_valid |-> outstanding[ret_slot]);

  a_done_with_retire :
  assert property (@(posedge clk) disable iff (in_reset)
      ctrl_done_valid == ret_valid && (!ret_valid || ctrl_done_slot == ret_slot));

  // Redirects, exits, arrivals and faults follow a grant
  a_redirect_after_grant :
  assert property (@(posedge clk) disable iff (in_reset)
      redirect_valid |-> ret_valid && redirect_slot == ret_slot && !ret_bus[`CEU_RET_FAULT]);

  a_exit_with_retire :
  assert property (@(posedge clk) disable iff (in_reset)
      exit_valid |-> ret_valid && exit_slot == ret_slot && !redirect_valid);

  a_fault_with_retire :
  assert property (@(posedge clk) disable iff (in_reset)
      fault_valid |-> ret_valid && ret_bus[`CEU_RET_FAULT] && !redirect_valid);

  a_arrive_after_grant :
  assert property (@(posedge clk) disable iff (in_reset)
      bar_arrive_valid |-> outstanding[bar_arrive_slot]);

  a_launch_quiet :
  assert property (@(posedge clk) disable iff (in_reset)
      launch_valid |-> !outstanding[launch_slot] || bar_wait_reg[launch_slot]);

  // The completion mark names the executing warp
  a_done_mark :
  assert property (@(posedge clk) disable iff (in_reset)
      ex_done_reg == '0 || (ex_valid_reg && ex_done_reg == (Warps'(1) << ex_slot_reg)));

  // The executing warp has no completion waiting in its holding registers
  a_hold_free :
  assert property (@(posedge clk) disable iff (in_reset) ex_valid_reg |-> !pending_reg[ex_slot_reg]);

  // State read and load ports
  logic read_take;
  logic load_take;
  logic fields_held;
  int unsigned read_age;
  int unsigned load_age;
  logic [StateW-1:0] fields_prev;

  assign read_take = st_rd_valid && st_rd_ready;
  assign load_take = st_ld_valid && st_ld_ready;

  always_ff @(posedge clk) begin
    fields_prev <= st_fields;
    if (!rst_n) begin
      fields_held <= 1'b0;
      read_age <= 0;
      load_age <= 0;
    end else begin
      if (read_take) fields_held <= 1'b0;
      else if (st_rd_done) fields_held <= 1'b1;
      read_age <= read_take ? 0 : (rd_busy ? read_age + 1 : 0);
      load_age <= load_take ? 0 : (ld_busy ? load_age + 1 : 0);
    end
  end

  // Read fields stay as they were at the done pulse until the next read is
  // taken. The BAR PC of a warp that never executed BAR is unknown and is read
  // as it is, so the comparison is of four-state values.
  a_read_stable :
  assert property (@(posedge clk) disable iff (in_reset) fields_held && !$past(
      read_take
  ) |-> st_fields === fields_prev);

  a_read_done_once :
  assert property (@(posedge clk) disable iff (in_reset) st_rd_done |=> !st_rd_done);

  a_done_after_read :
  assert property (@(posedge clk) disable iff (in_reset) st_rd_done |-> !rd_busy);

  // Both accesses end within the bound that the control hold gives them
  a_read_bound :
  assert property (@(posedge clk) disable iff (in_reset) read_age <= AccessBound);

  a_load_bound :
  assert property (@(posedge clk) disable iff (in_reset) load_age <= AccessBound);

  // Grants keep the RAM, and the load port writes only its own slot
  a_read_after_grant :
  assert property (@(posedge clk) disable iff (in_reset) port_rd_en |-> !grant_valid);

  a_load_own_slot :
  assert property (@(posedge clk) disable iff (in_reset)
      port_wr_en |-> !ex_valid_reg && ld_busy && port_wr_addr[7:4] == ld_slot);

  // A loaded slot is not live: nothing of it is in flight but a withdrawn BAR
  a_load_not_live :
  assert property (@(posedge clk) disable iff (in_reset)
      load_take |-> (!outstanding[st_ld_slot] || bar_wait_reg[st_ld_slot]) &&
      !pending_reg[st_ld_slot] && !(ex_valid_reg && ex_slot_reg == st_ld_slot) &&
      !(launch_valid && launch_slot == st_ld_slot));

  // No control instruction of a slot is granted while its frames are written
  a_no_grant_while_loading :
  assert property (@(posedge clk) disable iff (in_reset)
      grant_valid && ld_writing |-> grant_slot != ld_slot);

  a_read_not_loaded :
  assert property (@(posedge clk) disable iff (in_reset)
      read_take && ld_writing |-> st_rd_slot != ld_slot);

  // The warp registers of a load are written in the cycle after the take
  a_read_not_applying :
  assert property (@(posedge clk) disable iff (in_reset) read_take |-> !load_apply);

  a_apply_after_take :
  assert property (@(posedge clk) disable iff (in_reset)
      load_take |=> load_apply && load_apply_slot == $past(
      st_ld_slot
  ));

  c_launch_at_apply :
  cover property (@(posedge clk) disable iff (in_reset)
      launch_valid && launch_restore && load_apply && launch_slot == load_apply_slot);

  c_restore_launch :
  cover property (@(posedge clk) disable iff (in_reset) launch_valid && launch_restore);

  c_read_at_barrier :
  cover property (@(posedge clk) disable iff (in_reset) read_take && bar_wait_reg[st_rd_slot]);

  // Completion within the round-robin drain of all warps, except at a barrier
  generate
    for (genvar w = 0; w < Warps; w++) begin : g_warp
      a_done_bound :
      assert property (@(posedge clk) disable iff (in_reset) age[w] <= DoneBound);

      a_pending_outstanding :
      assert property (@(posedge clk) disable iff (in_reset) pending_reg[w] |-> outstanding[w]);

      a_bar_wait_outstanding :
      assert property (@(posedge clk) disable iff (in_reset) bar_wait[w] |-> bar_outstanding[w]);

      // The wait is registered, so it still shows in the cycle of its release
      a_bar_wait_release :
      assert property (@(posedge clk) disable iff (in_reset) bar_release[w] |=> !bar_wait[w]);

      a_bar_wait_registered :
      assert property (@(posedge clk) disable iff (in_reset)
          bar_release[w] && bar_wait_reg[w] |-> bar_wait[w]);

      a_depth_limit :
      assert property (@(posedge clk) disable iff (in_reset)
          depth_reg[5*w+:5] <= `CEU_STACK_DEPTH && loops_reg[5*w+:5] <= depth_reg[5*w+:5]);
    end
  endgenerate

endmodule

bind ceu_simt ceu_simt_chk u_simt_chk (
    .clk(clk),
    .rst_n(rst_n_reg),
    .launch_valid(launch_valid),
    .launch_slot(launch_slot),
    .grant_valid(grant_valid),
    .grant_slot(grant_slot),
    .redirect_valid(redirect_valid),
    .redirect_slot(redirect_slot),
    .ctrl_done_valid(ctrl_done_valid),
    .ctrl_done_slot(ctrl_done_slot),
    .bar_arrive_valid(bar_arrive_valid),
    .bar_arrive_slot(bar_arrive_slot),
    .exit_valid(exit_valid),
    .exit_slot(exit_slot),
    .fault_valid(fault_valid),
    .ret_valid(ret_valid),
    .ret_bus(ret_bus),
    .bar_wait_reg(bar_wait_reg),
    .pending_reg(pending_reg),
    .depth_reg(depth_reg),
    .loops_reg(loops_reg),
    .ex_valid_reg(ex_valid_reg),
    .ex_slot_reg(ex_slot_reg),
    .ex_done_reg(ex_done_reg),
    .grant_bar(grant_bar),
    .launch_restore(launch_restore),
    .bar_wait(bar_wait),
    .bar_release(bar_release),
    .st_rd_valid(st_rd_valid),
    .st_rd_ready(st_rd_ready),
    .st_rd_slot(st_rd_slot),
    .st_rd_done(st_rd_done),
    .st_fields({
      st_active, st_preds, st_depth, st_loop, st_else, st_entry, st_other, st_bar, st_bar_pc
    }),
    .st_ld_valid(st_ld_valid),
    .st_ld_ready(st_ld_ready),
    .st_ld_slot(st_ld_slot),
    .rd_busy(u_port.rd_busy_reg),
    .ld_busy(u_port.ld_busy_reg),
    .ld_slot(u_port.ld_slot_reg),
    .ld_writing(u_port.ld_writing),
    .load_apply(load_apply),
    .load_apply_slot(load_apply_slot),
    .port_rd_en(port_rd_en),
    .port_wr_en(port_wr_en),
    .port_wr_addr(port_wr_addr)
);
