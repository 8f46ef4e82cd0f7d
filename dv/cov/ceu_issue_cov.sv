// Issue coverage

`include "ceu_defs.vh"

// Bind once, to the core, and reach both ALU issue stages from there. Covergroups of a module
// bound to each issue stage came out of the coverage tool with counts from uninitialized memory.
module ceu_issue_cov (
    input logic                       clk,
    input logic                       rst_n,
    input logic [                1:0] iss_valid,
    input logic [                1:0] iss_ready,
    input logic [   2*`CEU_ISS_W-1:0] iss_bus,
    input logic [                1:0] retire_now,
    input logic [                1:0] exec_empty,
    input logic [                1:0] bounds_fail,
    input logic [                1:0] writes_any,
    input logic [2*`CEU_CHANNELS-1:0] exec_reg,
    input logic [                3:0] mode_reg,
    input logic [ 2*`CEU_INSTR_W-1:0] instr_reg
);

  // Port 0 is the FPU and port 1 the integer pipe
  covergroup cg_issue_occupancy with function sample (int port, int active, logic [1:0] mode);
    port_cp: coverpoint port {bins fpu = {0}; bins int_pipe = {1};}
    active_cp: coverpoint active {bins active[] = {[0 : 16]};}
    mode_cp: coverpoint mode {bins bcc = {`CEU_MODE_BCC}; bins scc = {`CEU_MODE_SCC};}
    occupancy: cross port_cp, active_cp, mode_cp;
  endgroup

  covergroup cg_issue_banks with function sample (int port, int sources);
    port_cp: coverpoint port {bins fpu = {0}; bins int_pipe = {1};}
    sources_cp: coverpoint sources {bins two_in_one_bank = {2}; bins three_in_one_bank = {3};}
    one_bank: cross port_cp, sources_cp;
  endgroup

  covergroup cg_corner_issue with function sample (int kind);
    corner_cp: coverpoint kind {
      bins empty_orders_scoreboard = {1}; bins lone_lane3_quad3 = {2}; bins ffma_one_bank_scc = {3};
    }
  endgroup

  cg_issue_occupancy occupancy_cg = new();
  cg_issue_banks banks_cg = new();
  cg_corner_issue corner_cg = new();

  // Register sources in one bank: 2 or 3 of them, or 0
  function automatic int one_bank_sources(logic [`CEU_ISS_W-1:0] bus);
    logic [`CEU_INFO_W-1:0] info = bus[`CEU_ISS_INFO];
    logic [`CEU_PHYS_W-1:0] pa0 = bus[`CEU_ISS_SRC0_PA];
    logic [`CEU_PHYS_W-1:0] pa1 = bus[`CEU_ISS_SRC1_PA];
    logic [`CEU_PHYS_W-1:0] pa2 = bus[`CEU_ISS_SRC2_PA];
    logic [2:0] used = info[`CEU_INFO_SRC_RD];
    logic [1:0] b0 = pa0[`CEU_PHYS_W-1-:2];
    logic [1:0] b1 = pa1[`CEU_PHYS_W-1-:2];
    logic [1:0] b2 = pa2[`CEU_PHYS_W-1-:2];
    if (used == 3'b111 && b0 == b1 && b1 == b2) return 3;
    if (used == 3'b011 && b0 == b1) return 2;
    if (used == 3'b101 && b0 == b2) return 2;
    if (used == 3'b110 && b1 == b2) return 2;
    return 0;
  endfunction

  // Sample each instruction as it leaves issue
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < 2; port++) begin
        logic [`CEU_ISS_W-1:0] bus;
        logic [`CEU_CHANNELS-1:0] exec;
        logic [1:0] mode;
        logic [`CEU_INSTR_W-1:0] instr;
        int sources;
        bus   = iss_bus[port*`CEU_ISS_W+:`CEU_ISS_W];
        exec  = exec_reg[port*`CEU_CHANNELS+:`CEU_CHANNELS];
        mode  = mode_reg[port*2+:2];
        instr = instr_reg[port*`CEU_INSTR_W+:`CEU_INSTR_W];
        if (retire_now[port] && exec_empty[port] && !bounds_fail[port]) begin
          occupancy_cg.sample(port, 0, mode);
          if (writes_any[port]) corner_cg.sample(1);
        end
        if (iss_valid[port] && iss_ready[port]) begin
          occupancy_cg.sample(port, $countones(exec), mode);
          if (exec == 16'h8000) corner_cg.sample(2);
          sources = one_bank_sources(bus);
          if (sources != 0) banks_cg.sample(port, sources);
          if (sources == 3 && instr[`CEU_I_OP] == `CEU_OP_FFMA && mode == `CEU_MODE_SCC)
            corner_cg.sample(3);
        end
      end
    end
  end

endmodule

bind ceu_core ceu_issue_cov u_issue_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .iss_valid  ({u_issue_int.iss_valid, u_issue_fpu.iss_valid}),
    .iss_ready  ({u_issue_int.iss_ready, u_issue_fpu.iss_ready}),
    .iss_bus    ({u_issue_int.iss_bus, u_issue_fpu.iss_bus}),
    .retire_now ({u_issue_int.retire_now, u_issue_fpu.retire_now}),
    .exec_empty ({u_issue_int.exec_empty, u_issue_fpu.exec_empty}),
    .bounds_fail({u_issue_int.bounds_fail, u_issue_fpu.bounds_fail}),
    .writes_any ({u_issue_int.writes_any, u_issue_fpu.writes_any}),
    .exec_reg   ({u_issue_int.exec, u_issue_fpu.exec}),
    .mode_reg   ({u_issue_int.mode, u_issue_fpu.mode}),
    .instr_reg  ({u_issue_int.instr, u_issue_fpu.instr})
);
