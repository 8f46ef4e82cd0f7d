// Address unit and coalescer testbench

`include "ceu_defs.vh"

module tb;

  localparam int Channels = `CEU_CHANNELS;
  localparam int Ctxs = `CEU_CONTEXTS;
  localparam int Entries = `CEU_ITAB_ENTRIES;
  localparam int MixedCount = 3000;
  localparam int DrainAt = 2000;
  localparam int ResetCount = 400;
  localparam int StreamCount = 2000;
  localparam real StreamTarget = 0.375;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Units under test, the address unit feeding the coalescer
  // ---------------------------------------------------------------------------
  logic in_valid;
  logic in_ready;
  logic [`CEU_ISS_W-1:0] in_bus;
  logic [`CEU_LSRC_N*`CEU_VEC_W-1:0] in_src;
  logic [Ctxs*17-1:0] cfg_slm_base;
  logic [Ctxs*17-1:0] cfg_slm_limit;
  logic itab_free;
  logic [`CEU_ITAB_W-1:0] itab_free_id;
  logic itab_alloc_valid;
  logic [`CEU_ITAB_W-1:0] itab_alloc_id;
  logic [`CEU_ISS_W-1:0] itab_alloc_bus;
  logic mem_inc_valid;
  logic [`CEU_SLOT_W-1:0] mem_inc_slot;
  logic glb_valid;
  logic glb_ready;
  logic [`CEU_LI_W-1:0] glb_bus;
  logic slm_valid;
  logic slm_ready;
  logic [`CEU_LI_W-1:0] slm_bus;
  logic glb_leave;
  logic src_done_valid;
  logic [`CEU_SLOT_W-1:0] src_done_slot;
  logic fault_valid;
  logic [`CEU_FREP_W-1:0] fault_report;
  logic ret_valid;
  logic [`CEU_RET_W-1:0] ret_bus;
  logic rel_valid;
  logic [`CEU_SLOT_W-1:0] rel_slot;
  logic [`CEU_SB_ID_W-1:0] rel_id;
  logic [Ctxs*2-1:0] ctx_state;
  logic req_valid;
  logic req_ready;
  logic [`CEU_LR_W-1:0] req_bus;
  logic drop_valid;
  logic drop_ready;
  logic [`CEU_LP_W-1:0] drop_bus;

  ceu_lsu_agu u_agu (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .in_ready        (in_ready),
      .in_bus          (in_bus),
      .in_src          (in_src),
      .cfg_slm_base    (cfg_slm_base),
      .cfg_slm_limit   (cfg_slm_limit),
      .itab_free       (itab_free),
      .itab_free_id    (itab_free_id),
      .itab_alloc_valid(itab_alloc_valid),
      .itab_alloc_id   (itab_alloc_id),
      .itab_alloc_bus  (itab_alloc_bus),
      .mem_inc_valid   (mem_inc_valid),
      .mem_inc_slot    (mem_inc_slot),
      .glb_valid       (glb_valid),
      .glb_ready       (glb_ready),
      .glb_bus         (glb_bus),
      .glb_leave       (glb_leave),
      .slm_valid       (slm_valid),
      .slm_ready       (slm_ready),
      .slm_bus         (slm_bus),
      .slm_leave       (),
      .src_done_valid  (src_done_valid),
      .src_done_slot   (src_done_slot),
      .fault_valid     (fault_valid),
      .fault_report    (fault_report),
      .ret_valid       (ret_valid),
      .ret_bus         (ret_bus),
      .rel_valid       (rel_valid),
      .rel_slot        (rel_slot),
      .rel_id          (rel_id)
  );

  ceu_lsu_coal u_coal (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (glb_valid),
      .in_ready  (glb_ready),
      .in_bus    (glb_bus),
      .ctx_state (ctx_state),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req_bus   (req_bus),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_bus  (drop_bus)
  );

  // ---------------------------------------------------------------------------
  // Instructions and their expected outcome, from the instruction set rules
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [`CEU_ISS_W-1:0] iss;
    logic [`CEU_LSRC_N*`CEU_VEC_W-1:0] src;
    bit fault;
    logic [7:0] code;
    logic [31:0] fault_addr;
    logic [`CEU_LI_W-1:0] li;
  } instr_t;

  typedef struct {
    logic [`CEU_LR_W-1:0] req;
    logic [Channels-1:0]  mask;
  } line_t;

  instr_t stimulus[$];
  instr_t expected[$];
  logic [`CEU_ITAB_W-1:0] allocated[$];
  line_t lines[Entries][$];
  bit in_flight[Entries];
  logic [1:0] entry_ctx[Entries];
  bit drain_toggle;
  int unsigned pool[$];

  int errors;
  int checked;
  int faults_seen;
  int passes_seen;
  int glb_left;
  int glb_leaves;
  logic [`CEU_LI_W-1:0] glb_queued[$];
  logic [`CEU_LI_W-1:0] slm_queued[$];
  int requests_seen;
  int drops_seen;
  int src_done_seen;
  int allocs_seen;
  int backpressure;
  bit stream_mode;
  longint cycle;

  function automatic int size_bytes(logic [2:0] size);
    case (size)
      `CEU_SIZE_U8, `CEU_SIZE_S8: return 1;
      `CEU_SIZE_U16, `CEU_SIZE_S16: return 2;
      `CEU_SIZE_B32: return 4;
      default: return 8;
    endcase
  endfunction

  function automatic logic [31:0] lane(logic [`CEU_LSRC_N*`CEU_VEC_W-1:0] src, int latch, int c);
    return src[`CEU_VEC_W*latch+32*c+:32];
  endfunction

  // Work out the address check and the word handed on
  function automatic void predict(ref instr_t t);
    logic [127:0] instr;
    logic [15:0] exec;
    logic [1:0] ctx;
    longint base;
    longint limit;
    longint addr;
    int bytes;
    int mis_first;
    int out_first;
    logic [`CEU_VEC_W-1:0] addrs;
    logic [`CEU_VEC_W-1:0] data0;
    logic [`CEU_VEC_W-1:0] data1;
    instr = t.iss[`CEU_ISS_INSTR];
    exec = t.iss[`CEU_ISS_EXEC];
    ctx = t.iss[`CEU_ISS_CTX];
    base = cfg_slm_base[17*ctx+:17];
    limit = cfg_slm_limit[17*ctx+:17];
    bytes = size_bytes(instr[`CEU_I_SIZE]);
    mis_first = -1;
    out_first = -1;
    for (int c = Channels - 1; c >= 0; c--) begin
      addr = 64'(32'(lane(t.src, `CEU_LSRC_SRC0_LO, c) + instr[`CEU_I_IMM]));
      addrs[32*c+:32] = instr[`CEU_I_SPACE] ? 32'(base + addr) : 32'(addr);
      data0[32*c+:32] = lane(t.src, `CEU_LSRC_SRC1_LO, c);
      data1[32*c+:32] = (instr[`CEU_I_OP] == `CEU_OP_ATOM) ? lane(t.src, `CEU_LSRC_SRC2_LO, c) :
          lane(t.src, `CEU_LSRC_SRC1_HI, c);
      if (exec[c]) begin
        if (addr % bytes != 0) mis_first = c;
        if (instr[`CEU_I_SPACE] && (base >= limit || addr + bytes > limit - base)) out_first = c;
      end
    end
    t.fault = (mis_first >= 0) || (out_first >= 0);
    t.code = (mis_first >= 0) ? `CEU_FAULT_MISALIGNED : `CEU_FAULT_SLM_BOUNDS;
    t.fault_addr = lane(t.src, `CEU_LSRC_SRC0_LO, (mis_first >= 0) ? mis_first : out_first) +
        instr[`CEU_I_IMM];
    t.li = '0;
    t.li[`CEU_LI_CTX] = ctx;
    t.li[`CEU_LI_SLOT] = t.iss[`CEU_ISS_SLOT];
    t.li[`CEU_LI_OP] = (instr[`CEU_I_OP] == `CEU_OP_ST) ? `CEU_MOP_ST :
        (instr[`CEU_I_OP] == `CEU_OP_ATOM) ? `CEU_MOP_ATOM : `CEU_MOP_LD;
    t.li[`CEU_LI_SIZE] = instr[`CEU_I_SIZE];
    t.li[`CEU_LI_FUNC] = instr[`CEU_I_FUNC];
    t.li[`CEU_LI_SPACE] = instr[`CEU_I_SPACE];
    t.li[`CEU_LI_EXEC] = exec;
    t.li[`CEU_LI_ADDR] = addrs;
    t.li[`CEU_LI_DATA0] = data0;
    t.li[`CEU_LI_DATA1] = data1;
  endfunction

  // Split a global instruction into its line requests
  function automatic void split(logic [`CEU_LI_W-1:0] li, logic [`CEU_ITAB_W-1:0] itab);
    logic [15:0] left;
    logic [`CEU_VEC_W-1:0] addrs;
    logic [`CEU_VEC_W-1:0] data0;
    logic [`CEU_VEC_W-1:0] data1;
    int bytes;
    addrs = li[`CEU_LI_ADDR];
    data0 = li[`CEU_LI_DATA0];
    data1 = li[`CEU_LI_DATA1];
    bytes = size_bytes(li[`CEU_LI_SIZE]);
    left  = li[`CEU_LI_EXEC];
    lines[itab].delete();
    while (left != 0) begin
      int lead;
      line_t l;
      logic [25:0] line;
      logic [63:0] strb;
      logic [511:0] data;
      logic [95:0] offs;
      lead = 0;
      while (!left[lead]) lead++;
      line   = addrs[32*lead+6+:26];
      l.mask = '0;
      strb   = '0;
      data   = '0;
      offs   = '0;
      for (int c = 0; c < Channels; c++) begin
        if (left[c] && addrs[32*c+6+:26] == line) begin
          logic [ 5:0] o;
          logic [63:0] value;
          o = addrs[32*c+:6];
          value = {data1[32*c+:32], data0[32*c+:32]};
          l.mask[c] = 1'b1;
          offs[6*c+:6] = o;
          for (int b = 0; b < bytes; b++) begin
            strb[o+b] = 1'b1;
            data[8*(o+b)+:8] = value[8*b+:8];
          end
        end
      end
      left = left & ~l.mask;
      l.req = '0;
      l.req[`CEU_LR_KIND] = li[`CEU_LI_OP];
      l.req[`CEU_LR_CTX] = li[`CEU_LI_CTX];
      l.req[`CEU_LR_SLOT] = li[`CEU_LI_SLOT];
      l.req[`CEU_LR_ITAB] = itab;
      l.req[`CEU_LR_LINE] = line;
      l.req[`CEU_LR_MASK] = l.mask;
      l.req[`CEU_LR_OFFS] = offs;
      l.req[`CEU_LR_SIZE] = li[`CEU_LI_SIZE];
      l.req[`CEU_LR_FUNC] = li[`CEU_LI_FUNC];
      l.req[`CEU_LR_FULL] = (li[`CEU_LI_OP] == `CEU_MOP_LD) && (strb == '1);
      l.req[`CEU_LR_LAST] = (left == 0);
      if (li[`CEU_LI_OP] == `CEU_MOP_ST) begin
        l.req[`CEU_LR_STRB]  = strb;
        l.req[`CEU_LR_DATA0] = data;
      end else if (li[`CEU_LI_OP] == `CEU_MOP_ATOM) begin
        l.req[`CEU_LR_DATA0] = data0;
        l.req[`CEU_LR_DATA1] = data1;
      end
      lines[itab].push_back(l);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned serial;

  function automatic instr_t make(bit stream);
    instr_t t;
    logic [127:0] instr;
    logic [`CEU_INFO_W-1:0] info;
    logic [15:0] exec;
    logic [1:0] ctx;
    int bytes;
    int pattern;
    logic [31:0] start;
    logic [31:0] imm;
    logic [7:0] op;
    logic [2:0] size;
    bit slm;
    longint window;
    t.src = '0;
    instr = '0;
    info  = '0;
    if (stream) begin
      op = `CEU_OP_LD;
      size = `CEU_SIZE_B32;
      slm = 1'b0;
      exec = 16'hFFFF;
      ctx = 2'(serial % Ctxs);
      pattern = 0;
    end else begin
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3: op = `CEU_OP_LD;
        4, 5, 6, 7: op = `CEU_OP_ST;
        default: op = `CEU_OP_ATOM;
      endcase
      size = (op == `CEU_OP_ATOM) ? `CEU_SIZE_B32 : 3'($urandom_range(0, 5));
      slm  = ($urandom_range(0, 3) == 0);
      ctx  = 2'($urandom_range(0, Ctxs - 1));
      case ($urandom_range(
          0, 3
      ))
        0: exec = 16'hFFFF;
        1: exec = 16'(1 << $urandom_range(0, 15));
        default: exec = 16'($urandom());
      endcase
      if (exec == 0) exec = 16'h8000;
      pattern = $urandom_range(0, 4);
    end
    bytes  = size_bytes(size);
    window = longint'(cfg_slm_limit[17*ctx+:17]) - longint'(cfg_slm_base[17*ctx+:17]);
    if (window < 64) window = 64;
    start = slm ? 32'($urandom_range(0, int'(window) - 1)) : $urandom();
    start = start & ~32'(bytes - 1);
    imm = stream ? 32'h0 : (($urandom_range(0, 1) == 0) ? 32'($urandom_range(0, 255)) : $urandom());
    if (stream) start = 32'h1000_0000 + 64 * serial;
    for (int c = 0; c < Channels; c++) begin
      logic [31:0] addr;
      case (pattern)
        0: addr = (start & ~32'h3F) + c * bytes;
        1: addr = start + 32'(bytes * $urandom_range(0, 63));
        2: addr = start;
        3: addr = start + 32'(bytes * ((c * 5) % 16));
        default: addr = slm ? 32'($urandom_range(0, int'(window) - 1)) : $urandom();
      endcase
      addr = addr & ~32'(bytes - 1);
      if (!stream && $urandom_range(0, 199) == 0) addr = addr + 1;
      if (slm && !stream && $urandom_range(0, 149) == 0) addr = addr + 32'(window);
      t.src[`CEU_VEC_W*`CEU_LSRC_SRC0_LO+32*c+:32] = addr - imm;
      t.src[`CEU_VEC_W*`CEU_LSRC_SRC1_LO+32*c+:32] = $urandom();
      t.src[`CEU_VEC_W*`CEU_LSRC_SRC1_HI+32*c+:32] = $urandom();
      t.src[`CEU_VEC_W*`CEU_LSRC_SRC2_LO+32*c+:32] = $urandom();
    end
    instr[`CEU_I_OP] = op;
    instr[`CEU_I_DST] = 8'($urandom_range(0, 127)) & 8'hFE;
    instr[`CEU_I_SRC0] = 8'($urandom_range(0, 127));
    instr[`CEU_I_SRC1] = 8'($urandom_range(0, 127)) & 8'hFE;
    instr[`CEU_I_SIZE] = size;
    instr[`CEU_I_SPACE] = slm;
    instr[`CEU_I_FUNC] = (op == `CEU_OP_ATOM) ? 4'($urandom_range(0, 12)) : 4'h0;
    instr[`CEU_I_IMM] = imm;
    info[`CEU_INFO_PORT] = `CEU_PORT_LSU;
    info[`CEU_INFO_MEM] = 1'b1;
    info[`CEU_INFO_DST_WR] = (op != `CEU_OP_ST);
    info[`CEU_INFO_DST_PAIR] = (op == `CEU_OP_LD) && (size == `CEU_SIZE_B64);
    t.iss = '0;
    t.iss[`CEU_ISS_INSTR] = instr;
    t.iss[`CEU_ISS_PC] = 32'h0001_0000 + 16 * serial;
    t.iss[`CEU_ISS_INFO] = info;
    t.iss[`CEU_ISS_SLOT] = 4'($urandom_range(0, 15));
    t.iss[`CEU_ISS_CTX] = ctx;
    t.iss[`CEU_ISS_EXEC] = exec;
    t.iss[`CEU_ISS_SB_ID] = 3'($urandom_range(0, 7));
    t.iss[`CEU_ISS_SEQ] = 8'(serial);
    serial++;
    predict(t);
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks at every edge
  // ---------------------------------------------------------------------------
  task automatic error(string text);
    errors++;
    if (errors <= 20) $display("tb_ceu_lsu_front: ERROR at cycle %0d: %s", cycle, text);
  endtask

  task automatic release_entry(logic [`CEU_ITAB_W-1:0] itab);
    in_flight[itab] = 1'b0;
    pool.push_back(itab);
  endtask

  task automatic check_edge();
    instr_t t;
    logic [`CEU_LI_W-1:0] seen;
    logic [`CEU_ITAB_W-1:0] itab;
    logic [`CEU_INFO_W-1:0] info;

    if (itab_alloc_valid) begin
      allocs_seen++;
      if (pool.size() == 0 || itab_alloc_id != pool[0])
        error("entry allocated that was not offered");
      else void'(pool.pop_front());
      allocated.push_back(itab_alloc_id);
      if (!mem_inc_valid || mem_inc_slot != itab_alloc_bus[`CEU_ISS_SLOT])
        error("allocation without its memory count");
    end
    if (src_done_valid) src_done_seen++;
    if (glb_leave) glb_leaves++;

    // Faults
    if (ret_valid) begin
      if (expected.size() == 0) error("retire with nothing expected");
      else begin
        t = expected.pop_front();
        faults_seen++;
        checked++;
        if (!t.fault) error($sformatf("pc %h faulted but should pass", t.iss[`CEU_ISS_PC]));
        else if (fault_report[`CEU_FREP_CODE] != t.code ||
                 fault_report[`CEU_FREP_ADDR] != t.fault_addr ||
                 fault_report[`CEU_FREP_PC] != t.iss[`CEU_ISS_PC] ||
                 fault_report[`CEU_FREP_SLOT] != t.iss[`CEU_ISS_SLOT] ||
                 fault_report[`CEU_FREP_CTX] != t.iss[`CEU_ISS_CTX])
          error($sformatf(
                "pc %h fault report %h, expected code %0d address %h",
                t.iss[`CEU_ISS_PC],
                fault_report,
                t.code,
                t.fault_addr
                ));
        if (!ret_bus[`CEU_RET_FAULT] || ret_bus[`CEU_RET_CODE] != t.code ||
            ret_bus[`CEU_RET_SEQ] != t.iss[`CEU_ISS_SEQ] ||
            ret_bus[`CEU_RET_EXEC] != t.iss[`CEU_ISS_EXEC])
          error($sformatf("pc %h retire word wrong", t.iss[`CEU_ISS_PC]));
        info = t.iss[`CEU_ISS_INFO];
        if (rel_valid != info[`CEU_INFO_DST_WR] ||
            (rel_valid && (rel_slot != t.iss[`CEU_ISS_SLOT] || rel_id != t.iss[`CEU_ISS_SB_ID])))
          error($sformatf("pc %h release wrong", t.iss[`CEU_ISS_PC]));
        if (!src_done_valid || src_done_slot != t.iss[`CEU_ISS_SLOT])
          error("fault without source-done");
      end
    end

    // Hand-off from the address check into the global or SLM queue
    if ((u_agu.pass_glb_valid && u_agu.pass_glb_ready) ||
        (u_agu.pass_slm_valid && u_agu.pass_slm_ready)) begin
      seen = u_agu.out_word;
      if (expected.size() == 0 || allocated.size() == 0) error("hand-off with nothing expected");
      else begin
        t = expected.pop_front();
        itab = allocated.pop_front();
        passes_seen++;
        checked++;
        if (t.fault) error($sformatf("pc %h passed but should fault", t.iss[`CEU_ISS_PC]));
        else begin
          if (seen[`CEU_LI_ITAB] != itab) error("hand-off carries another table entry");
          seen[`CEU_LI_ITAB] = '0;
          if (seen != t.li)
            error(
                $sformatf(
                "pc %h word differs: got %h expected %h", t.iss[`CEU_ISS_PC], seen[63:0], t.li[63:0]
                ));
          if (u_agu.pass_glb_valid != !t.li[`CEU_LI_SPACE])
            error($sformatf("pc %h handed to the wrong queue", t.iss[`CEU_ISS_PC]));
          seen[`CEU_LI_ITAB] = itab;
          if (u_agu.pass_glb_valid) glb_queued.push_back(seen);
          else slm_queued.push_back(seen);
        end
      end
    end

    // Each queue passes its words on in the order they were handed in
    if (glb_valid && glb_ready) begin
      if (glb_queued.size() == 0) error("global word with nothing queued");
      else begin
        seen = glb_queued.pop_front();
        itab = seen[`CEU_LI_ITAB];
        if (glb_bus != seen) error($sformatf("global queue passes entry %0d altered", itab));
        seen[`CEU_LI_ITAB] = '0;
        split(seen, itab);
        in_flight[itab] = 1'b1;
        entry_ctx[itab] = seen[`CEU_LI_CTX];
        glb_left++;
      end
    end
    if (slm_valid && slm_ready) begin
      if (slm_queued.size() == 0) error("SLM word with nothing queued");
      else begin
        seen = slm_queued.pop_front();
        if (slm_bus != seen) error("SLM queue passes a word altered");
        release_entry(seen[`CEU_LI_ITAB]);
      end
    end

    // Line requests in order of each instruction's lines
    if (req_valid && req_ready) begin
      requests_seen++;
      itab = req_bus[`CEU_LR_ITAB];
      if (!in_flight[itab] || lines[itab].size() == 0) error("request for no instruction");
      else begin
        line_t l;
        l = lines[itab].pop_front();
        checked++;
        if (req_bus != l.req)
          error($sformatf(
                "entry %0d request differs: mask %h line %h, expected mask %h line %h",
                itab,
                req_bus[`CEU_LR_MASK],
                req_bus[`CEU_LR_LINE],
                l.mask,
                l.req[`CEU_LR_LINE]
                ));
        if (lines[itab].size() == 0) release_entry(itab);
      end
    end

    // Drops complete the instruction's last lines
    if (drop_valid && drop_ready) begin
      logic [15:0] tail;
      int keep;
      drops_seen++;
      itab = drop_bus[`CEU_LP_ITAB];
      if (!in_flight[itab]) error("drop for no instruction");
      else begin
        tail = '0;
        keep = lines[itab].size();
        while (keep > 0 && tail != drop_bus[`CEU_LP_MASK]) begin
          keep--;
          tail |= lines[itab][keep].mask;
        end
        if (tail != drop_bus[`CEU_LP_MASK] || !drop_bus[`CEU_LP_ERR] ||
            drop_bus[`CEU_LP_CODE] != `CEU_FAULT_KILL)
          error($sformatf(
                "entry %0d drop mask %h is not the instruction's unsent lines",
                itab,
                drop_bus[`CEU_LP_MASK]
                ));
        if (ctx_state[2*lines[itab][0].req[`CEU_LR_CTX]+:2] != `CEU_CTX_DRAINING)
          error("drop for a context that is not draining");
        while (lines[itab].size() > keep) void'(lines[itab].pop_back());
        checked++;
        if (lines[itab].size() == 0) release_entry(itab);
      end
    end
  endtask

  // Sample every edge, and change the stimulus after it
  bit in_taken;

  always @(posedge clk) begin
    cycle++;
    in_taken = in_valid && in_ready;
    if (rst_n) check_edge();
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  instr_t current;
  bit current_valid;

  // Drain context 3 now and then, and enable it again once nothing of it is left
  task automatic toggle_drain();
    bit busy;
    busy = 1'b0;
    foreach (expected[i]) if (expected[i].iss[`CEU_ISS_CTX] == 2'd3) busy = 1'b1;
    for (int e = 0; e < Entries; e++) if (in_flight[e] && entry_ctx[e] == 2'd3) busy = 1'b1;
    if (ctx_state[7:6] == `CEU_CTX_ENABLED && $urandom_range(0, 149) == 0) begin
      ctx_state[7:6] = `CEU_CTX_DRAINING;
    end else if (ctx_state[7:6] == `CEU_CTX_DRAINING && !busy && $urandom_range(0, 9) == 0) begin
      ctx_state[7:6] = `CEU_CTX_ENABLED;
    end
  endtask

  task automatic drive_inputs();
    if (in_taken) begin
      current_valid = 1'b0;
      in_taken = 1'b0;
    end
    if (drain_toggle) toggle_drain();
    if (!current_valid && stimulus.size() > 0 && (stream_mode || $urandom_range(
            0, 3
        ) != 0) && !(drain_toggle && ctx_state[7:6] == `CEU_CTX_DRAINING &&
                     stimulus[0].iss[`CEU_ISS_CTX] == 2'd3)) begin
      current = stimulus.pop_front();
      current_valid = 1'b1;
      expected.push_back(current);
    end
    in_valid = current_valid;
    in_bus   = current.iss;
    in_src   = current.src;
    if (stream_mode) begin
      itab_free  = (pool.size() > 0);
      req_ready  = 1'b1;
      drop_ready = 1'b1;
      slm_ready  = 1'b1;
    end else begin
      itab_free  = (pool.size() > 0) && ($urandom_range(0, 9) != 0);
      req_ready  = ($urandom_range(0, 3) != 0);
      drop_ready = ($urandom_range(0, 1) != 0);
      slm_ready  = ($urandom_range(0, 2) != 0);
      if (req_valid && !req_ready) backpressure++;
    end
    itab_free_id = (pool.size() > 0) ? pool[0] : '0;
  endtask

  task automatic reset_state();
    stimulus.delete();
    expected.delete();
    glb_queued.delete();
    slm_queued.delete();
    glb_left = glb_leaves;
    allocated.delete();
    pool.delete();
    for (int e = 0; e < Entries; e++) begin
      lines[e].delete();
      in_flight[e] = 1'b0;
      pool.push_back(e);
    end
    current_valid = 1'b0;
    in_valid = 1'b0;
    ctx_state = {Ctxs{`CEU_CTX_ENABLED}};
  endtask

  task automatic run_until_idle(string name, int limit);
    int idle;
    idle = 0;
    for (int t = 0; t < limit; t++) begin
      @(negedge clk);
      drive_inputs();
      if (stimulus.size() == 0 && !current_valid && expected.size() == 0 &&
          glb_queued.size() == 0 && slm_queued.size() == 0 && !req_valid &&
          !drop_valid && pool.size() == Entries)
        idle++;
      else idle = 0;
      if (idle > 4) return;
    end
    error($sformatf("%s: did not finish within %0d cycles", name, limit));
  endtask

  string seed_name;
  int unsigned seed_value;
  longint stream_start;
  real stream_rate;

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "lsu_front_mixed";
    seed_value = 32'h811C9DC5;
    foreach (seed_name[i]) seed_value = (seed_value ^ seed_name[i]) * 32'h0100_0193;
    void'($urandom(seed_value));
    $display("tb_ceu_lsu_front: seed %s (%0d)", seed_name, seed_value);

    // Windows: a small one, a large one, an empty one and the top half
    cfg_slm_base = {17'h8000, 17'h6000, 17'h4000, 17'h0000};
    cfg_slm_limit = {17'h10000, 17'h6000, 17'h4080, 17'h4000};
    itab_free = 1'b0;
    itab_free_id = '0;
    req_ready = 1'b0;
    drop_ready = 1'b0;
    slm_ready = 1'b0;
    in_bus = '0;
    in_src = '0;
    reset_state();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Mixed traffic under back-pressure, with context 3 draining part way
    $display("tb_ceu_lsu_front: mixed: %0d instructions", MixedCount);
    for (int i = 0; i < MixedCount; i++) stimulus.push_back(make(1'b0));
    drain_toggle = 1'b1;
    for (int t = 0; t < 200000 && stimulus.size() > MixedCount - DrainAt; t++) begin
      @(negedge clk);
      drive_inputs();
    end
    drain_toggle = 1'b0;
    $display("tb_ceu_lsu_front: mixed: context 3 drains for good at cycle %0d", cycle);
    ctx_state[7:6] = `CEU_CTX_DRAINING;
    run_until_idle("mixed", 200000);
    $display("tb_ceu_lsu_front: mixed: %0d faults, %0d hand-offs, %0d requests, %0d drops",
             faults_seen, passes_seen, requests_seen, drops_seen);

    // Reset in mid-traffic, then an instruction in the first cycle after it
    $display("tb_ceu_lsu_front: reset: %0d instructions, reset in mid-traffic", ResetCount);
    for (int i = 0; i < ResetCount; i++) stimulus.push_back(make(1'b0));
    repeat (300) begin
      @(negedge clk);
      drive_inputs();
    end
    rst_n = 1'b0;
    @(negedge clk);
    reset_state();
    repeat (2) @(negedge clk);
    if (req_valid || drop_valid || glb_valid || slm_valid || ret_valid)
      error("a port is active during reset");
    for (int i = 0; i < ResetCount; i++) stimulus.push_back(make(1'b0));
    current = stimulus.pop_front();
    current_valid = 1'b1;
    expected.push_back(current);
    in_valid = 1'b1;
    in_bus = current.iss;
    in_src = current.src;
    rst_n = 1'b1;
    run_until_idle("reset", 100000);

    // Back-to-back unit-stride loads with nothing downstream stalling
    $display("tb_ceu_lsu_front: stream: %0d unit-stride b32 loads", StreamCount);
    stream_mode = 1'b1;
    for (int i = 0; i < StreamCount; i++) stimulus.push_back(make(1'b1));
    stream_start = cycle;
    run_until_idle("stream", 20000);
    stream_rate = real'(StreamCount) / real'(cycle - stream_start);
    $display("tb_ceu_lsu_front: stream: %0d loads in %0d cycles, %0.3f per cycle (%0.1f B/cycle)",
             StreamCount, cycle - stream_start, stream_rate, 64.0 * stream_rate);
    if (stream_rate < StreamTarget)
      error($sformatf(
            "stream rate %0.3f below %0.3f instructions per cycle", stream_rate, StreamTarget));

    if (src_done_seen != faults_seen + allocs_seen)
      error($sformatf(
            "%0d source-done pulses for %0d instructions", src_done_seen, faults_seen + allocs_seen
            ));
    if (glb_leaves != glb_left)
      error($sformatf("%0d global credits returned for %0d words passed on", glb_leaves, glb_left));
    if (faults_seen == 0 || drops_seen == 0 || requests_seen == 0)
      error("a kind of outcome was never produced");
    $display("tb_ceu_lsu_front: %0d stalled requests", backpressure);
    $display("tb_ceu_lsu_front: %0d passed, %0d failed", checked, errors);
    if (errors == 0) $display("tb_ceu_lsu_front: PASS");
    else $display("tb_ceu_lsu_front: FAIL with %0d errors", errors);
    if (errors != 0) $fatal(1, "load-store front testbench failed");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "watchdog: simulation did not finish");
  end

endmodule
