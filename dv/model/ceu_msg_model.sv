// Message instruction model

// One render-target write as the model predicts it
typedef struct {
  int ctx;
  int slot;
  logic [31:0] target;
  logic [15:0] mask;
  logic [31:0] data[4][16];
  logic [31:0] pc;
  int unsigned seq;
  // Retired as dropped by a drain: the packet may be missing, unless a younger instruction of
  // the warp faults precisely
  bit optional;
} ceu_rt_expect_t;

typedef logic [`CEU_MSG_DATA_W-1:0] ceu_msg_beat_t;

// One sampler request as decoded from the request stream
typedef struct {
  int id;
  int ctx;
  int slot;
  logic [31:0] sampler;
  logic [15:0] mask;
  logic [31:0] u[16];
  logic [31:0] v[16];
  longint unsigned cycle;
} ceu_sample_req_t;

// One render-target write as decoded from the stream
typedef struct {
  int ctx;
  int slot;
  logic [31:0] target;
  logic [15:0] mask;
  logic [31:0] data[4][16];
  longint unsigned cycle;
} ceu_rt_packet_t;

class ceu_msg_model;

  // Set by the message tests, so that SAMPLE and RTWRITE are executed rather than illegal
  static bit built;

  // Render-target writes in program order per warp, taken by the render-target monitor
  static ceu_rt_expect_t rt_expected[$];
  static longint unsigned samples;
  static longint unsigned samples_ctx[4];
  static longint unsigned rt_writes;

  // The sampler returns a fixed mix of its state index, both coordinates and the component
  static function logic [31:0] texel(logic [31:0] sampler, logic [31:0] u, logic [31:0] v,
                                     int component);
    logic [63:0] h = {sampler, 32'(component)} ^ 64'h9E37_79B9_7F4A_7C15;
    h ^= {u, v};
    h *= 64'hBF58_476D_1CE4_E5B9;
    h ^= h >> 31;
    h *= 64'h94D0_49BB_1331_11EB;
    h ^= h >> 29;
    return h[31:0] ^ h[63:32];
  endfunction

  // Registers read and written, for the bounds check
  static function void operands(logic [127:0] instr, output int reads[$], output int writes[$]);
    int dst = instr[`CEU_I_DST];
    int src0 = instr[`CEU_I_SRC0];
    reads  = {};
    writes = {};
    if (instr[`CEU_I_OP] == `CEU_OP_SAMPLE) begin
      reads.push_back(src0);
      if (!instr[`CEU_I_IMMEN]) reads.push_back(instr[`CEU_I_SRC1]);
      for (int j = 0; j < 4; j++) writes.push_back(dst + j);
    end else begin
      for (int j = 0; j < 4; j++) reads.push_back(src0 + j);
    end
  endfunction

  // Execute SAMPLE or RTWRITE for the warp and predict its retire event
  static function void step(ceu_warp_model warp, logic [127:0] instr, logic [15:0] exec,
                            inout ceu_expect_t e);
    int reads[$];
    int writes[$];
    logic [31:0] index = instr[`CEU_I_IMM];
    int dst = instr[`CEU_I_DST];
    e.port_class = `CEU_PORT_LSU;
    operands(instr, reads, writes);
    foreach (reads[i])
    if (reads[i] >= 8 * warp.blocks) begin
      warp.raise(e, `CEU_FAULT_REG_BOUNDS);
      return;
    end
    foreach (writes[i])
    if (writes[i] >= 8 * warp.blocks) begin
      warp.raise(e, `CEU_FAULT_REG_BOUNDS);
      return;
    end
    warp.pc = warp.pc + 16;
    if (exec == 0) return;

    if (instr[`CEU_I_OP] == `CEU_OP_SAMPLE) begin
      logic [31:0] u[16];
      logic [31:0] v[16];
      samples++;
      samples_ctx[warp.ctx]++;
      for (int c = 0; c < `CEU_CHANNELS; c++) begin
        u[c] = warp.regs[instr[`CEU_I_SRC0]][c];
        v[c] = instr[`CEU_I_IMMEN] ? index : warp.regs[instr[`CEU_I_SRC1]][c];
      end
      for (int j = 0; j < 4; j++)
      for (int c = 0; c < `CEU_CHANNELS; c++)
      if (exec[c]) warp.regs[dst+j][c] = texel(index, u[c], v[c], j);
      e.dst_wr = 1;
      e.wmask  = exec;
      for (int c = 0; c < `CEU_CHANNELS; c++) begin
        e.data[c] = warp.regs[dst][c];
        e.data_hi[c] = warp.regs[dst+1][c];
      end
    end else begin
      ceu_rt_expect_t packet;
      packet.ctx = warp.ctx;
      packet.slot = warp.slot;
      packet.target = index;
      packet.mask = exec;
      packet.pc = e.pc;
      packet.seq = e.seq;
      packet.optional = 0;
      for (int j = 0; j < 4; j++)
      for (int c = 0; c < `CEU_CHANNELS; c++)
      packet.data[j][c] = warp.regs[instr[`CEU_I_SRC0]+j][c];
      rt_expected.push_back(packet);
      rt_writes++;
    end
  endfunction

  // A precise fault of the warp in this slot: its dropped RTWRITEs are older, so they are sent
  static function int require_rt(int ctx, int slot);
    int required = 0;
    foreach (rt_expected[i])
    if (rt_expected[i].ctx == ctx && rt_expected[i].slot == slot && rt_expected[i].optional) begin
      rt_expected[i].optional = 0;
      required++;
    end
    return required;
  endfunction

  // Writes whose packet must still come
  static function int required_rt();
    int count = 0;
    foreach (rt_expected[i]) if (!rt_expected[i].optional) count++;
    return count;
  endfunction

  static function void clear();
    rt_expected = {};
  endfunction
endclass
