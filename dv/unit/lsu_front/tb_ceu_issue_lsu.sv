// Load-store issue stage testbench

`include "ceu_defs.vh"

module tb_ceu_issue_lsu;

  localparam int Count = 4000;
  localparam int Warps = `CEU_WARPS;
  localparam int Ch = `CEU_CHANNELS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic grant_valid;
  logic [`CEU_SLOT_W-1:0] grant_slot;
  logic port_ready;
  logic [Warps*`CEU_INSTR_W-1:0] head_instr;
  logic [Warps*`CEU_PC_W-1:0] head_pc;
  logic [Warps*`CEU_INFO_W-1:0] head_info;
  logic [Warps*`CEU_SEQ_W-1:0] head_seq;
  logic [Warps*`CEU_SB_ID_W-1:0] free_id;
  logic [Warps*Ch-1:0] active_mask;
  logic [Warps*`CEU_PREDS*Ch-1:0] pred_file;
  logic [Warps*`CEU_CTX_W-1:0] warp_ctx;
  logic [Warps*`CEU_NBLK_W-1:0] warp_blocks;
  logic [`CEU_MAP_W-1:0] warp_map;
  logic charge_valid;
  logic [4:0] charge_cycles;
  logic iss_valid;
  logic iss_ready;
  logic [`CEU_ISS_W-1:0] iss_bus;
  logic rel_valid;
  logic [`CEU_SLOT_W-1:0] rel_slot;
  logic [`CEU_SB_ID_W-1:0] rel_id;
  logic src_done_valid;
  logic [`CEU_SLOT_W-1:0] src_done_slot;
  logic fault_valid;
  logic [`CEU_FREP_W-1:0] fault_report;
  logic ret_valid;
  logic [`CEU_RET_W-1:0] ret_bus;

  ceu_issue #(
      .PORT(`CEU_PORT_LSU)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .grant_valid   (grant_valid),
      .grant_slot    (grant_slot),
      .port_ready    (port_ready),
      .head_instr    (head_instr),
      .head_pc       (head_pc),
      .head_info     (head_info),
      .head_seq      (head_seq),
      .free_id       (free_id),
      .active_mask   (active_mask),
      .pred_file     (pred_file),
      .warp_ctx      (warp_ctx),
      .warp_blocks   (warp_blocks),
      .warp_map      (warp_map),
      .cfg_mode      (`CEU_MODE_SCC),
      .charge_valid  (charge_valid),
      .charge_cycles (charge_cycles),
      .iss_valid     (iss_valid),
      .iss_ready     (iss_ready),
      .iss_bus       (iss_bus),
      .rel_valid     (rel_valid),
      .rel_slot      (rel_slot),
      .rel_id        (rel_id),
      .src_done_valid(src_done_valid),
      .src_done_slot (src_done_slot),
      .fault_valid   (fault_valid),
      .fault_report  (fault_report),
      .ret_valid     (ret_valid),
      .ret_bus       (ret_bus)
  );

  // Expected outcome of a grant, from the register-bounds and register-placement rules
  typedef struct {
    logic [3:0] slot;
    logic [127:0] instr;
    logic [15:0] exec;
    bit fault;
    logic [7:0] fault_reg;
    int regs[$];
    int phys_fields[$];
    logic [10:0] phys[$];
  } expect_t;

  expect_t expected[$];
  int errors;
  int issued;
  int faulted;
  int empty;

  function automatic logic [10:0] place(int slot, int r);
    logic [7:0] block;
    block = warp_map[8*(32*slot+(r>>3))+:8];
    return {2'((r + slot) % 4), block, 1'(r >> 2)};
  endfunction

  // Fill a head with a random memory or message instruction and its summary
  task automatic make_head(int slot, int serial);
    logic [127:0] instr;
    logic [`CEU_INFO_W-1:0] info;
    int kind;
    int limit;
    instr = '0;
    info = '0;
    kind = $urandom_range(0, 5);
    limit = 8 * warp_blocks[`CEU_NBLK_W*slot+:`CEU_NBLK_W];
    instr[`CEU_I_DST] = 8'($urandom_range(0, limit + 8));
    instr[`CEU_I_SRC0] = 8'($urandom_range(0, limit + 8));
    instr[`CEU_I_SRC1] = 8'($urandom_range(0, limit + 8));
    instr[`CEU_I_SRC2] = 8'($urandom_range(0, limit + 8));
    info[`CEU_INFO_PORT] = `CEU_PORT_LSU;
    case (kind)
      0: begin
        instr[`CEU_I_OP] = `CEU_OP_LD;
        instr[`CEU_I_SIZE] = `CEU_SIZE_B64;
        instr[8] = 1'b0;
        info[`CEU_INFO_SRC_RD] = 3'b001;
        info[`CEU_INFO_DST_WR] = 1'b1;
        info[`CEU_INFO_DST_PAIR] = 1'b1;
        info[`CEU_INFO_MEM] = 1'b1;
      end
      1: begin
        instr[`CEU_I_OP] = `CEU_OP_ST;
        instr[`CEU_I_SIZE] = `CEU_SIZE_B64;
        instr[24] = 1'b0;
        info[`CEU_INFO_SRC_RD] = 3'b011;
        info[`CEU_INFO_SRC_PAIR] = 3'b010;
        info[`CEU_INFO_MEM] = 1'b1;
      end
      2: begin
        instr[`CEU_I_OP] = `CEU_OP_ATOM;
        instr[`CEU_I_SIZE] = `CEU_SIZE_B32;
        info[`CEU_INFO_SRC_RD] = 3'b111;
        info[`CEU_INFO_DST_WR] = 1'b1;
        info[`CEU_INFO_MEM] = 1'b1;
      end
      3: begin
        instr[`CEU_I_OP] = `CEU_OP_LD;
        instr[`CEU_I_SIZE] = `CEU_SIZE_B32;
        info[`CEU_INFO_SRC_RD] = 3'b001;
        info[`CEU_INFO_DST_WR] = 1'b1;
        info[`CEU_INFO_MEM] = 1'b1;
      end
      4: begin
        instr[`CEU_I_OP] = `CEU_OP_SAMPLE;
        instr[9:8] = 2'b00;
        info[`CEU_INFO_SRC_RD] = 3'b011;
        info[`CEU_INFO_DST_WR] = 1'b1;
        info[`CEU_INFO_DST_PAIR] = 1'b1;
        info[`CEU_INFO_MSG] = 1'b1;
        info[`CEU_INFO_QUAD] = 1'b1;
      end
      default: begin
        instr[`CEU_I_OP] = `CEU_OP_RTWRITE;
        instr[17:16] = 2'b00;
        info[`CEU_INFO_SRC_RD] = 3'b001;
        info[`CEU_INFO_SRC_PAIR] = 3'b001;
        info[`CEU_INFO_MSG] = 1'b1;
        info[`CEU_INFO_QUAD] = 1'b1;
      end
    endcase
    head_instr[`CEU_INSTR_W*slot+:`CEU_INSTR_W] = instr;
    head_info[`CEU_INFO_W*slot+:`CEU_INFO_W] = info;
    head_pc[32*slot+:32] = 32'(serial * 16);
    head_seq[8*slot+:8] = 8'(serial);
    free_id[3*slot+:3] = 3'($urandom_range(0, 7));
    active_mask[Ch*slot+:Ch] = ($urandom_range(0, 7) == 0) ? 16'h0 : 16'($urandom());
  endtask

  // Work out what the stage must do with the head it is granted
  function automatic expect_t predict(int slot);
    expect_t e;
    logic [127:0] instr;
    logic [`CEU_INFO_W-1:0] info;
    int limit;
    int first[4];
    int count[4];
    logic [2:0] src_read;
    logic [2:0] src_pair;
    e.slot = 4'(slot);
    instr = head_instr[`CEU_INSTR_W*slot+:`CEU_INSTR_W];
    info = head_info[`CEU_INFO_W*slot+:`CEU_INFO_W];
    e.instr = instr;
    e.exec = active_mask[Ch*slot+:Ch];
    limit = 8 * warp_blocks[`CEU_NBLK_W*slot+:`CEU_NBLK_W];
    first = '{instr[`CEU_I_SRC0], instr[`CEU_I_SRC1], instr[`CEU_I_SRC2], instr[`CEU_I_DST]};
    src_read = info[`CEU_INFO_SRC_RD];
    src_pair = info[`CEU_INFO_SRC_PAIR];
    for (int o = 0; o < 3; o++) count[o] = !src_read[o] ? 0 : src_pair[o] ? 2 : 1;
    count[3] = !info[`CEU_INFO_DST_WR] ? 0 : info[`CEU_INFO_DST_PAIR] ? 2 : 1;
    if (info[`CEU_INFO_QUAD]) begin
      if (info[`CEU_INFO_DST_WR]) count[3] = 4;
      else count[0] = 4;
    end
    e.fault = 1'b0;
    for (int o = 3; o >= 0; o--) begin
      if (count[o] > 0 && first[o] + count[o] - 1 >= limit) begin
        e.fault = 1'b1;
        e.fault_reg = 8'(first[o]);
      end
    end

    // Physical fields to compare, by ISS field position
    for (int o = 0; o < 4; o++) begin
      for (int k = 0; k < count[o]; k++) begin
        int field;
        // fields: 0..3 PA of src0, src1, src2, dst; 4..7 PB of the same
        if (k < 2) field = (k == 0) ? o : 4 + o;
        else if (o == 3) field = (k == 2) ? 2 : 6;
        else field = (k == 2) ? 1 : 5;
        e.phys_fields.push_back(field);
        e.phys.push_back(place(slot, first[o] + k));
      end
    end
    return e;
  endfunction

  function automatic logic [10:0] field_of(logic [`CEU_ISS_W-1:0] bus, int field);
    case (field)
      0: return bus[`CEU_ISS_SRC0_PA];
      1: return bus[`CEU_ISS_SRC1_PA];
      2: return bus[`CEU_ISS_SRC2_PA];
      3: return bus[`CEU_ISS_DST_PA];
      4: return bus[`CEU_ISS_SRC0_PB];
      5: return bus[`CEU_ISS_SRC1_PB];
      6: return bus[`CEU_ISS_SRC2_PB];
      default: return bus[`CEU_ISS_DST_PB];
    endcase
  endfunction

  // Compare every instruction that leaves, in grant order
  bit iss_taken;
  bit ready_before;
  always @(posedge clk) begin
    iss_taken = iss_valid && iss_ready;
    if (rst_n && charge_valid && charge_cycles != 5'd1) begin
      errors++;
      $display("tb_ceu_issue_lsu: ERROR: charge %0d", charge_cycles);
    end
    if (rst_n && (iss_taken || ret_valid)) begin
      expect_t e;
      e = expected.pop_front();
      if (e.fault) begin
        faulted++;
        if (!ret_valid || !fault_valid || fault_report[`CEU_FREP_CODE] != `CEU_FAULT_REG_BOUNDS ||
            fault_report[`CEU_FREP_ADDR] != 32'(e.fault_reg) || !src_done_valid ||
            rel_valid != (e.instr[`CEU_I_OP] inside {`CEU_OP_LD, `CEU_OP_ATOM, `CEU_OP_SAMPLE})) begin
          errors++;
          $display("tb_ceu_issue_lsu: ERROR: pc %h bounds fault wrong (reg %0d)",
                   e.instr[`CEU_I_OP], e.fault_reg);
        end
      end else if (e.exec == 0) begin
        empty++;
        if (!ret_valid || fault_valid || !src_done_valid) begin
          errors++;
          $display("tb_ceu_issue_lsu: ERROR: empty instruction not retired at issue");
        end
      end else begin
        issued++;
        if (!iss_taken || iss_bus[`CEU_ISS_INSTR] != e.instr || iss_bus[`CEU_ISS_EXEC] != e.exec) begin
          errors++;
          $display("tb_ceu_issue_lsu: ERROR: issued word differs");
        end else begin
          foreach (e.phys[i]) begin
            if (field_of(iss_bus, e.phys_fields[i]) != e.phys[i]) begin
              errors++;
              if (errors < 20)
                $display(
                    "tb_ceu_issue_lsu: ERROR: op %h field %0d is %h, expected %h",
                    e.instr[`CEU_I_OP],
                    e.phys_fields[i],
                    field_of(
                        iss_bus, e.phys_fields[i]
                    ),
                    e.phys[i]
                );
            end
          end
        end
      end
    end
    ready_before <= port_ready;
  end

  initial begin
    string seed_name;
    int unsigned seed_value;
    int serial;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "issue_lsu_mixed";
    seed_value = 32'h811C9DC5;
    foreach (seed_name[i]) seed_value = (seed_value ^ seed_name[i]) * 32'h0100_0193;
    void'($urandom(seed_value));
    $display("tb_ceu_issue_lsu: seed %s (%0d), %0d grants", seed_name, seed_value, Count);
    grant_valid = 1'b0;
    grant_slot  = '0;
    iss_ready   = 1'b0;
    pred_file   = '0;
    for (int s = 0; s < Warps; s++) begin
      warp_ctx[2*s+:2] = 2'(s % 4);
      warp_blocks[`CEU_NBLK_W*s+:`CEU_NBLK_W] = 6'($urandom_range(1, 32));
      for (int m = 0; m < 32; m++) warp_map[8*(32*s+m)+:8] = 8'($urandom());
      make_head(s, 0);
    end
    repeat (4) @(negedge clk);
    rst_n  = 1'b1;
    serial = 1;
    while (serial <= Count) begin
      @(negedge clk);
      grant_valid = 1'b0;
      iss_ready   = ($urandom_range(0, 2) != 0);
      if (ready_before && $urandom_range(0, 3) != 0) begin
        int slot;
        slot = $urandom_range(0, Warps - 1);
        make_head(slot, serial);
        grant_valid = 1'b1;
        grant_slot  = 4'(slot);
        expected.push_back(predict(slot));
        serial++;
      end
    end
    @(negedge clk);
    grant_valid = 1'b0;
    iss_ready   = 1'b1;
    repeat (10) @(negedge clk);
    if (expected.size() != 0) begin
      errors++;
      $display("tb_ceu_issue_lsu: ERROR: %0d grants never left", expected.size());
    end
    $display("tb_ceu_issue_lsu: %0d issued, %0d faulted, %0d empty", issued, faulted, empty);
    $display("tb_ceu_issue_lsu: %0d passed, %0d failed", issued + faulted + empty, errors);
    if (errors == 0) $display("tb_ceu_issue_lsu: PASS");
    else $fatal(1, "load-store issue testbench failed with %0d errors", errors);
    $finish;
  end

endmodule
