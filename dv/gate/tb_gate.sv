// Gate-level test of a synthesized top

`include "ceu_defs.vh"

`ifdef CEU_TB_C
`define CEU_TB_DUT ceu_c_top
`else
`define CEU_TB_DUT ceu_g_top
`endif

module tb_gate;

  import ceu_model_pkg::*;
  import ceu_tb_pkg::*;

  localparam int RESET_CYCLES = 20;
  localparam int WAIT_CYCLES = 200000;
  localparam logic [31:0] PRESET_WORD = 32'hDEAD_0000;

  `include "ceu_tb_dut.svh"

  // Count cycles for the agents
  always @(posedge clk) ceu_obs::cycle++;

  // Control outputs: every valid, ready, interrupt and completion strobe
  wire [11:0] core_controls = {
    dispatch.tready,
    done.tvalid,
    ifetch.arvalid,
    ifetch.rready,
    mem.awvalid,
    mem.wvalid,
    mem.bready,
    mem.arvalid,
    mem.rready,
    apb.pready,
    apb.pslverr,
    irq
  };
`ifdef CEU_TB_C
  wire [11:0] controls = core_controls;
`else
  wire [14:0] controls = {core_controls, sampler_req.tvalid, sampler_rsp.tready, rt.tvalid};
`endif

  // Fail on an unknown control output in any cycle after reset, which ends one cycle after
  // rst_n rises
  bit after_reset = 0;
  int unknown_cycles = 0;
  always @(posedge clk) begin
    if (after_reset && $isunknown(controls)) begin
      unknown_cycles++;
      if (unknown_cycles <= 10)
        ceu_obs::error($sformatf("control outputs unknown after reset: %b", controls));
    end
  end

  // Program: channel index and a product, stored per channel
  function automatic ceu_prog store_program(ceu_env env);
    ceu_prog prog = env.new_program();
    void'(prog.add(ceu_prog::s2r(1, `CEU_S2R_CHANNEL)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 5, 1, 7)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_I2F, 2, 1)));
    void'(prog.add(ceu_prog::mov_imm(3, ceu_fp::from_real(1.5))));
    void'(prog.add(ceu_prog::alu(`CEU_OP_FFMA, 4, 2, 3, 2)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_SHL, 6, 1, 2)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_IADD, 6, 6, 0)));
    void'(prog.add(ceu_prog::st(6, 0, 5, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::st(6, 64, 4, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    return prog;
  endfunction

  initial begin
    ceu_env env;
    ceu_prog prog;
    ceu_warp_packet packets[$];
    static logic [15:0] masks[2] = '{16'hFFFF, 16'hA5C3};
    static logic [1:0] modes[2] = '{`CEU_MODE_OFF, (`CEU_MODE_SCC)};
    logic [31:0] bases[$];
    logic [31:0] beat;
    logic [31:0] base;
    logic [31:0] sum;
    logic [31:0] product;
    ceu_warp_packet p;
    int unsigned tag;
    bit seen[int unsigned];
    int waited;

    ceu_rand::seed_name("gate-smoke");
`ifdef CEU_TB_C
    env = new(dispatch, done, apb, ifetch, mem, ctl, 1'b1);
`else
    env = new(dispatch, done, apb, ifetch, mem, ctl, 1'b0);
`endif
    ceu_msg_agents::attach(sampler_req, sampler_rsp, rt, ctl);
    env.dispatch.gap_percent = 0;
    env.done.stall_percent = 0;

    // Reset from unknown state, then check the control outputs every cycle
    $display("gate: reset for %0d cycles", RESET_CYCLES);
    fork
      begin
        @(posedge clk);
        $display("gate: control outputs at the first edge: %b", controls);
      end
    join_none
    env.reset(RESET_CYCLES);
    after_reset = 1;
    env.ifetch.run(0);
    env.mem.run(1);
    fork
      env.done.run();
    join_none

    // Enable one context and load the program
    $display("gate: enabling context 0");
    env.apb.enable_context(0, 16, 256, 1);
    prog = store_program(env);
    void'(env.load(prog));

    // One full and one partial warp in each compaction mode
    foreach (modes[m]) begin
      env.apb.set_mode(modes[m]);
      foreach (masks[w]) begin
        base = 32'h1000_0000 + 32'h1000 * (2 * m + w);
        p = env.packet(0, prog.base, masks[w], 1, 1);
        for (int c = 0; c < 16; c++) begin
          p.payload[0][c] = base;
          env.mem.write_word(base + 4 * c, PRESET_WORD | c);
          env.mem.write_word(base + 64 + 4 * c, PRESET_WORD | c);
        end
        bases.push_back(base);
        packets.push_back(p);
        $display("gate: warp tag %0d, mask %h, mode %0d", p.tag, p.mask, modes[m]);
        env.dispatch.send(p);
      end
    end

    // Wait for a completion beat of every warp
    waited = 0;
    while (seen.num() < packets.size() && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
      while (env.done.beats.try_get(beat)) begin
        tag = beat[`CEU_DONE_TAG];
        ceu_obs::check(!seen.exists(tag), $sformatf("second completion beat %h", beat));
        seen[tag] = 1;
        ceu_obs::check(beat[`CEU_DONE_STATUS] == `CEU_DONE_OK && beat[`CEU_DONE_CTX] == 0 &&
                       beat[`CEU_DONE_RSVD] == 0, $sformatf("completion beat %h", beat));
      end
    end
    ceu_obs::check(seen.num() == packets.size(), $sformatf(
                   "%0d of %0d completion beats after %0d cycles", seen.num(), packets.size(), waited
                   ));
    repeat (2000) @(posedge clk);
    ceu_obs::check(env.mem.outstanding() == 0, "memory transactions still outstanding");

    // Compare the stored words with the arithmetic done here
    foreach (packets[i]) begin
      for (int c = 0; c < 16; c++) begin
        sum = packets[i].mask[c] ? 32'(c + 7) : (PRESET_WORD | c);
        product = packets[i].mask[c] ? ceu_fp::from_real(2.5 * c) : (PRESET_WORD | c);
        ceu_obs::check(env.mem.read_word(bases[i] + 4 * c) === sum, $sformatf(
                       "warp %0d channel %0d: sum %h, expected %h", i, c,
                       env.mem.read_word(bases[i] + 4 * c), sum));
        ceu_obs::check(env.mem.read_word(bases[i] + 64 + 4 * c) === product, $sformatf(
                       "warp %0d channel %0d: product %h, expected %h", i, c,
                       env.mem.read_word(bases[i] + 64 + 4 * c), product));
      end
    end

    // The port reset checker must have judged the reset from unknown state
    $display("gate: port reset checker: %0d cycles in reset, %0d headroom checks, %0d faults",
             ceu_reset_obs::cycles_checked, ceu_reset_obs::headroom_checks, ceu_reset_obs::faults);
    ceu_obs::check(ceu_reset_obs::cycles_checked == RESET_CYCLES &&
                   ceu_reset_obs::headroom_checks == 1, "the port reset checker missed the reset");
    ceu_obs::check(ceu_reset_obs::faults == 0, "ports were active in reset");

    $display("gate: %0d cycles with unknown control outputs after reset", unknown_cycles);
    $display("gate: %0d passed, %0d failed", ceu_obs::checks - ceu_obs::errors, ceu_obs::errors);
    if (ceu_obs::errors != 0) $fatal(1, "gate-level test failed with %0d errors", ceu_obs::errors);
    $finish;
  end

endmodule
