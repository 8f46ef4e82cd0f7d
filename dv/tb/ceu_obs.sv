// Events observed inside the core

typedef struct {
  int port;
  int slot;
  int ctx;
  int unsigned seq;
  logic [31:0] pc;
  logic [7:0] op;
  logic [15:0] exec;
  logic [7:0] dst;
  bit dst_wr;
  bit dst_pair;
  logic [15:0] wmask;
  bit pred_wr;
  logic [1:0] preg;
  logic [15:0] pmask;
  logic [15:0] active;
  logic [31:0] next_pc;
  bit fault;
  logic [7:0] code;
  int unsigned depth;
  int unsigned charge;
  // Launch events only: placed from a save image, and the warp's dispatch tag
  bit restore;
  logic [15:0] tag;
  logic [31:0] data[16];
  logic [31:0] data_hi[16];
  longint unsigned cycle;
} ceu_retire_t;

typedef struct {
  int pipe;
  int slot;
  int unsigned seq;
  logic [15:0] exec;
  logic [1:0] mode;
  logic [7:0] op;
  int cycles;
} ceu_occupancy_t;

class ceu_obs;

  static ceu_retire_t retires[$];
  static ceu_occupancy_t occupancy[$];
  static longint unsigned cycle;
  static longint unsigned busy[2];
  static int errors;
  static int checks;

  static function void error(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  static function void check(bit ok, string text);
    checks++;
    if (!ok) error(text);
  endfunction

  static function ceu_retire_t decode(int port, logic [`CEU_RET_W-1:0] bus);
    ceu_retire_t event_fields;
    event_fields.port = port;
    event_fields.slot = bus[`CEU_RET_SLOT];
    event_fields.ctx = bus[`CEU_RET_CTX];
    event_fields.seq = bus[`CEU_RET_SEQ];
    event_fields.pc = bus[`CEU_RET_PC];
    event_fields.op = bus[`CEU_RET_OP];
    event_fields.exec = bus[`CEU_RET_EXEC];
    event_fields.dst = bus[`CEU_RET_DST];
    event_fields.dst_wr = bus[`CEU_RET_DST_WR];
    event_fields.dst_pair = bus[`CEU_RET_DST_PAIR];
    event_fields.wmask = bus[`CEU_RET_WMASK];
    event_fields.pred_wr = bus[`CEU_RET_PRED_WR];
    event_fields.preg = bus[`CEU_RET_PREG];
    event_fields.pmask = bus[`CEU_RET_PMASK];
    event_fields.active = bus[`CEU_RET_ACTIVE];
    event_fields.next_pc = bus[`CEU_RET_NEXT_PC];
    event_fields.fault = bus[`CEU_RET_FAULT];
    event_fields.code = bus[`CEU_RET_CODE];
    event_fields.depth = bus[`CEU_RET_DEPTH];
    event_fields.charge = bus[`CEU_RET_CHARGE];
    event_fields.restore = bus[`CEU_RET_RESTORE];
    event_fields.tag = bus[`CEU_RET_TAG];
    for (int c = 0; c < `CEU_CHANNELS; c++) begin
      event_fields.data[c] = bus[256+32*c+:32];
      event_fields.data_hi[c] = bus[768+32*c+:32];
    end
    event_fields.cycle = cycle;
    return event_fields;
  endfunction

  static function void clear();
    retires   = {};
    occupancy = {};
    busy[0]   = 0;
    busy[1]   = 0;
  endfunction

endclass

// What the port reset checker saw
class ceu_reset_obs;
  static int episodes;
  static int cycles_checked;
  static int cycles_out;
  static int headroom_checks;
  static int faults;
endclass

// Longest waits seen at the arbiters, per arbiter instance and context
class ceu_arb_obs;
  // Cycles with port_ready high from a warp's request to its grant
  static int unsigned max_wait[string][4];
  // The same wait counted in every cycle
  static int unsigned max_wait_raw[string][4];
  static longint unsigned grants[string][4];
  // Cycles with the port ready and a warp of the context requesting, other than one granted then
  static longint unsigned ready_cycles[string][4];
  // Of those cycles, the ones whose grant, a cycle later, went to another context
  static longint unsigned passed_cycles[string][4];

  static function void clear();
    max_wait.delete();
    max_wait_raw.delete();
    grants.delete();
    ready_cycles.delete();
    passed_cycles.delete();
  endfunction
endclass

// Writes into the SLM's RAMs, counted by the bound RAM monitors
class ceu_slm_obs;
  static int rams;
  static longint unsigned writes;
endclass
