// Completion stream monitor

`include "ceu_defs.vh"

package ceu_done_pkg;

  import ceu_tb_pkg::*;

  // Life of a dispatch tag as seen at the ports
  typedef enum int {
    TAG_ISSUED,
    TAG_SAVED,
    TAG_RESUMING,
    TAG_SAVED_KILLED,
    TAG_RESUMING_KILLED,
    // Drain complete and the tag free, so no beat may come
    TAG_GONE
  } ceu_tag_state_e;

  typedef struct {
    ceu_tag_state_e state;
    int ctx;
    int saves;
    longint unsigned residence_start;
    // Commands that met a PREEMPTED beat still waiting in the output register
    bit resume_seen;
    bit kill_seen;
  } ceu_tag_entry_t;

  class ceu_done_state;
    static ceu_tag_entry_t tags[int unsigned];
    static longint unsigned last_preempt[4];
    // A PREEMPT accepted and not yet followed by a RESUME or a finished drain
    static bit stopping[4];
    static longint unsigned headers[4];
    static longint unsigned final_beats[4];
    static longint unsigned preempted_beats[4];
    static longint unsigned freed_by_kill[4];
    // Kill-done of each context as reads show it: the bit is known to have been clear since
    // the last set, a drain is known to run, kill-done or HALTED was read since the last
    // ENABLE, from which cycle, and the last beat other than DROPPED
    static bit done_clear_known[4];
    static bit drain_open[4];
    static bit done_set[4];
    static bit halted_set[4];
    // An ENABLE is in progress, during which the context still reads HALTED
    static bit enabling[4];
    static longint unsigned done_since[4];
    static longint unsigned last_beat[4];
    static longint unsigned beats_after_done[4];
    static int breaches;
    static bit verbose;
    // Count breaches without failing the run, for the monitor's own self-test
    static bit count_only;

    static function string state_name(ceu_tag_state_e state);
      case (state)
        TAG_ISSUED: return "running or dropped";
        TAG_SAVED: return "saved";
        TAG_RESUMING: return "resuming";
        TAG_SAVED_KILLED: return "saved and killed";
        TAG_RESUMING_KILLED: return "resuming and killed";
        default: return "gone with its drain";
      endcase
    endfunction

    static function void breach(string text);
      breaches++;
      if (count_only) $display("completion monitor: %s", text);
      else ceu_obs::error($sformatf("completion monitor: %s", text));
    endfunction

    static function void clear();
      tags.delete();
      foreach (last_preempt[c]) last_preempt[c] = 0;
      foreach (stopping[c]) stopping[c] = 0;
      foreach (done_set[c]) begin
        done_clear_known[c] = 1;
        drain_open[c] = 0;
        done_set[c] = 0;
        halted_set[c] = 0;
        enabling[c] = 0;
        last_beat[c] = 0;
      end
    endfunction

    // ------------------------------------------------------------------
    // No beat of a context after its kill-done bit until it is enabled again
    // ------------------------------------------------------------------

    // A read of IRQ_STATUS in access cycle `cycle` shows the bit as it was in the setup cycle.
    // A set bit counts only when it was seen clear since the last drain ended, because the bit
    // stays set across an ENABLE until it is cleared.
    static function void kill_done_bit(int ctx, bit value, longint unsigned cycle);
      if (!value) begin
        done_clear_known[ctx] = 1;
        return;
      end
      if (done_clear_known[ctx] && !done_set[ctx]) begin
        done_set[ctx]   = 1;
        done_since[ctx] = cycle - 1;
        if (last_beat[ctx] != 0 && last_beat[ctx] >= cycle - 1)
          breach($sformatf("beat of context %0d taken in cycle %0d, its kill-done bit set in cycle %0d",
                           ctx, last_beat[ctx], cycle - 1));
      end
      done_clear_known[ctx] = 0;
    endfunction

    // Write 1 to clear
    static function void kill_done_cleared(int ctx);
      done_clear_known[ctx] = 1;
    endfunction

    static function void halted(int ctx);
      if (enabling[ctx]) return;
      halted_set[ctx] = 1;
      drain_open[ctx] = 1;
    endfunction

    static function void draining(int ctx);
      drain_open[ctx] = 1;
      enabling[ctx] = 0;
    endfunction

    // A state read or command that shows the ENABLE done
    static function void running(int ctx);
      enabling[ctx] = 0;
    endfunction

    // An ENABLE starts the context again. A drain whose kill-done was never read may have set
    // the bit after it was last seen clear.
    static function void enable(int ctx);
      if (drain_open[ctx] && !done_set[ctx]) done_clear_known[ctx] = 0;
      drain_open[ctx] = 0;
      done_set[ctx]   = 0;
      halted_set[ctx] = 0;
      enabling[ctx]   = 1;
    endfunction

    static function bit check_after_done(logic [`CEU_DONE_W-1:0] data, int ctx,
                                         longint unsigned cycle);
      if (data[`CEU_DONE_STATUS] == `CEU_DONE_DROPPED) return 0;
      if (data[`CEU_DONE_STATUS] != `CEU_DONE_OK) drain_open[ctx] = 1;
      last_beat[ctx] = cycle;
      if (done_set[ctx]) begin
        beats_after_done[ctx]++;
        breach($sformatf("beat %h in cycle %0d, after the kill-done bit of context %0d (set by cycle %0d)",
                         data, cycle, ctx, done_since[ctx]));
        return 1;
      end
      if (halted_set[ctx]) begin
        beats_after_done[ctx]++;
        breach($sformatf("beat %h in cycle %0d, after context %0d read HALTED", data, cycle, ctx));
        return 1;
      end
      return 0;
    endfunction

    // Tags in use, of one context or of all
    static function int in_use(int ctx = -1);
      int count = 0;
      foreach (tags[t]) if ((ctx < 0 || tags[t].ctx == ctx) && tags[t].state != TAG_GONE) count++;
      return count;
    endfunction

    static function int in_state(int ctx, ceu_tag_state_e state);
      int count = 0;
      foreach (tags[t]) if (tags[t].ctx == ctx && tags[t].state == state) count++;
      return count;
    endfunction

    static function bit holds(int unsigned tag);
      return tags.exists(tag) && tags[tag].state != TAG_GONE;
    endfunction

    // Check that no tag of the context is in use, after its warps should all have ended
    static function void expect_idle(int ctx, string what);
      int count = in_use(ctx);
      ceu_obs::check(count == 0, $sformatf(
                     "%s: %0d tags of context %0d still in use (%0d saved, %0d resuming)", what,
                     count, ctx, in_state(ctx, TAG_SAVED), in_state(ctx, TAG_RESUMING)));
    endfunction

    static function void header(int unsigned tag, int ctx, longint unsigned cycle);
      ceu_tag_entry_t entry;
      if (tags.exists(tag) && tags[tag].state != TAG_GONE) begin
        breach($sformatf("tag %h reused by a header of context %0d while %s in context %0d", tag,
                         ctx, state_name(tags[tag].state), tags[tag].ctx));
        return;
      end
      entry.state = TAG_ISSUED;
      entry.ctx = ctx;
      entry.saves = 0;
      entry.residence_start = cycle;
      // A warp of a workgroup that the stop completes is saved by the PREEMPT before its header
      if (stopping[ctx]) entry.residence_start = last_preempt[ctx] - 1;
      entry.resume_seen = 0;
      entry.kill_seen = 0;
      tags[tag] = entry;
      headers[ctx]++;
    endfunction

    static function void beat(logic [`CEU_DONE_W-1:0] data, longint unsigned cycle);
      int unsigned tag = data[`CEU_DONE_TAG];
      int ctx = data[`CEU_DONE_CTX];
      logic [1:0] status = data[`CEU_DONE_STATUS];
      bit preempted = data[`CEU_DONE_PREEMPTED];
      ceu_tag_entry_t entry;
      bit late = 0;
      if (verbose) $display("[%0d] completion monitor: beat %h", cycle, data);
      if (data[`CEU_DONE_RSVD] != 0) breach($sformatf("beat %h has reserved bits set", data));
      if (ctx < `CEU_CONTEXTS) late = check_after_done(data, ctx, cycle);
      if (!tags.exists(tag)) begin
        breach($sformatf("beat %h for tag %h, which is not in use", data, tag));
        return;
      end
      entry = tags[tag];
      if (entry.ctx != ctx)
        breach($sformatf("beat %h names context %0d, the workgroup was of context %0d", data, ctx,
                         entry.ctx));

      // Saved warp: only at a save of its context, once per residence, status OK
      if (preempted) begin
        preempted_beats[ctx]++;
        if (status != `CEU_DONE_OK)
          breach($sformatf("PREEMPTED beat %h with status %0d", data, status));
        if (!(entry.state inside {TAG_ISSUED, TAG_RESUMING})) begin
          breach($sformatf("PREEMPTED beat %h for a warp that is %s", data,
                           state_name(entry.state)));
          return;
        end
        if (last_preempt[entry.ctx] <= entry.residence_start)
          breach($sformatf("PREEMPTED beat %h with no PREEMPT of context %0d since cycle %0d",
                           data, entry.ctx, entry.residence_start));
        entry.saves++;
        entry.state = TAG_SAVED;
        if (entry.resume_seen) entry.state = TAG_RESUMING;
        if (entry.kill_seen) entry.state = entry.resume_seen ? TAG_RESUMING_KILLED : TAG_SAVED_KILLED;
        entry.resume_seen = 0;
        entry.kill_seen = 0;
        tags[tag] = entry;
        return;
      end

      // Final beat: the warp must be resident, and a saved warp never ends as dropped
      final_beats[ctx]++;
      case (entry.state)
        TAG_ISSUED, TAG_RESUMING, TAG_RESUMING_KILLED: ;
        TAG_GONE:
        if (!late) breach($sformatf("final beat %h for a restored warp freed by kill-done", data));
        default:
        breach($sformatf("final beat %h for a warp that is %s with no resume", data,
                         state_name(entry.state)));
      endcase
      if (status == `CEU_DONE_DROPPED && entry.state == TAG_GONE)
        breach($sformatf("DROPPED beat %h for a restored warp", data));
      else if (status == `CEU_DONE_DROPPED && (entry.saves > 0 || entry.state != TAG_ISSUED))
        breach($sformatf("DROPPED beat %h for a warp that was saved %0d times", data, entry.saves));
      if (status == `CEU_DONE_DROPPED && data[`CEU_DONE_SLOT] != 0)
        breach($sformatf("DROPPED beat %h with a slot", data));
      tags.delete(tag);
    endfunction

    // Accepted commands of a context
    static function void preempt(int ctx, longint unsigned cycle);
      last_preempt[ctx] = cycle;
      stopping[ctx] = 1;
    endfunction

    static function void resume(int ctx, longint unsigned cycle);
      stopping[ctx] = 0;
      foreach (tags[t]) begin
        if (tags[t].ctx != ctx) continue;
        if (tags[t].state == TAG_SAVED) begin
          tags[t].state = TAG_RESUMING;
          tags[t].residence_start = cycle;
        end else if (tags[t].state == TAG_ISSUED) begin
          tags[t].resume_seen = 1;
        end
      end
    endfunction

    static function void kill(int ctx);
      foreach (tags[t]) begin
        if (tags[t].ctx != ctx) continue;
        case (tags[t].state)
          TAG_SAVED: tags[t].state = TAG_SAVED_KILLED;
          TAG_RESUMING: tags[t].state = TAG_RESUMING_KILLED;
          TAG_ISSUED: tags[t].kill_seen = 1;
          default: ;
        endcase
      end
    endfunction

    // The context's drain is complete. A saved warp that was not launched again is gone, and so
    // is a restored one, whose final beat must have left before kill-done.
    static function void kill_done(int ctx);
      int unsigned gone[$];
      stopping[ctx] = 0;
      foreach (tags[t]) begin
        if (tags[t].ctx != ctx) continue;
        case (tags[t].state)
          TAG_SAVED, TAG_SAVED_KILLED: gone.push_back(t);
          TAG_RESUMING, TAG_RESUMING_KILLED: begin
            tags[t].state = TAG_GONE;
            freed_by_kill[ctx]++;
          end
          default: ;
        endcase
      end
      foreach (gone[i]) tags.delete(gone[i]);
      freed_by_kill[ctx] += gone.size();
    endfunction

    static function void report();
      for (int c = 0; c < `CEU_CONTEXTS; c++)
      if (headers[c] > 0 || preempted_beats[c] > 0)
        $display(
            "completion monitor: context %0d: %0d headers, %0d final beats, %0d PREEMPTED beats, %0d saved warps ended by a kill, %0d tags in use, %0d beats after kill-done",
            c, headers[c], final_beats[c], preempted_beats[c], freed_by_kill[c], in_use(c),
            beats_after_done[c]);
    endfunction
  endclass

endpackage

module ceu_done_mon (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_dispatch_tvalid,
    input logic                       s_dispatch_tready,
    input logic [              127:0] s_dispatch_tdata,
    input logic                       s_dispatch_tlast,
    input logic                       m_done_tvalid,
    input logic                       m_done_tready,
    input logic [    `CEU_DONE_W-1:0] m_done_tdata,
    input logic                       s_apb_psel,
    input logic                       s_apb_penable,
    input logic                       s_apb_pwrite,
    input logic [`CEU_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [               31:0] s_apb_pwdata,
    input logic                       s_apb_pready,
    input logic                       s_apb_pslverr,
    input logic [               31:0] s_apb_prdata
);

  import ceu_tb_pkg::*;
  import ceu_done_pkg::*;

  localparam logic [5:0] CommandMask = 6'h3F;

  bit in_packet = 0;
  int group_left = 0;
  int group_ctx = 0;
  longint unsigned cycle = 0;

  initial ceu_done_state::verbose = $test$plusargs("DONE_TRACE");

  function automatic bit one_hot(logic [5:0] bits);
    return bits != 0 && (bits & (bits - 1)) == 0;
  endfunction

  // Judge the cycle that ends at this edge
  always @(posedge clk) begin
    cycle++;

    // Reset abandons every packet, beat and save
    if (rst_n !== 1'b1) begin
      in_packet  = 0;
      group_left = 0;
      ceu_done_state::clear();
    end else begin

      // Follow accepted commands and the reads that show a finished drain
      if (s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pslverr) begin
        logic [11:0] offset;
        int ctx;
        offset = {s_apb_paddr[11:2], 2'b00};
        ctx = offset[7:6];
        if (s_apb_pwrite && offset[11:8] == 4'h1 && offset[5:0] == `CEU_REG_C_CTRL &&
            one_hot(s_apb_pwdata[5:0] & CommandMask) && s_apb_pwdata[31:6] == 0) begin
          if (s_apb_pwdata[`CEU_CCTRL_PREEMPT]) begin
            ceu_done_state::preempt(ctx, cycle);
            ceu_done_state::running(ctx);
          end
          if (s_apb_pwdata[`CEU_CCTRL_RESUME]) ceu_done_state::resume(ctx, cycle);
          if (s_apb_pwdata[`CEU_CCTRL_KILL]) begin
            ceu_done_state::kill(ctx);
            ceu_done_state::draining(ctx);
          end
          if (s_apb_pwdata[`CEU_CCTRL_ENABLE]) ceu_done_state::enable(ctx);
        end
        if (s_apb_pwrite && offset == `CEU_REG_IRQ_STATUS)
          for (int c = 0; c < `CEU_CONTEXTS; c++)
          if (s_apb_pwdata[4+c]) ceu_done_state::kill_done_cleared(c);
        if (!s_apb_pwrite && offset == `CEU_REG_IRQ_STATUS)
          for (int c = 0; c < `CEU_CONTEXTS; c++) begin
            ceu_done_state::kill_done_bit(c, s_apb_prdata[4+c], cycle);
            if (s_apb_prdata[4+c]) ceu_done_state::kill_done(c);
          end
        if (!s_apb_pwrite && offset == `CEU_REG_CTX_STATE)
          for (int c = 0; c < `CEU_CONTEXTS; c++) begin
            if (s_apb_prdata[4*c+:3] == `CEU_PST_DRAINING) ceu_done_state::draining(c);
            if (!(s_apb_prdata[4*c+:3] inside {`CEU_PST_HALTED, `CEU_PST_DISABLED}))
              ceu_done_state::running(c);
            if (s_apb_prdata[4*c+:3] == `CEU_PST_HALTED) begin
              ceu_done_state::kill_done(c);
              ceu_done_state::halted(c);
            end
          end
        if (!s_apb_pwrite && offset[11:8] == 4'h1 && offset[5:0] == `CEU_REG_C_CTRL) begin
          if (s_apb_prdata[2:0] == `CEU_PST_DRAINING) ceu_done_state::draining(ctx);
          if (!(s_apb_prdata[2:0] inside {`CEU_PST_HALTED, `CEU_PST_DISABLED}))
            ceu_done_state::running(ctx);
          if (s_apb_prdata[2:0] == `CEU_PST_HALTED) begin
            ceu_done_state::kill_done(ctx);
            ceu_done_state::halted(ctx);
          end
        end
      end

      // Headers of the dispatch stream, with the context of their workgroup
      if (s_dispatch_tvalid && s_dispatch_tready) begin
        if (!in_packet) begin
          if (group_left == 0) begin
            group_ctx  = s_dispatch_tdata[`CEU_DH_CTX];
            group_left = (s_dispatch_tdata[`CEU_DH_WARPS] == 0) ? 1 : s_dispatch_tdata[`CEU_DH_WARPS];
          end
          group_left--;
          ceu_done_state::header(s_dispatch_tdata[`CEU_DH_TAG], group_ctx, cycle);
        end
        in_packet = !s_dispatch_tlast;
      end

      // Completion beats
      if (m_done_tvalid && m_done_tready) ceu_done_state::beat(m_done_tdata, cycle);
    end
  end

  final ceu_done_state::report();

endmodule

bind ceu_g_top ceu_done_mon u_done_mon (.*);
bind ceu_c_top ceu_done_mon u_done_mon (.*);
