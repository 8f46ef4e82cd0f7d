// Issue coverage

`include "ceu_defs.vh"

module ceu_issue_cov #(
    parameter PORT = `CEU_PORT_FPU
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     iss_valid,
    input logic                     iss_ready,
    input logic [   `CEU_ISS_W-1:0] iss_bus,
    input logic                     retire_now,
    input logic                     exec_empty,
    input logic                     bounds_fail,
    input logic                     writes_any,
    input logic [`CEU_CHANNELS-1:0] exec_reg,
    input logic [              1:0] mode_reg,
    input logic [ `CEU_INSTR_W-1:0] instr_reg
);

  // Port number as the covergroups see it: 0 FPU, 1 INT, 2 LSU
  localparam int PortIndex = (PORT == `CEU_PORT_FPU) ? 0 : (PORT == `CEU_PORT_INT) ? 1 : 2;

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

  // Banks of the register sources in use
  wire [`CEU_INFO_W-1:0] info = iss_bus[`CEU_ISS_INFO];
  wire [`CEU_PHYS_W-1:0] pa0 = iss_bus[`CEU_ISS_SRC0_PA];
  wire [`CEU_PHYS_W-1:0] pa1 = iss_bus[`CEU_ISS_SRC1_PA];
  wire [`CEU_PHYS_W-1:0] pa2 = iss_bus[`CEU_ISS_SRC2_PA];
  wire [2:0] src_read = info[`CEU_INFO_SRC_RD];
  wire [1:0] bank0 = pa0[`CEU_PHYS_W-1-:2];
  wire [1:0] bank1 = pa1[`CEU_PHYS_W-1-:2];
  wire [1:0] bank2 = pa2[`CEU_PHYS_W-1-:2];

  function automatic int one_bank_sources(logic [2:0] used, logic [1:0] b0, logic [1:0] b1,
                                          logic [1:0] b2);
    if (used == 3'b111 && b0 == b1 && b1 == b2) return 3;
    if (used == 3'b011 && b0 == b1) return 2;
    if (used == 3'b101 && b0 == b2) return 2;
    if (used == 3'b110 && b1 == b2) return 2;
    return 0;
  endfunction

  // Sample each instruction as it leaves issue
  always @(posedge clk) begin
    if (rst_n && PortIndex < 2) begin
      int sources;
      if (retire_now && exec_empty && !bounds_fail) begin
        occupancy_cg.sample(PortIndex, 0, mode_reg);
        if (writes_any) corner_cg.sample(1);
      end
      if (iss_valid && iss_ready) begin
        occupancy_cg.sample(PortIndex, $countones(exec_reg), mode_reg);
        if (exec_reg == 16'h8000) corner_cg.sample(2);
        sources = one_bank_sources(src_read, bank0, bank1, bank2);
        if (sources != 0) banks_cg.sample(PortIndex, sources);
        if (sources == 3 && instr_reg[`CEU_I_OP] == `CEU_OP_FFMA && mode_reg == `CEU_MODE_SCC)
          corner_cg.sample(3);
      end
    end
  end

endmodule

bind ceu_issue ceu_issue_cov #(
    .PORT(PORT)
) u_issue_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .iss_valid  (iss_valid),
    .iss_ready  (iss_ready),
    .iss_bus    (iss_bus),
    .retire_now (retire_now),
    .exec_empty (exec_empty),
    .bounds_fail(bounds_fail),
    .writes_any (writes_any),
    .exec_reg   (exec_reg),
    .mode_reg   (mode_reg),
    .instr_reg  (instr_reg)
);
