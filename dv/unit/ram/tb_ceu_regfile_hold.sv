// Register file save hold test

`include "ceu_defs.vh"

module tb_ceu_regfile_hold;

  localparam int Writers = `CEU_RF_WRITERS;
  localparam int Banks = `CEU_BANKS;
  localparam int RowW = `CEU_ROW_W;
  localparam int VecW = `CEU_VEC_W;
  localparam int Channels = `CEU_CHANNELS;
  localparam int PhaseCycles = 4000;

  // Cycles a save read waits before writes are held off, from the
  // description of the save read port
  localparam int HoldAfter = 8;

  // Writer that never writes, so its ready shows the hold alone
  localparam int Idle = Writers - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Writers-1:0] wr_valid = '0;
  logic [Writers-1:0] wr_ready;
  logic [Writers*2-1:0] wr_bank = '0;
  logic [Writers*RowW-1:0] wr_row = '0;
  logic [Writers*VecW-1:0] wr_data = '0;
  logic [Writers*Channels-1:0] wr_mask = '0;
  logic [Banks-1:0] rd_req = '0;
  logic [Banks*RowW-1:0] rd_row = '0;
  logic [Banks-1:0] rd_gnt;
  logic [Banks*VecW-1:0] rd_data;
  logic sv_rd_req = 1'b0;
  logic [1:0] sv_rd_bank = '0;
  logic [RowW-1:0] sv_rd_row = '0;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  always #5 clk = ~clk;

  ceu_regfile u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (wr_valid),
      .wr_ready  (wr_ready),
      .wr_bank   (wr_bank),
      .wr_row    (wr_row),
      .wr_data   (wr_data),
      .wr_mask   (wr_mask),
      .rd_req    (rd_req),
      .rd_row    (rd_row),
      .rd_gnt    (rd_gnt),
      .rd_data   (rd_data),
      .sv_rd_req (sv_rd_req),
      .sv_rd_bank(sv_rd_bank),
      .sv_rd_row (sv_rd_row)
  );

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("tb_ceu_regfile_hold: ERROR: cycle %0d: %s", cycle, what);
    end
  endtask

  // Traffic settings of the running phase
  int write_percent = 100;
  int write_bank = -1;
  int save_percent = 100;
  int save_bank = -1;
  bit traffic = 1'b0;

  // Cycles since reset was released; the checks start once the unit's own
  // reset register has followed it
  int since_reset = 0;

  // Cycles the current save read has waited without a promise
  int waited = 0;
  bit promised;
  int holds = 0;
  int held_cycles = 0;
  int promises = 0;
  int quick_promises = 0;
  int write_takes = 0;
  logic [Writers-1:0] taken = '0;

  // Score every edge: a save read is promised in a cycle in which rd_gnt of
  // its bank is high, and writes are held off exactly while the read has
  // waited HoldAfter cycles or more
  always @(posedge clk) begin
    cycle <= cycle + 1;
    promised = 1'b0;
    taken = wr_valid & wr_ready;
    if (!rst_n) begin
      since_reset <= 0;
      waited = 0;
    end else begin
      if (since_reset < 3) since_reset <= since_reset + 1;
      if (since_reset >= 2) begin
        check(wr_ready[Idle] == (waited < HoldAfter),
              $sformatf("idle writer ready %0b after a save wait of %0d cycles", wr_ready[Idle],
                        waited));
        if (waited >= HoldAfter) begin
          check(wr_ready == '0, $sformatf("writers ready %b during the hold", wr_ready));
          held_cycles++;
        end
        if (waited == HoldAfter) holds++;
      end
      write_takes += $countones(taken);
      // The unit leaves its reset a cycle after the port
      if (since_reset > 0 && sv_rd_req) begin
        if (rd_gnt[sv_rd_bank]) begin
          promised = 1'b1;
          promises++;
          if (waited < HoldAfter) quick_promises++;
          waited = 0;
        end else begin
          waited++;
        end
      end
    end
  end

  // Writers: each offers a write and keeps it until it is taken
  always @(negedge clk) begin
    for (int writer = 0; writer < Idle; writer++) begin
      if (taken[writer]) wr_valid[writer] = 1'b0;
      if (!rst_n) wr_valid[writer] = 1'b0;
      if (traffic && rst_n && !wr_valid[writer] && $urandom_range(0, 99) < write_percent) begin
        wr_valid[writer] = 1'b1;
        wr_bank[2*writer+:2] = 2'((write_bank < 0) ? $urandom_range(0, Banks - 1) : write_bank);
        wr_row[RowW*writer+:RowW] = RowW'($urandom_range(0, 63));
        wr_data[VecW*writer+:VecW] = {(VecW / 32) {$urandom()}};
        wr_mask[Channels*writer+:Channels] = Channels'($urandom_range(1, (1 << Channels) - 1));
      end
    end
  end

  // Save engine: one read at a time, held with its bank and row until it is
  // promised
  always @(negedge clk) begin
    if (promised || !rst_n) sv_rd_req = 1'b0;
    if (traffic && rst_n && !sv_rd_req && $urandom_range(0, 99) < save_percent) begin
      sv_rd_req  = 1'b1;
      sv_rd_bank = 2'((save_bank < 0) ? $urandom_range(0, Banks - 1) : save_bank);
      sv_rd_row  = RowW'($urandom_range(0, 63));
    end
  end

  task automatic phase(string what, int writes, int wbank, int saves, int sbank);
    int holds_before = holds;
    int promises_before = promises;
    write_percent = writes;
    write_bank = wbank;
    save_percent = saves;
    save_bank = sbank;
    traffic = 1'b1;
    repeat (PhaseCycles) @(negedge clk);
    $display("tb_ceu_regfile_hold: %s: %0d save reads, %0d holds", what, promises -
             promises_before, holds - holds_before);
  endtask

  initial begin
    automatic string seed_name;
    automatic int seed_value = 0;
    automatic int holds_mid;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "regfile_save_hold";
    foreach (seed_name[i]) seed_value = (seed_value ^ seed_name[i]) * 32'h0100_0193;
    void'($urandom(seed_value));
    $display("tb_ceu_regfile_hold: seed %s (%0d)", seed_name, seed_value);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Run the phases, with a reset in the middle of traffic
    phase("seven writers on the save bank", 100, 1, 100, 1);
    phase("writers on random banks", 70, -1, 60, -1);
    phase("sparse writes", 15, -1, 100, -1);
    holds_mid = holds;
    $display("tb_ceu_regfile_hold: reset under traffic");
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    phase("seven writers on the save bank after reset", 100, 2, 100, 2);
    traffic = 1'b0;
    repeat (40) @(negedge clk);

    // Both outcomes of a wait must have been seen, or the checks proved little
    check(holds_mid > 100 && holds > holds_mid + 50, $sformatf("only %0d holds", holds));
    check(quick_promises > 1000, $sformatf("only %0d save reads promised before a hold",
                                           quick_promises));
    check(write_takes > 10000, $sformatf("only %0d writes taken", write_takes));
    $display("tb_ceu_regfile_hold: %0d save reads, %0d holds over %0d cycles, %0d writes",
             promises, holds, held_cycles, write_takes);
    $display("tb_ceu_regfile_hold: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_ceu_regfile_hold: %0d checks failed", failed);
    $finish;
  end

endmodule
