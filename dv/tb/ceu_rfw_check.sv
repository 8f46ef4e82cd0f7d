// Register-file write check

typedef struct {
  int writer;
  int slot;
  int register_index;
  logic [15:0] mask;
  longint unsigned cycle;
} ceu_rf_write_t;

class ceu_rfw_check;

  // Unclaimed instruction writes, per slot
  static ceu_rf_write_t pending[16][$];

  // Live warps and their block maps, as published by dispatch
  static bit warp_valid[16];
  static int warp_blocks[16];
  static logic [7:0] warp_map[16][32];

  static longint unsigned dispatch_writes;
  static longint unsigned instruction_writes;
  static longint unsigned claimed;
  static int errors_reported;

  static function void clear();
    foreach (pending[s]) pending[s] = {};
  endfunction

  static function string writer_name(int writer);
    case (writer)
      `CEU_RFW_FPU: return "FPU";
      `CEU_RFW_INT: return "INT";
      `CEU_RFW_LSU: return "LSU";
      `CEU_RFW_MSG: return "MSG";
      default: return $sformatf("dispatch %0d", writer - `CEU_RFW_DISPATCH);
    endcase
  endfunction

  // Find the live warp and register behind a bank and row
  static function bit locate(int bank, logic [8:0] row, output int slot, output int register_index);
    for (int s = 0; s < 16; s++) begin
      if (!warp_valid[s]) continue;
      for (int e = 0; e < warp_blocks[s] && e < 32; e++) begin
        if (warp_map[s][e] != row[8:1]) continue;
        slot = s;
        register_index = {e[4:0], row[0], 2'((bank - s) & 3)};
        return 1;
      end
    end
    return 0;
  endfunction

  // One accepted write, seen at the register file
  static function void write(int writer, int bank, logic [8:0] row, logic [15:0] mask);
    ceu_rf_write_t record;
    int slot;
    int register_index;
    if (writer >= `CEU_RFW_DISPATCH) begin
      dispatch_writes++;
      ceu_obs::check(mask == 16'hFFFF, $sformatf(
                     "dispatch write to bank %0d row %0d enables channels %h only", bank, row, mask
                     ));
      return;
    end
    instruction_writes++;
    if (!locate(bank, row, slot, register_index)) begin
      ceu_obs::error($sformatf(
                     "%s write to bank %0d row %0d, which no live warp owns", writer_name(writer),
                     bank, row));
      return;
    end
    record.writer = writer;
    record.slot = slot;
    record.register_index = register_index;
    record.mask = mask;
    record.cycle = ceu_obs::cycle;
    pending[slot].push_back(record);
  endfunction

  // Writer of an instruction's destination, or -1 for none
  static function int writer_of(logic [7:0] op);
    case (op[7:5])
      `CEU_CLASS_FPU: return `CEU_RFW_FPU;
      `CEU_CLASS_INT: return `CEU_RFW_INT;
      `CEU_CLASS_LSU: return `CEU_RFW_LSU;
      `CEU_CLASS_MSG: return `CEU_RFW_MSG;
      default: return -1;
    endcase
  endfunction

  // Claim the writes of one retired instruction and check their channel enables against its
  // execution mask in the reference model. An ALU instruction makes exactly one write per
  // destination register with the execution mask as enable. A load or sampler response may
  // write each register in pieces, each within the mask.
  static function void instruction(int slot, string where, logic [7:0] op, logic [15:0] exec,
                                   int first_register, int registers,
                                   longint unsigned retire_cycle, bit optional = 0);
    int writer = writer_of(op);
    bit pieces = writer inside {`CEU_RFW_LSU, `CEU_RFW_MSG};
    if (writer < 0 || registers == 0) return;
    for (int r = first_register; r < first_register + registers; r++) begin
      int found = 0;
      for (int i = 0; i < pending[slot].size(); i++) begin
        ceu_rf_write_t record = pending[slot][i];
        if (record.writer != writer || record.register_index != r) continue;
        if (pieces && record.cycle > retire_cycle + 1) continue;
        found++;
        claimed++;
        if (pieces)
          ceu_obs::check((record.mask & ~exec) == 0, $sformatf(
                         "%s: %s write to r%0d at %0d enables %h outside exec %h", where,
                         writer_name(writer), r, record.cycle, record.mask, exec));
        else
          ceu_obs::check(record.mask == exec, $sformatf(
                         "%s: %s write to r%0d at %0d enables %h, exec is %h", where,
                         writer_name(writer), r, record.cycle, record.mask, exec));
        pending[slot].delete(i);
        i--;
        if (!pieces) break;
      end
      // A dropped load may have written some of its pieces, or none
      if (!optional)
        ceu_obs::check(found > 0, $sformatf(
                     "%s: no %s write to r%0d seen by its retirement", where, writer_name(writer),
                     r));
    end
  endfunction

  // Writes no instruction claimed, reported when the slot is launched again and at the end
  static function void unclaimed(int slot, string when);
    for (int i = 0; i < pending[slot].size(); i++) begin
      ceu_rf_write_t record = pending[slot][i];
      ceu_obs::error($sformatf(
                     "%s write to slot %0d r%0d at %0d, channels %h, made by no retired instruction (%s)",
                     writer_name(record.writer), slot, record.register_index, record.cycle,
                     record.mask, when));
    end
    pending[slot] = {};
  endfunction

  static function void final_check();
    for (int s = 0; s < 16; s++) unclaimed(s, "end of test");
    ceu_obs::check(instruction_writes == 0 || claimed > 0,
                   "instruction writes were seen but none was claimed");
    $display("register-file writes: %0d from instructions, %0d claimed, %0d from dispatch",
             instruction_writes, claimed, dispatch_writes);
  endfunction
endclass
