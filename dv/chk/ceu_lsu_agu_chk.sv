// Address unit checker

`include "ceu_defs.vh"

module ceu_lsu_agu_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        in_valid,
    input logic                        in_ready,
    input logic [      `CEU_ISS_W-1:0] in_bus,
    input logic [`CEU_CONTEXTS*17-1:0] cfg_slm_base,
    input logic [`CEU_CONTEXTS*17-1:0] cfg_slm_limit,
    input logic                        itab_free,
    input logic [     `CEU_ITAB_W-1:0] itab_free_id,
    input logic                        itab_alloc_valid,
    input logic [     `CEU_ITAB_W-1:0] itab_alloc_id,
    input logic [      `CEU_ISS_W-1:0] itab_alloc_bus,
    input logic                        mem_inc_valid,
    input logic [     `CEU_SLOT_W-1:0] mem_inc_slot,
    input logic                        glb_valid,
    input logic                        glb_ready,
    input logic [       `CEU_LI_W-1:0] glb_bus,
    input logic                        slm_valid,
    input logic                        slm_ready,
    input logic [       `CEU_LI_W-1:0] slm_bus,
    input logic                        src_done_valid,
    input logic [     `CEU_SLOT_W-1:0] src_done_slot,
    input logic                        fault_valid,
    input logic [     `CEU_FREP_W-1:0] fault_report,
    input logic                        ret_valid,
    input logic [      `CEU_RET_W-1:0] ret_bus,
    input logic                        rel_valid,
    input logic [     `CEU_SLOT_W-1:0] rel_slot
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int CHANNELS = `CEU_CHANNELS;

  logic glb_take;
  logic slm_take;
  logic [1:0] held;
  logic handoff_open;
  logic [`CEU_ITAB_W-1:0] handoff_id;

  assign glb_take = glb_valid && glb_ready;
  assign slm_take = slm_valid && slm_ready;

  // Instructions accepted and not yet faulted or handed on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      handoff_open <= 1'b0;
    end else begin
      held <= held + 2'(in_valid && in_ready) - 2'(ret_valid || glb_take || slm_take);
      if (itab_alloc_valid && !(glb_take || slm_take)) handoff_open <= 1'b1;
      else if (glb_take || slm_take) handoff_open <= 1'b0;
      if (itab_alloc_valid) handoff_id <= itab_alloc_id;
    end
  end

  // Handshakes hold until taken. A hold starts only in a cycle out of reset,
  // because after a reset of one cycle the attempt begun in the reset cycle
  // is not disabled and would see the reset values.
  a_in_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && in_valid && !in_ready |=> in_valid && $stable(
      in_bus
  ));

  a_glb_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && glb_valid && !glb_ready |=> glb_valid && $stable(
      glb_bus
  ));

  a_slm_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && slm_valid && !slm_ready |=> slm_valid && $stable(
      slm_bus
  ));

  a_one_target :
  assert property (@(posedge clk) disable iff (in_reset) !(glb_valid && slm_valid));

  a_space_target :
  assert property (@(posedge clk) disable iff (in_reset)
      (glb_valid |-> !glb_bus[`CEU_LI_SPACE]) and (slm_valid |-> slm_bus[`CEU_LI_SPACE]));

  a_held_bound :
  assert property (@(posedge clk) disable iff (in_reset) held <= 2'd2);

  // A table entry is taken only when it was offered in the cycle before and
  // not taken then, once per instruction, with its count and source-done
  logic offered;
  logic taken;
  logic [`CEU_ITAB_W-1:0] offered_id;

  always_ff @(posedge clk) begin
    offered <= rst_n && itab_free;
    taken <= rst_n && itab_alloc_valid;
    offered_id <= itab_free_id;
  end

  a_alloc_free :
  assert property (@(posedge clk) disable iff (in_reset)
      itab_alloc_valid |-> offered && !taken && (itab_alloc_id == offered_id));

  a_alloc_inc :
  assert property (@(posedge clk) disable iff (in_reset)
      (itab_alloc_valid == mem_inc_valid) &&
      (!itab_alloc_valid || (mem_inc_slot == itab_alloc_bus[`CEU_ISS_SLOT])));

  a_alloc_once :
  assert property (@(posedge clk) disable iff (in_reset) itab_alloc_valid |-> !handoff_open);

  a_handoff_after_alloc :
  assert property (@(posedge clk) disable iff (in_reset)
      (glb_take || slm_take) |-> handoff_open || itab_alloc_valid);

  a_handoff_id :
  assert property (@(posedge clk) disable iff (in_reset)
      (glb_valid && handoff_open |-> glb_bus[`CEU_LI_ITAB] == handoff_id) and
      (slm_valid && handoff_open |-> slm_bus[`CEU_LI_ITAB] == handoff_id));

  a_src_done :
  assert property (@(posedge clk) disable iff (in_reset)
      (src_done_valid == (itab_alloc_valid || ret_valid)) &&
      (!itab_alloc_valid || (src_done_slot == itab_alloc_bus[`CEU_ISS_SLOT])) &&
      (!ret_valid || (src_done_slot == ret_bus[`CEU_RET_SLOT])));

  // A faulting instruction retires faulted, reports, and takes no entry
  a_fault_ret :
  assert property (@(posedge clk) disable iff (in_reset)
      (fault_valid == ret_valid) && (!ret_valid || (ret_bus[`CEU_RET_FAULT] && !itab_alloc_valid)));

  a_fault_code :
  assert property (@(posedge clk) disable iff (in_reset)
      fault_valid |-> (fault_report[`CEU_FREP_CODE] inside {`CEU_FAULT_MISALIGNED,
                                                            `CEU_FAULT_SLM_BOUNDS}) &&
      fault_report[`CEU_FREP_CODE] == ret_bus[`CEU_RET_CODE]);

  a_rel_with_ret :
  assert property (@(posedge clk) disable iff (in_reset)
      rel_valid |-> ret_valid && rel_slot == ret_bus[`CEU_RET_SLOT]);

  // Every channel handed on is aligned, and every SLM channel is inside its window
  function automatic logic aligned(logic [`CEU_LI_W-1:0] word);
    logic [3:0] bytes;
    logic [`CEU_VEC_W-1:0] addrs;
    addrs = word[`CEU_LI_ADDR];
    case (word[`CEU_LI_SIZE])
      `CEU_SIZE_U8, `CEU_SIZE_S8: bytes = 1;
      `CEU_SIZE_U16, `CEU_SIZE_S16: bytes = 2;
      `CEU_SIZE_B32: bytes = 4;
      default: bytes = 8;
    endcase
    for (int c = 0; c < CHANNELS; c++) begin
      if (word[`CEU_LI_EXEC] >> c & 1) begin
        if ((addrs[32*c+:32] % bytes) != 0) return 1'b0;
        if (word[`CEU_LI_SPACE]) begin
          logic [16:0] base;
          logic [16:0] limit;
          base  = cfg_slm_base[17*word[`CEU_LI_CTX]+:17];
          limit = cfg_slm_limit[17*word[`CEU_LI_CTX]+:17];
          if (addrs[32*c+:32] < 32'(base)) return 1'b0;
          if (addrs[32*c+:32] + bytes > 32'(limit)) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_glb_checked :
  assert property (@(posedge clk) disable iff (in_reset) glb_valid |-> aligned(glb_bus));

  a_slm_checked :
  assert property (@(posedge clk) disable iff (in_reset) slm_valid |-> aligned(slm_bus));

  c_misaligned :
  cover property (@(posedge clk) disable iff (in_reset)
      fault_valid && fault_report[`CEU_FREP_CODE] == `CEU_FAULT_MISALIGNED);

  c_slm_bounds :
  cover property (@(posedge clk) disable iff (in_reset)
      fault_valid && fault_report[`CEU_FREP_CODE] == `CEU_FAULT_SLM_BOUNDS);

  c_itab_wait :
  cover property (@(posedge clk) disable iff (in_reset) held != 0 && !itab_free);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (in_reset) glb_take ##1 glb_take);

endmodule

bind ceu_lsu_agu ceu_lsu_agu_chk u_lsu_agu_chk (
    .clk             (clk),
    .rst_n           (rst_n_reg),
    .in_valid        (in_valid),
    .in_ready        (in_ready),
    .in_bus          (in_bus),
    .cfg_slm_base    (cfg_slm_base),
    .cfg_slm_limit   (cfg_slm_limit),
    .itab_free       (itab_free),
    .itab_free_id    (itab_free_id),
    .itab_alloc_valid(itab_alloc_valid),
    .itab_alloc_id   (itab_alloc_id),
    .itab_alloc_bus  (itab_alloc_bus),
    .mem_inc_valid   (mem_inc_valid),
    .mem_inc_slot    (mem_inc_slot),
    .glb_valid       (pass_glb_valid),
    .glb_ready       (pass_glb_ready),
    .glb_bus         (out_word),
    .slm_valid       (pass_slm_valid),
    .slm_ready       (pass_slm_ready),
    .slm_bus         (out_word),
    .src_done_valid  (src_done_valid),
    .src_done_slot   (src_done_slot),
    .fault_valid     (fault_valid),
    .fault_report    (fault_report),
    .ret_valid       (ret_valid),
    .ret_bus         (ret_bus),
    .rel_valid       (rel_valid),
    .rel_slot        (rel_slot)
);
