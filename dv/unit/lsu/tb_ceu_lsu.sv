// Load-store unit testbench

`include "ceu_defs.vh"

module tb #(
    parameter int L1Sets = `CEU_L1_SETS,
    parameter int L1MissEntries = `CEU_MISS_ENTRIES,
    parameter int L1WriteEntries = `CEU_WTAB_ENTRIES
);

  import ceu_lsu_tb_pkg::*;
  import ceu_model_pkg::*;

  localparam int Slots = `CEU_WARPS;
  localparam int Ctxs = `CEU_CONTEXTS;
  localparam int IssW = `CEU_ISS_W;
  localparam int VecW = `CEU_VEC_W;
  localparam int Lsrc = `CEU_LSRC_N;
  localparam int RetW = `CEU_RET_W;
  localparam int FrepW = `CEU_FREP_W;
  localparam int SbIds = `CEU_SB_ENTRIES;
  localparam int BlocksPerSlot = 16;
  localparam int SlmWindow = 16384;
  localparam int StallLimit = 3000;
  localparam int ReportEvery = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Unit ports
  logic in_valid;
  logic in_ready;
  logic [IssW-1:0] in_bus;
  logic [Lsrc*VecW-1:0] in_src;
  logic [Ctxs*17-1:0] cfg_slm_base;
  logic [Ctxs*17-1:0] cfg_slm_limit;
  logic [7:0] cfg_retry_limit;
  logic [Ctxs*2-1:0] ctx_state;
  logic [Ctxs-1:0] inval_req;
  logic [Ctxs-1:0] lsu_inval_busy;
  logic [Ctxs-1:0] slm_zero_req;
  logic [Ctxs-1:0] slm_zero_busy;
  logic [Ctxs-1:0] lsu_ctx_busy;
  logic mem_inc_valid;
  logic [`CEU_SLOT_W-1:0] mem_inc_slot;
  logic mem_dec_valid;
  logic [`CEU_SLOT_W-1:0] mem_dec_slot;
  logic src_done_valid;
  logic [`CEU_SLOT_W-1:0] src_done_slot;
  logic agu_rel_valid;
  logic [`CEU_SLOT_W-1:0] agu_rel_slot;
  logic [`CEU_SB_ID_W-1:0] agu_rel_id;
  logic wb_rel_valid;
  logic [`CEU_SLOT_W-1:0] wb_rel_slot;
  logic [`CEU_SB_ID_W-1:0] wb_rel_id;
  logic rf_wr_valid;
  logic rf_wr_ready;
  logic [1:0] rf_wr_bank;
  logic [`CEU_ROW_W-1:0] rf_wr_row;
  logic [VecW-1:0] rf_wr_data;
  logic [`CEU_CHANNELS-1:0] rf_wr_mask;
  logic agu_fault_valid;
  logic [FrepW-1:0] agu_fault_report;
  logic fault_valid;
  logic [FrepW-1:0] fault_report;
  logic agu_ret_valid;
  logic [RetW-1:0] agu_ret_bus;
  logic wb_ret_valid;
  logic [RetW-1:0] wb_ret_bus;

  logic m_axi_mem_awvalid;
  logic m_axi_mem_awready;
  logic [`CEU_MEM_ID_W-1:0] m_axi_mem_awid;
  logic [`CEU_AXI_ADDR_W-1:0] m_axi_mem_awaddr;
  logic [7:0] m_axi_mem_awlen;
  logic [2:0] m_axi_mem_awsize;
  logic [1:0] m_axi_mem_awburst;
  logic m_axi_mem_awlock;
  logic [3:0] m_axi_mem_awcache;
  logic [2:0] m_axi_mem_awprot;
  logic [3:0] m_axi_mem_awqos;
  logic [`CEU_AXI_USER_W-1:0] m_axi_mem_awuser;
  logic m_axi_mem_wvalid;
  logic m_axi_mem_wready;
  logic [`CEU_MEM_DATA_W-1:0] m_axi_mem_wdata;
  logic [`CEU_MEM_DATA_W/8-1:0] m_axi_mem_wstrb;
  logic m_axi_mem_wlast;
  logic m_axi_mem_bvalid;
  logic m_axi_mem_bready;
  logic [`CEU_MEM_ID_W-1:0] m_axi_mem_bid;
  logic [1:0] m_axi_mem_bresp;
  logic m_axi_mem_arvalid;
  logic m_axi_mem_arready;
  logic [`CEU_MEM_ID_W-1:0] m_axi_mem_arid;
  logic [`CEU_AXI_ADDR_W-1:0] m_axi_mem_araddr;
  logic [7:0] m_axi_mem_arlen;
  logic [2:0] m_axi_mem_arsize;
  logic [1:0] m_axi_mem_arburst;
  logic m_axi_mem_arlock;
  logic [3:0] m_axi_mem_arcache;
  logic [2:0] m_axi_mem_arprot;
  logic [3:0] m_axi_mem_arqos;
  logic [`CEU_AXI_USER_W-1:0] m_axi_mem_aruser;
  logic m_axi_mem_rvalid;
  logic m_axi_mem_rready;
  logic [`CEU_MEM_ID_W-1:0] m_axi_mem_rid;
  logic [`CEU_MEM_DATA_W-1:0] m_axi_mem_rdata;
  logic [1:0] m_axi_mem_rresp;
  logic m_axi_mem_rlast;

  // Save engine port of the data master, idle in these tests
  logic cs_rd_cmd_ready;
  logic cs_rd_rsp_valid;
  logic [`CEU_AXI_TAG_W-1:0] cs_rd_rsp_tag;
  logic cs_rd_rsp_half;
  logic [`CEU_LINE_W-1:0] cs_rd_rsp_data;
  logic [1:0] cs_rd_rsp_resp;
  logic cs_wr_cmd_ready;
  logic cs_wr_rsp_valid;
  logic [`CEU_AXI_TAG_W-1:0] cs_wr_rsp_tag;
  logic [1:0] cs_wr_rsp_resp;

  ceu_lsu #(
      .L1_SETS         (L1Sets),
      .L1_MISS_ENTRIES (L1MissEntries),
      .L1_WRITE_ENTRIES(L1WriteEntries)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_ready         (in_ready),
      .in_bus           (in_bus),
      .in_src           (in_src),
      .cfg_slm_base     (cfg_slm_base),
      .cfg_slm_limit    (cfg_slm_limit),
      .cfg_retry_limit  (cfg_retry_limit),
      .ctx_state        (ctx_state),
      .inval_req        (inval_req),
      .lsu_inval_busy   (lsu_inval_busy),
      .slm_zero_req     (slm_zero_req),
      .slm_zero_busy    (slm_zero_busy),
      .lsu_ctx_busy     (lsu_ctx_busy),
      .mem_inc_valid    (mem_inc_valid),
      .mem_inc_slot     (mem_inc_slot),
      .mem_dec_valid    (mem_dec_valid),
      .mem_dec_slot     (mem_dec_slot),
      .src_done_valid   (src_done_valid),
      .src_done_slot    (src_done_slot),
      .agu_rel_valid    (agu_rel_valid),
      .agu_rel_slot     (agu_rel_slot),
      .agu_rel_id       (agu_rel_id),
      .wb_rel_valid     (wb_rel_valid),
      .wb_rel_slot      (wb_rel_slot),
      .wb_rel_id        (wb_rel_id),
      .rf_wr_valid      (rf_wr_valid),
      .rf_wr_ready      (rf_wr_ready),
      .rf_wr_bank       (rf_wr_bank),
      .rf_wr_row        (rf_wr_row),
      .rf_wr_data       (rf_wr_data),
      .rf_wr_mask       (rf_wr_mask),
      .agu_fault_valid  (agu_fault_valid),
      .agu_fault_report (agu_fault_report),
      .fault_valid      (fault_valid),
      .fault_report     (fault_report),
      .agu_ret_valid    (agu_ret_valid),
      .agu_ret_bus      (agu_ret_bus),
      .wb_ret_valid     (wb_ret_valid),
      .wb_ret_bus       (wb_ret_bus),
      .cs_rd_cmd_ready  (cs_rd_cmd_ready),
      .cs_rd_cmd_valid  (1'b0),
      .cs_rd_cmd_tag    ('0),
      .cs_rd_cmd_addr   ('0),
      .cs_rd_cmd_pair   (1'b0),
      .cs_rd_cmd_ctx    ('0),
      .cs_rd_rsp_valid  (cs_rd_rsp_valid),
      .cs_rd_rsp_tag    (cs_rd_rsp_tag),
      .cs_rd_rsp_half   (cs_rd_rsp_half),
      .cs_rd_rsp_data   (cs_rd_rsp_data),
      .cs_rd_rsp_resp   (cs_rd_rsp_resp),
      .cs_wr_cmd_valid  (1'b0),
      .cs_wr_cmd_ready  (cs_wr_cmd_ready),
      .cs_wr_cmd_tag    ('0),
      .cs_wr_cmd_addr   ('0),
      .cs_wr_cmd_data   ('0),
      .cs_wr_cmd_ctx    ('0),
      .cs_wr_rsp_valid  (cs_wr_rsp_valid),
      .cs_wr_rsp_tag    (cs_wr_rsp_tag),
      .cs_wr_rsp_resp   (cs_wr_rsp_resp),
      .m_axi_mem_awvalid(m_axi_mem_awvalid),
      .m_axi_mem_awready(m_axi_mem_awready),
      .m_axi_mem_awid   (m_axi_mem_awid),
      .m_axi_mem_awaddr (m_axi_mem_awaddr),
      .m_axi_mem_awlen  (m_axi_mem_awlen),
      .m_axi_mem_awsize (m_axi_mem_awsize),
      .m_axi_mem_awburst(m_axi_mem_awburst),
      .m_axi_mem_awlock (m_axi_mem_awlock),
      .m_axi_mem_awcache(m_axi_mem_awcache),
      .m_axi_mem_awprot (m_axi_mem_awprot),
      .m_axi_mem_awqos  (m_axi_mem_awqos),
      .m_axi_mem_awuser (m_axi_mem_awuser),
      .m_axi_mem_wvalid (m_axi_mem_wvalid),
      .m_axi_mem_wready (m_axi_mem_wready),
      .m_axi_mem_wdata  (m_axi_mem_wdata),
      .m_axi_mem_wstrb  (m_axi_mem_wstrb),
      .m_axi_mem_wlast  (m_axi_mem_wlast),
      .m_axi_mem_bvalid (m_axi_mem_bvalid),
      .m_axi_mem_bready (m_axi_mem_bready),
      .m_axi_mem_bid    (m_axi_mem_bid),
      .m_axi_mem_bresp  (m_axi_mem_bresp),
      .m_axi_mem_arvalid(m_axi_mem_arvalid),
      .m_axi_mem_arready(m_axi_mem_arready),
      .m_axi_mem_arid   (m_axi_mem_arid),
      .m_axi_mem_araddr (m_axi_mem_araddr),
      .m_axi_mem_arlen  (m_axi_mem_arlen),
      .m_axi_mem_arsize (m_axi_mem_arsize),
      .m_axi_mem_arburst(m_axi_mem_arburst),
      .m_axi_mem_arlock (m_axi_mem_arlock),
      .m_axi_mem_arcache(m_axi_mem_arcache),
      .m_axi_mem_arprot (m_axi_mem_arprot),
      .m_axi_mem_arqos  (m_axi_mem_arqos),
      .m_axi_mem_aruser (m_axi_mem_aruser),
      .m_axi_mem_rvalid (m_axi_mem_rvalid),
      .m_axi_mem_rready (m_axi_mem_rready),
      .m_axi_mem_rid    (m_axi_mem_rid),
      .m_axi_mem_rdata  (m_axi_mem_rdata),
      .m_axi_mem_rresp  (m_axi_mem_rresp),
      .m_axi_mem_rlast  (m_axi_mem_rlast)
  );

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  lsu_mem mem = new();

  lsu_op ops[int];
  lsu_op slot_queue[Slots][$];
  lsu_op presenting;
  lsu_op last_op[Slots];
  int slot_seq[Slots];
  bit [SbIds-1:0] sb_busy[Slots];
  int pc_next[Slots];
  int mem_count[Slots];
  int mem_incs;
  int mem_decs;

  logic [VecW-1:0] rf[4][512];
  logic [1:0] ctx_q[Ctxs];
  longint kill_done_cycle[Ctxs];
  int first_fault[Ctxs];
  logic [31:0] first_fault_addr[Ctxs];
  bit first_fault_agu[Ctxs];
  int fault_reports;

  int errors;
  int checks;
  longint cycle;
  longint last_progress;
  int rf_ready_odds = 75;
  int in_gap_odds = 20;
  bit in_reset;
  bit first_after_reset;
  bit abort_run;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $error("tb_ceu_lsu: cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void pass();
    checks++;
  endfunction

  function automatic void note(string msg);
    $display("tb_ceu_lsu: cycle %0d: %s", cycle, msg);
  endfunction

  // Physical register, with the bank skewed by slot and an identity block map
  function automatic logic [10:0] phys_of(int slot, logic [7:0] register);
    logic [1:0] bank = register[1:0] + 2'(slot);
    int row = 2 * (slot * BlocksPerSlot + int'(register[7:3])) + int'(register[2]);
    return {bank, 9'(row)};
  endfunction

  function automatic bit ctx_enabled(int ctx);
    return ctx_q[ctx] == `CEU_CTX_ENABLED;
  endfunction

  // ---------------------------------------------------------------------------
  // Issued word and operand latches
  // ---------------------------------------------------------------------------
  function automatic logic [IssW-1:0] iss_word(lsu_op op);
    logic [IssW-1:0] word = '0;
    logic [`CEU_INSTR_W-1:0] instr = '0;
    logic [`CEU_INFO_W-1:0] info = '0;
    logic [7:0] src0 = 8'd0;
    logic [7:0] src1 = 8'd2;
    logic [7:0] src2 = 8'd4;
    instr[`CEU_I_OP] = op.opcode;
    instr[`CEU_I_DST] = op.writes_register() ? op.dst : 8'd0;
    instr[`CEU_I_SRC0] = src0;
    instr[`CEU_I_SRC1] = src1;
    instr[`CEU_I_SRC2] = src2;
    instr[`CEU_I_SIZE] = op.size;
    instr[`CEU_I_SPACE] = op.space;
    instr[`CEU_I_FUNC] = op.func;
    instr[`CEU_I_IMM] = op.imm;
    info[`CEU_INFO_PORT] = `CEU_PORT_LSU;
    info[`CEU_INFO_MEM] = 1'b1;
    case (op.opcode)
      `CEU_OP_LD: info[`CEU_INFO_SRC_RD] = 3'b001;
      `CEU_OP_ST: info[`CEU_INFO_SRC_RD] = 3'b011;
      default: info[`CEU_INFO_SRC_RD] = 3'b111;
    endcase
    info[`CEU_INFO_SRC_PAIR] = (op.opcode == `CEU_OP_ST && op.size == `CEU_SIZE_B64) ? 3'b010 : 3'b000;
    info[`CEU_INFO_DST_WR] = op.writes_register();
    info[`CEU_INFO_DST_PAIR] = op.pair();
    word[`CEU_ISS_INSTR] = instr;
    word[`CEU_ISS_PC] = op.pc;
    word[`CEU_ISS_INFO] = info;
    word[`CEU_ISS_SLOT] = 4'(op.slot);
    word[`CEU_ISS_CTX] = 2'(op.ctx);
    word[`CEU_ISS_EXEC] = op.exec;
    word[`CEU_ISS_SB_ID] = 3'(op.sb_id);
    word[`CEU_ISS_SEQ] = 8'(op.seq);
    word[`CEU_ISS_MODE] = `CEU_MODE_SCC;
    word[`CEU_ISS_SRC0_PA] = phys_of(op.slot, src0);
    word[`CEU_ISS_SRC1_PA] = phys_of(op.slot, src1);
    word[`CEU_ISS_SRC2_PA] = phys_of(op.slot, src2);
    word[`CEU_ISS_DST_PA] = op.dst_pa;
    word[`CEU_ISS_SRC1_PB] = phys_of(op.slot, src1 + 8'd1);
    word[`CEU_ISS_DST_PB] = op.dst_pb;
    return word;
  endfunction

  // Latches of disabled channels and unused latches carry junk
  function automatic logic [Lsrc*VecW-1:0] src_word(lsu_op op);
    logic [Lsrc*VecW-1:0] word;
    for (int i = 0; i < Lsrc * VecW / 32; i++) word[32*i+:32] = $urandom();
    for (int c = 0; c < Channels; c++) begin
      if (!op.exec[c]) continue;
      word[`CEU_LSRC_SRC0_LO*VecW+32*c+:32] = op.src0[c];
      word[`CEU_LSRC_SRC1_LO*VecW+32*c+:32] = op.src1[c];
      word[`CEU_LSRC_SRC1_HI*VecW+32*c+:32] = op.src1_hi[c];
      word[`CEU_LSRC_SRC2_LO*VecW+32*c+:32] = op.src2[c];
    end
    return word;
  endfunction

  // Give an operation its slot identity and queue it for the collector
  function automatic void queue_op(lsu_op op);
    op.seq = slot_seq[op.slot];
    slot_seq[op.slot] = (slot_seq[op.slot] + 1) % 256;
    op.pc = 32'h0000_1000 + 32'(op.slot) * 32'h0001_0000 + 32'(pc_next[op.slot]) * 16;
    pc_next[op.slot]++;
    op.dst_pa = phys_of(op.slot, op.dst);
    op.dst_pb = phys_of(op.slot, op.dst + 8'd1);
    op.sb_id = -1;
    slot_queue[op.slot].push_back(op);
  endfunction

  // The warp's previous instruction has latched its sources, and it has a
  // free scoreboard entry
  function automatic bit slot_can_present(int slot);
    if (slot_queue[slot].size() == 0) return 0;
    if (last_op[slot] != null && !last_op[slot].src_done) return 0;
    if (&sb_busy[slot]) return 0;
    return ctx_enabled(slot_queue[slot][0].ctx);
  endfunction

  function automatic void pick_presenting(bit no_gap);
    int candidates[$];
    lsu_op op;
    if (presenting != null) return;
    if (!no_gap && $urandom_range(99) < in_gap_odds) return;
    for (int s = 0; s < Slots; s++) if (slot_can_present(s)) candidates.push_back(s);
    if (candidates.size() == 0) return;
    op = slot_queue[candidates[$urandom_range(candidates.size() - 1)]].pop_front();
    for (int id = 0; id < SbIds; id++) begin
      if (!sb_busy[op.slot][id]) begin
        op.sb_id = id;
        break;
      end
    end
    sb_busy[op.slot][op.sb_id] = 1;
    op.presented = 1;
    ops[op.key()] = op;
    last_op[op.slot] = op;
    presenting = op;
    in_bus <= iss_word(op);
    in_src <= src_word(op);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference memory for random traffic
  // ---------------------------------------------------------------------------
  logic [7:0] ref_glb[logic [31:0]];
  int counter_adds;
  logic [31:0] counter_base;
  int counter_taken[logic [31:0]];

  // Channels of one counter add found consecutive values, and no value was
  // found twice by any slot
  function automatic void take_counter(lsu_op op);
    logic [31:0] expect_next;
    bit first = 1;
    for (int c = 0; c < Channels; c++) begin
      if (!op.exec[c]) continue;
      if (!first && op.counter_values[c] != expect_next)
        fail($sformatf("%s: counter channel %0d found %h after %h", op.name(), c, op.counter_values[c], expect_next - 1));
      if (counter_taken.exists(op.counter_values[c]))
        fail($sformatf("%s: counter value %h found twice", op.name(), op.counter_values[c]));
      counter_taken[op.counter_values[c]] = 1;
      expect_next = op.counter_values[c] + 1;
      first = 0;
    end
    pass();
  endfunction
  logic [7:0] ref_slm[int];
  bit random_mode;

  function automatic logic [7:0] ref_read(bit space, int ctx, logic [31:0] addr, output bit known);
    known = 1;
    if (!space) return ref_glb.exists(addr) ? ref_glb[addr] : pattern_byte(addr);
    begin
      int abs_addr = ctx * SlmWindow + int'(addr[15:0]);
      if (!ref_slm.exists(abs_addr)) begin
        known = 0;
        return 8'h00;
      end
      return ref_slm[abs_addr];
    end
  endfunction

  function automatic void ref_write(bit space, int ctx, logic [31:0] addr, logic [7:0] value);
    if (!space) ref_glb[addr] = value;
    else ref_slm[ctx*SlmWindow+int'(addr[15:0])] = value;
  endfunction

  function automatic logic [31:0] atom_apply(logic [3:0] func, logic [31:0] old, logic [31:0] a,
                                             logic [31:0] b);
    logic [63:0] fp;
    case (func)
      `CEU_ATOM_ADD: return old + a;
      `CEU_ATOM_MIN: return ($signed(old) < $signed(a)) ? old : a;
      `CEU_ATOM_MAX: return ($signed(old) > $signed(a)) ? old : a;
      `CEU_ATOM_MINU: return (old < a) ? old : a;
      `CEU_ATOM_MAXU: return (old > a) ? old : a;
      `CEU_ATOM_AND: return old & a;
      `CEU_ATOM_OR: return old | a;
      `CEU_ATOM_XOR: return old ^ a;
      `CEU_ATOM_XCHG: return a;
      `CEU_ATOM_CAS: return (old == a) ? b : old;
      `CEU_ATOM_FADD: begin
        fp = ceu_fp::add(CEU_FMT_S, {32'd0, old}, {32'd0, a});
        return fp[31:0];
      end
      `CEU_ATOM_FMIN: begin
        fp = ceu_fp::min_max(CEU_FMT_S, {32'd0, old}, {32'd0, a}, 1'b0);
        return fp[31:0];
      end
      default: begin
        fp = ceu_fp::min_max(CEU_FMT_S, {32'd0, old}, {32'd0, a}, 1'b1);
        return fp[31:0];
      end
    endcase
  endfunction

  // Apply an accepted instruction in program order and note what its
  // channels must return
  function automatic void ref_apply(lsu_op op);
    op.want_known = '0;
    if (op.counter) begin
      counter_adds += $countones(op.exec);
      return;
    end
    for (int c = 0; c < Channels; c++) begin
      logic [31:0] addr = op.addr(c);
      logic [63:0] value = '0;
      bit known = 1;
      bit byte_known;
      if (!op.exec[c]) continue;
      if (op.opcode == `CEU_OP_ST) begin
        logic [63:0] data = {op.src1_hi[c], op.src1[c]};
        for (int b = 0; b < op.bytes(); b++) ref_write(op.space, op.ctx, addr + b, data[8*b+:8]);
        continue;
      end
      for (int b = 0; b < op.bytes(); b++) begin
        value[8*b+:8] = ref_read(op.space, op.ctx, addr + b, byte_known);
        known &= byte_known;
      end
      if (op.opcode == `CEU_OP_ATOM) begin
        logic [31:0] result = atom_apply(op.func, value[31:0], op.src1[c], op.src2[c]);
        for (int b = 0; b < 4; b++) begin
          if (known) ref_write(op.space, op.ctx, addr + b, result[8*b+:8]);
          else if (op.space) ref_slm.delete(op.ctx * SlmWindow + int'(addr[15:0]) + b);
        end
      end
      case (op.size)
        `CEU_SIZE_S8: value = {{56{value[7]}}, value[7:0]};
        `CEU_SIZE_S16: value = {{48{value[15]}}, value[15:0]};
        default: ;
      endcase
      op.want_lo[c] = value[31:0];
      op.want_hi[c] = value[63:32];
      op.want_known[c] = known;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Drive, wait for the edge, then take every transfer made at it
  // ---------------------------------------------------------------------------
  axi_master_t axi_in;

  task automatic step_cycle();
    if (!in_reset) begin
      pick_presenting(first_after_reset);
      first_after_reset = 0;
    end
    in_valid <= (presenting != null);
    rf_wr_ready <= ($urandom_range(99) < rf_ready_odds);
    for (int c = 0; c < Ctxs; c++) ctx_state[2*c+:2] <= ctx_q[c];
    m_axi_mem_awready <= mem.awready;
    m_axi_mem_wready <= mem.wready;
    m_axi_mem_arready <= mem.arready;
    m_axi_mem_bvalid <= mem.bvalid;
    m_axi_mem_bid <= mem.bid;
    m_axi_mem_bresp <= mem.bresp;
    m_axi_mem_rvalid <= mem.rvalid;
    m_axi_mem_rid <= mem.rid;
    m_axi_mem_rdata <= mem.rdata;
    m_axi_mem_rresp <= mem.rresp;
    m_axi_mem_rlast <= mem.rlast;
    @(posedge clk);
    cycle++;
    inval_req <= '0;
    slm_zero_req <= '0;
    if (!rst_n) begin
      mem.reset();
      mem.cycle = cycle;
      return;
    end
    observe();
  endtask

  task automatic observe();
    axi_in.awvalid = m_axi_mem_awvalid;
    axi_in.awid = m_axi_mem_awid;
    axi_in.awaddr = m_axi_mem_awaddr;
    axi_in.awlen = m_axi_mem_awlen;
    axi_in.awsize = m_axi_mem_awsize;
    axi_in.awlock = m_axi_mem_awlock;
    axi_in.awuser = m_axi_mem_awuser;
    axi_in.wvalid = m_axi_mem_wvalid;
    axi_in.wdata = m_axi_mem_wdata;
    axi_in.wstrb = m_axi_mem_wstrb;
    axi_in.wlast = m_axi_mem_wlast;
    axi_in.bready = m_axi_mem_bready;
    axi_in.arvalid = m_axi_mem_arvalid;
    axi_in.arid = m_axi_mem_arid;
    axi_in.araddr = m_axi_mem_araddr;
    axi_in.arlen = m_axi_mem_arlen;
    axi_in.arsize = m_axi_mem_arsize;
    axi_in.arlock = m_axi_mem_arlock;
    axi_in.aruser = m_axi_mem_aruser;
    axi_in.rready = m_axi_mem_rready;
    if ((m_axi_mem_rvalid && m_axi_mem_rready) || (m_axi_mem_bvalid && m_axi_mem_bready) ||
        (m_axi_mem_arvalid && m_axi_mem_arready) || (m_axi_mem_awvalid && m_axi_mem_awready))
      last_progress = cycle;
    mem.tick(axi_in);

    // Instruction taken
    if (in_valid && in_ready) begin
      presenting.accepted = 1;
      presenting.accept_cycle = cycle;
      if (random_mode) ref_apply(presenting);
      presenting = null;
      last_progress = cycle;
    end

    if (src_done_valid) take_src_done(int'(src_done_slot));
    if (mem_inc_valid) begin
      mem_count[mem_inc_slot]++;
      mem_incs++;
    end
    if (mem_dec_valid) begin
      if (mem_count[mem_dec_slot] == 0) fail($sformatf("mem_dec for slot %0d with no memory operation counted", mem_dec_slot));
      else mem_count[mem_dec_slot]--;
      mem_decs++;
    end
    if (rf_wr_valid && rf_wr_ready) take_rf_write();
    if (agu_rel_valid) take_release(int'(agu_rel_slot), int'(agu_rel_id), "agu");
    if (wb_rel_valid) take_release(int'(wb_rel_slot), int'(wb_rel_id), "writeback");
    if (agu_fault_valid) take_fault(agu_fault_report, "agu");
    if (fault_valid) take_fault(fault_report, "lsu");
    if (agu_ret_valid) take_retire(agu_ret_bus, 1);
    if (wb_ret_valid) take_retire(wb_ret_bus, 0);
    track_drain();
  endtask

  function automatic void take_src_done(int slot);
    lsu_op oldest;
    foreach (ops[k]) begin
      if (ops[k].slot != slot || !ops[k].accepted || ops[k].src_done) continue;
      if (oldest == null || ops[k].accept_cycle < oldest.accept_cycle) oldest = ops[k];
    end
    if (oldest == null) begin
      fail($sformatf("src_done for slot %0d with no instruction waiting for it", slot));
      return;
    end
    oldest.src_done = 1;
    pass();
  endfunction

  function automatic lsu_op op_of_register(logic [10:0] pa, output bit high);
    high = 0;
    foreach (ops[k]) begin
      lsu_op op = ops[k];
      if (!op.accepted || op.retired || !op.writes_register()) continue;
      if (op.dst_pa == pa) return op;
      if (op.pair() && op.dst_pb == pa) begin
        high = 1;
        return op;
      end
    end
    return null;
  endfunction

  function automatic void take_rf_write();
    bit high;
    logic [10:0] pa = {rf_wr_bank, rf_wr_row};
    lsu_op op = op_of_register(pa, high);
    logic [15:0] already;
    if (op == null) begin
      fail($sformatf("register write to bank %0d row %0d, which no instruction in flight writes", rf_wr_bank, rf_wr_row));
      return;
    end
    if ((rf_wr_mask & ~op.exec) != 0)
      fail($sformatf("%s: register write mask %h outside execution mask %h", op.name(), rf_wr_mask, op.exec));
    already = high ? op.written_hi : op.written_lo;
    if ((rf_wr_mask & already) != 0)
      fail($sformatf("%s: channels %h written twice", op.name(), rf_wr_mask & already));
    for (int c = 0; c < Channels; c++) begin
      logic [31:0] want;
      if (!rf_wr_mask[c]) continue;
      rf[rf_wr_bank][rf_wr_row][32*c+:32] = rf_wr_data[32*c+:32];
      if (op.counter) op.counter_values[c] = rf_wr_data[32*c+:32];
      if (!op.want_known[c]) continue;
      want = high ? op.want_hi[c] : op.want_lo[c];
      if (rf_wr_data[32*c+:32] !== want)
        fail($sformatf("%s: channel %0d%s wrote %h, expected %h", op.name(), c, high ? " (high)" : "", rf_wr_data[32*c+:32], want));
      else pass();
    end
    if (high) op.written_hi |= rf_wr_mask;
    else op.written_lo |= rf_wr_mask;
    last_progress = cycle;
  endfunction

  function automatic void take_release(int slot, int id, string path);
    foreach (ops[k]) begin
      lsu_op op = ops[k];
      if (op.slot != slot || op.sb_id != id || !op.accepted || op.released) continue;
      op.released = 1;
      pass();
      return;
    end
    fail($sformatf("%s release of slot %0d entry %0d, which no instruction holds", path, slot, id));
  endfunction

  function automatic void take_fault(logic [FrepW-1:0] report, string path);
    int ctx = int'(report[`CEU_FREP_CTX]);
    fault_reports++;
    note($sformatf("%s fault: code %0d, context %0d, slot %0d, address %h", path, report[`CEU_FREP_CODE], ctx,
                   report[`CEU_FREP_SLOT], report[`CEU_FREP_ADDR]));
    if (report[`CEU_FREP_CODE] == `CEU_FAULT_KILL)
      fail("a fault report carries the kill code, which only completes pieces");
    if (first_fault[ctx] < 0) begin
      first_fault[ctx] = int'(report[`CEU_FREP_CODE]);
      first_fault_addr[ctx] = report[`CEU_FREP_ADDR];
      first_fault_agu[ctx] = (path == "agu");
    end
    if (ctx_q[ctx] == `CEU_CTX_ENABLED) ctx_q[ctx] = `CEU_CTX_DRAINING;
  endfunction

  function automatic void take_retire(logic [RetW-1:0] bus, bit from_agu);
    int key = int'(bus[`CEU_RET_SLOT]) * 256 + int'(bus[`CEU_RET_SEQ]);
    lsu_op op;
    logic [15:0] wmask = bus[`CEU_RET_WMASK];
    bit part = bus[`CEU_RET_PART];
    logic [VecW-1:0] data_lo;
    logic [VecW-1:0] data_hi;
    if (!ops.exists(key) || !ops[key].accepted || ops[key].retired) begin
      fail($sformatf("%s retire of slot %0d seq %0d, which is not in flight", from_agu ? "agu" : "writeback",
                     bus[`CEU_RET_SLOT], bus[`CEU_RET_SEQ]));
      return;
    end
    op = ops[key];
    last_progress = cycle;
    if (from_agu && (part || !bus[`CEU_RET_FAULT]))
      fail($sformatf("%s: agu retire without the fault bit, or as a part", op.name()));

    // Pieces
    if ((wmask & ~op.exec) != 0) fail($sformatf("%s: retire write mask %h outside %h", op.name(), wmask, op.exec));
    if (!op.pair() && (wmask & op.reported) != 0) fail($sformatf("%s: channels %h reported twice", op.name(), wmask & op.reported));
    data_lo = bus[`CEU_RET_DATA];
    data_hi = bus[`CEU_RET_DATA_HI];
    for (int c = 0; c < Channels; c++) begin
      if (!wmask[c] || !op.want_known[c]) continue;

      // A pair's halves may be reported apart, so only its final event is compared
      if (op.pair() && part) continue;
      if (data_lo[32*c+:32] !== op.want_lo[c])
        fail($sformatf("%s: retire data channel %0d is %h, expected %h", op.name(), c, data_lo[32*c+:32], op.want_lo[c]));
      else if (op.pair() && data_hi[32*c+:32] !== op.want_hi[c])
        fail($sformatf("%s: retire high data channel %0d is %h, expected %h", op.name(), c, data_hi[32*c+:32], op.want_hi[c]));
      else pass();
    end
    op.reported |= wmask;
    if (part) return;

    // Retirement
    op.retired = 1;
    op.retire_cycle = cycle;
    op.faulted = bus[`CEU_RET_FAULT];
    op.code = bus[`CEU_RET_CODE];
    sb_busy[op.slot][op.sb_id] = 0;
    if (bus[`CEU_RET_CTX] != 2'(op.ctx) || bus[`CEU_RET_PC] != op.pc || bus[`CEU_RET_OP] != op.opcode ||
        bus[`CEU_RET_EXEC] != op.exec)
      fail($sformatf("%s: retire fields ctx %0d pc %h op %h exec %h differ from the instruction", op.name(),
                     bus[`CEU_RET_CTX], bus[`CEU_RET_PC], bus[`CEU_RET_OP], bus[`CEU_RET_EXEC]));
    else pass();
    if (op.faulted) begin
      if (!op.allow_dropped) fail($sformatf("%s: retired with fault code %0d", op.name(), op.code));
      return;
    end
    if (op.counter) take_counter(op);
    if (op.writes_register()) begin
      if (op.written_lo != op.exec || (op.pair() && op.written_hi != op.exec))
        fail($sformatf("%s: retired with channels %h (high %h) written of %h", op.name(), op.written_lo, op.written_hi, op.exec));
      else if (op.reported != op.exec)
        fail($sformatf("%s: retire events report channels %h of %h", op.name(), op.reported, op.exec));
      else if (bus[`CEU_RET_DST] != op.dst || !bus[`CEU_RET_DST_WR] || bus[`CEU_RET_DST_PAIR] != op.pair())
        fail($sformatf("%s: retire destination fields are wrong", op.name()));
      else pass();
      if (!op.released) fail($sformatf("%s: retired before its scoreboard release", op.name()));
    end else begin
      if (op.reported != 0 || bus[`CEU_RET_DST_WR]) fail($sformatf("%s: store retired with a register write", op.name()));
      else pass();
    end
  endfunction

  // Halt a draining context once the unit holds nothing of it, as the
  // control block does
  function automatic void track_drain();
    for (int c = 0; c < Ctxs; c++) begin
      bit live = 0;
      if (ctx_q[c] != `CEU_CTX_DRAINING) continue;
      if (presenting != null && presenting.ctx == c) live = 1;
      foreach (ops[k]) if (ops[k].ctx == c && ops[k].accepted && !ops[k].retired) live = 1;
      if (!live && !lsu_ctx_busy[c]) begin
        ctx_q[c] = `CEU_CTX_HALTED;
        kill_done_cycle[c] = cycle;
        note($sformatf("context %0d halted", c));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reset and bookkeeping
  // ---------------------------------------------------------------------------
  function automatic void clear_tracking();
    ops.delete();
    presenting = null;
    for (int s = 0; s < Slots; s++) begin
      slot_queue[s].delete();
      last_op[s] = null;
      sb_busy[s] = '0;
      mem_count[s] = 0;
    end
    for (int c = 0; c < Ctxs; c++) begin
      kill_done_cycle[c] = -1;
      first_fault[c] = -1;
    end
  endfunction

  task automatic apply_reset(int cycles);
    in_reset = 1;
    rst_n <= 1'b0;
    presenting = null;
    repeat (cycles) step_cycle();
    clear_tracking();
    mem.reset();
    rst_n <= 1'b1;

    // Wait out the unit's own reset register, which keeps its logic in reset
    // for the first cycle with rst_n high, as the rest of the core is
    step_cycle();
    in_reset = 0;
  endtask

  function automatic bit work_pending();
    if (presenting != null) return 1;
    for (int s = 0; s < Slots; s++) if (slot_queue[s].size() != 0) return 1;
    foreach (ops[k]) if (ops[k].accepted && !ops[k].retired) return 1;
    return mem.outstanding();
  endfunction

  function automatic bit quiet();
    return !work_pending() && lsu_ctx_busy == '0;
  endfunction

  // Every instruction taken has latched its sources, retired once and
  // balanced its memory counter
  function automatic void check_balance();
    foreach (ops[k]) begin
      lsu_op op = ops[k];
      if (!op.accepted) continue;
      if (!op.src_done) fail($sformatf("%s: no src_done", op.name()));
      if (!op.retired) fail($sformatf("%s: never retired", op.name()));
      if (op.writes_register() && op.retired && !op.released) fail($sformatf("%s: never released", op.name()));
    end
    for (int s = 0; s < Slots; s++)
      if (mem_count[s] != 0) fail($sformatf("slot %0d memory counter ends at %0d", s, mem_count[s]));
    pass();
  endfunction

  function automatic void configure(int retry_limit);
    for (int c = 0; c < Ctxs; c++) begin
      cfg_slm_base[17*c+:17] <= 17'(c * SlmWindow);
      cfg_slm_limit[17*c+:17] <= 17'((c + 1) * SlmWindow);
      ctx_q[c] = `CEU_CTX_DISABLED;
    end
    cfg_retry_limit <= 8'(retry_limit);
  endfunction

  // Zero the windows and invalidate, then enable, as the control block does
  task automatic enable_contexts(logic [Ctxs-1:0] which);
    int waited = 0;
    slm_zero_req <= which;
    inval_req <= which;
    step_cycle();
    step_cycle();
    while ((slm_zero_busy & which) != 0 || (lsu_inval_busy & which) != 0) begin
      step_cycle();
      if (++waited > StallLimit) begin
        fail("SLM zeroing or invalidation never finished");
        abort_run = 1;
        return;
      end
    end
    for (int c = 0; c < Ctxs; c++) if (which[c]) ctx_q[c] = `CEU_CTX_ENABLED;
  endtask

  `include "tb_ceu_lsu_case.svh"
  `include "tb_ceu_lsu_random.svh"
  `include "tb_ceu_lsu_directed.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin
    string case_path;
    string variant;
    int seed;
    seed = 1;
    in_valid = 1'b0;
    in_bus = '0;
    in_src = '0;
    inval_req = '0;
    slm_zero_req = '0;
    rf_wr_ready = 1'b0;
    ctx_state = '0;
    cfg_slm_base = '0;
    cfg_slm_limit = '0;
    cfg_retry_limit = 8'd1;
    void'($value$plusargs("SEED=%d", seed));
    $display("tb_ceu_lsu: L1 of %0d sets, %0d miss entries, %0d write table entries", L1Sets,
             L1MissEntries, L1WriteEntries);
    void'($urandom(seed));
    clear_tracking();
    if ($value$plusargs("CASE=%s", case_path)) begin
      run_case(case_path);
    end else if ($value$plusargs("RANDOM=%s", variant)) begin
      run_random(variant);
    end else if ($value$plusargs("DIRECTED=%s", variant)) begin
      run_directed(variant);
    end else begin
      fail("give +CASE=FILE, +RANDOM=a|b or +DIRECTED=replace|drain-slm");
    end
    $display("tb_ceu_lsu: %0d passed, %0d failed", checks, errors);
    $finish;
  end

endmodule
