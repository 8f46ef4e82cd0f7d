// Register file unit test

`include "ceu_defs.vh"

module tb_ceu_regfile;

  localparam int Writers = `CEU_RF_WRITERS;
  localparam int Banks = `CEU_BANKS;
  localparam int RowW = `CEU_ROW_W;
  localparam int Rows = `CEU_BANK_ROWS;
  localparam int VecW = `CEU_VEC_W;
  localparam int Channels = `CEU_CHANNELS;
  localparam int Word = `CEU_DATA_W;
  localparam int RandomCycles = 20000;
  localparam int RateWrites = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Writers-1:0] wr_valid;
  logic [Writers-1:0] wr_ready;
  logic [Writers*2-1:0] wr_bank;
  logic [Writers*RowW-1:0] wr_row;
  logic [Writers*VecW-1:0] wr_data;
  logic [Writers*Channels-1:0] wr_mask;
  logic [Banks-1:0] rd_req;
  logic [Banks*RowW-1:0] rd_row;
  logic [Banks-1:0] rd_gnt;
  logic [Banks*VecW-1:0] rd_data;
  logic sv_rd_req;
  logic [1:0] sv_rd_bank;
  logic [RowW-1:0] sv_rd_row;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  always #5 clk = ~clk;

  ceu_regfile u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_bank (wr_bank),
      .wr_row  (wr_row),
      .wr_data (wr_data),
      .wr_mask (wr_mask),
      .rd_req  (rd_req),
      .rd_row  (rd_row),
      .rd_gnt    (rd_gnt),
      .rd_data   (rd_data),
      .sv_rd_req (sv_rd_req),
      .sv_rd_bank(sv_rd_bank),
      .sv_rd_row (sv_rd_row)
  );

  // Reference contents: a read promised in cycle c returns every write
  // accepted before c and none accepted from c on. Writes accepted in one
  // cycle are made in writer order. Contents are checked only where they
  // were written since the last reset.
  logic [VecW-1:0] model[Banks][Rows];
  logic [Channels-1:0] known[Banks][Rows];

  typedef struct {
    int bank;
    logic [RowW-1:0] row;
    logic [VecW-1:0] data;
    logic [Channels-1:0] known;
    longint due;
  } read_t;

  read_t outstanding[$];
  int accepted_count[Writers];
  int promised_count;
  int read_checks;

  // Save reads: promised as a collector's read is, ahead of the collectors
  // on the bank, within SaveBound cycles of waiting
  localparam int SaveBound = 16;
  int save_promised;
  int save_waited;
  int save_wait_max;
  longint save_wait_sum;
  int save_reads;
  bit save_taken;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_ceu_regfile: ERROR: cycle %0d: %s", cycle, what);
    end
  endtask

  // Score every edge: compare landing reads, record promises, then apply
  // the writes accepted in this cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!u_dut.rst_n_reg) begin
      // Reset drops the writes still staged, so forget every row
      outstanding.delete();
      save_waited = 0;
      save_taken  = 1'b0;
      foreach (known[bank, row]) known[bank][row] = '0;
    end else begin
      while (outstanding.size() > 0 && outstanding[0].due == cycle) begin
        automatic read_t read = outstanding.pop_front();
        automatic logic [VecW-1:0] data = rd_data[VecW*read.bank+:VecW];
        automatic bit ok = 1'b1;
        for (int channel = 0; channel < Channels; channel++) begin
          if (read.known[channel] && data[Word*channel+:Word] !== read.data[Word*channel+:Word]) begin
            ok = 1'b0;
          end
        end
        read_checks++;
        check(ok, $sformatf("bank %0d row %0d reads %h, expected %h", read.bank, read.row, data,
                            read.data));
      end
      save_taken = 1'b0;
      if (sv_rd_req && rd_gnt[sv_rd_bank]) begin
        automatic read_t read;
        read.bank  = sv_rd_bank;
        read.row   = sv_rd_row;
        read.data  = model[read.bank][read.row];
        read.known = known[read.bank][read.row];
        read.due   = cycle + 2;
        outstanding.push_back(read);
        save_promised++;
        save_wait_sum += save_waited;
        if (save_waited > save_wait_max) save_wait_max = save_waited;
        save_waited = 0;
        save_taken  = 1'b1;
      end else if (sv_rd_req) begin
        save_waited++;
        check(save_waited <= SaveBound, $sformatf("save read of bank %0d waits %0d cycles",
                                                  sv_rd_bank, save_waited));
      end
      for (int bank = 0; bank < Banks; bank++) begin
        if (rd_req[bank] && rd_gnt[bank] && !(sv_rd_req && sv_rd_bank == bank)) begin
          automatic read_t read;
          read.bank  = bank;
          read.row   = rd_row[RowW*bank+:RowW];
          read.data  = model[bank][read.row];
          read.known = known[bank][read.row];
          read.due   = cycle + 2;
          outstanding.push_back(read);
          promised_count++;
        end
      end
      for (int writer = 0; writer < Writers; writer++) begin
        if (wr_valid[writer] && wr_ready[writer]) begin
          automatic int bank = wr_bank[2*writer+:2];
          automatic int row = wr_row[RowW*writer+:RowW];
          for (int channel = 0; channel < Channels; channel++) begin
            if (wr_mask[Channels*writer+channel]) begin
              model[bank][row][Word*channel+:Word] = wr_data[VecW*writer+Word*channel+:Word];
              known[bank][row][channel] = 1'b1;
            end
          end
          accepted_count[writer]++;
        end
      end
    end
  end

  // Every transfer on a writer holds until it is taken
  always @(posedge clk) begin
    if (u_dut.rst_n_reg) begin
      for (int writer = 0; writer < Writers; writer++) begin
        if (wr_valid[writer] && wr_ready[writer]) wr_valid[writer] <= 1'b0;
      end
    end
  end

  function automatic logic [VecW-1:0] pattern(int tag);
    logic [VecW-1:0] data;
    for (int channel = 0; channel < Channels; channel++) begin
      data[Word*channel+:Word] = {8'(tag >> 16), 8'(channel), 16'(tag)};
    end
    return data;
  endfunction

  task automatic idle();
    wr_valid  = '0;
    rd_req    = '0;
    sv_rd_req = 1'b0;
  endtask

  // Model save engine: one read at a time, held until promised, a new one
  // offered in the cycle after a promise with the given percentage
  bit save_run = 1'b0;
  int save_percent = 50;
  int save_bank_only = -1;

  always @(negedge clk) begin
    if (save_taken || !u_dut.rst_n_reg) sv_rd_req = 1'b0;
    if (save_run && !sv_rd_req && $urandom_range(0, 99) < save_percent) begin
      sv_rd_req  = 1'b1;
      sv_rd_bank = 2'((save_bank_only < 0) ? $urandom_range(0, Banks - 1) : save_bank_only);
      sv_rd_row  = RowW'($urandom_range(0, 15));
    end
  end

  // Offer one write; the holding block above drops it once taken
  task automatic offer(int writer, int bank, int row, logic [VecW-1:0] data,
                       logic [Channels-1:0] mask);
    wr_valid[writer] = 1'b1;
    wr_bank[2*writer+:2] = 2'(bank);
    wr_row[RowW*writer+:RowW] = RowW'(row);
    wr_data[VecW*writer+:VecW] = data;
    wr_mask[Channels*writer+:Channels] = mask;
  endtask

  task automatic drain(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      rd_req = '0;
    end
  endtask

  // Fill every row that the directed cases use
  task automatic fill_rows(int row);
    for (int bank = 0; bank < Banks; bank++) begin
      @(negedge clk);
      offer(0, bank, row, pattern(1000 + bank), '1);
      @(negedge clk);
      while (wr_valid[0]) @(negedge clk);
    end
    drain(4);
  endtask

  // A write on every writer claimed in the cycle a read of its bank is
  // promised: the read returns the row before the write, and a read
  // promised once the write is made returns the new row
  task automatic collision_case();
    int promised_before;
    $display("tb_ceu_regfile: write in the promise cycle, every bank and writer");
    fill_rows(7);
    for (int bank = 0; bank < Banks; bank++) begin
      for (int writer = 0; writer < Writers; writer++) begin
        @(negedge clk);
        check(rd_gnt[bank], $sformatf("bank %0d idle but no promise", bank));
        rd_req[bank] = 1'b1;
        rd_row[RowW*bank+:RowW] = RowW'(7);
        offer(writer, bank, 7, pattern(2000 + 16 * bank + writer), 16'hFFFF >> writer);
        promised_before = promised_count;
        @(negedge clk);
        check(promised_count == promised_before + 1, "read not promised in its cycle");
        check(!wr_valid[writer], $sformatf("writer %0d held in an idle bank", writer));
        check(!rd_gnt[bank], $sformatf("bank %0d promises a read over a staged write", bank));
        rd_req[bank] = 1'b0;
        drain(1);
        rd_req[bank] = 1'b1;
        @(negedge clk);
        rd_req[bank] = 1'b0;
        drain(3);
      end
    end
  endtask

  // One writer alone against a read request in every cycle keeps one write
  // per cycle, and the reads wait until the writes stop
  task automatic rate_case();
    int start;
    int reads;
    $display("tb_ceu_regfile: one writer against reads in every cycle");
    for (int bank = 0; bank < Banks; bank++) begin
      for (int writer = 0; writer < Writers; writer += Writers - 1) begin
        start = accepted_count[writer];
        reads = promised_count;
        @(negedge clk);
        rd_req[bank] = 1'b1;
        rd_row[RowW*bank+:RowW] = RowW'(bank);
        for (int i = 0; i < RateWrites; i++) begin
          offer(writer, bank, 64 + i, pattern(3000 + i), '1);
          @(negedge clk);
        end
        wr_valid[writer] = 1'b0;
        check(accepted_count[writer] - start == RateWrites,
              $sformatf("writer %0d took %0d writes in %0d cycles", writer,
                        accepted_count[writer] - start, RateWrites));
        check(promised_count - reads <= 1,
              $sformatf("bank %0d promised %0d reads among the writes", bank,
                        promised_count - reads));
        rd_req[bank] = 1'b0;
        drain(4);
      end
    end
  endtask

  // Every writer and read on one bank: no write is lost and reads resume
  task automatic one_bank_case();
    $display("tb_ceu_regfile: every writer and reads on one bank");
    for (int bank = 0; bank < Banks; bank++) begin
      @(negedge clk);
      for (int writer = 0; writer < Writers; writer++) begin
        offer(writer, bank, 200 + writer, pattern(4000 + writer), '1);
      end
      rd_req[bank] = 1'b1;
      rd_row[RowW*bank+:RowW] = RowW'(200);
      repeat (Writers + 4) @(negedge clk);
      check(wr_valid == '0, $sformatf("writes left on bank %0d: %b", bank, wr_valid));
      rd_req[bank] = 1'b0;
      drain(4);
    end
  endtask

  // Reset between a promise and its access, then a write and a read in the
  // first cycles after reset
  task automatic reset_case();
    $display("tb_ceu_regfile: reset between promise and access");
    @(negedge clk);
    rd_req[1] = 1'b1;
    rd_row[RowW*1+:RowW] = RowW'(7);
    offer(2, 1, 9, pattern(5000), '1);
    rst_n = 1'b0;
    @(negedge clk);
    rd_req = '0;
    wr_valid = '0;
    rst_n = 1'b1;
    @(negedge clk);
    @(negedge clk);
    offer(3, 1, 11, pattern(5001), '1);
    @(negedge clk);
    rd_req[1] = 1'b1;
    rd_row[RowW*1+:RowW] = RowW'(11);
    @(negedge clk);
    check(rd_gnt[1] || !rd_req[1], "no promise after the write of the first cycle");
    rd_req = '0;
    drain(4);
  endtask

  // Random traffic on every writer and bank, with held writes
  task automatic random_case();
    $display("tb_ceu_regfile: %0d cycles of random traffic", RandomCycles);
    for (int i = 0; i < RandomCycles; i++) begin
      @(negedge clk);
      for (int writer = 0; writer < Writers; writer++) begin
        if (!wr_valid[writer] && $urandom_range(0, 3) == 0) begin
          offer(writer, $urandom_range(0, Banks - 1), $urandom_range(0, 15), pattern($urandom()),
                16'($urandom_range(1, 16'hFFFF)));
        end
      end
      for (int bank = 0; bank < Banks; bank++) begin
        rd_req[bank] = ($urandom_range(0, 2) != 0);
        rd_row[RowW*bank+:RowW] = RowW'($urandom_range(0, 15));
      end
      if (i % 5000 == 0) $display("tb_ceu_regfile: cycle %0d, %0d reads checked", i, read_checks);
    end
    @(negedge clk);
    rd_req = '0;
    while (wr_valid != '0) @(negedge clk);
    drain(4);
  endtask

  task automatic save_report(string what, int promised_before, longint cycles);
    $display("tb_ceu_regfile: %s: %0d save reads in %0d cycles (%.2f a cycle), wait max %0d", what,
             save_promised - promised_before, cycles,
             real'(save_promised - promised_before) / real'(cycles), save_wait_max);
  endtask

  // Save reads among random writes and collector reads on every bank. Each
  // writer offers a write in one cycle of write_every, and the engine asks
  // with save_percent. A save at 24 bytes a cycle needs 0.375 reads a cycle.
  task automatic save_random_case(string what, int write_every, int percent, real min_rate);
    int promised_start = save_promised;
    longint start = cycle;
    real rate;
    $display("tb_ceu_regfile: save reads under %0d cycles of %s", RandomCycles, what);
    save_wait_max = 0;
    save_percent = percent;
    save_run = 1'b1;
    for (int i = 0; i < RandomCycles; i++) begin
      @(negedge clk);
      for (int writer = 0; writer < Writers; writer++) begin
        if (!wr_valid[writer] && $urandom_range(0, write_every - 1) == 0) begin
          offer(writer, $urandom_range(0, Banks - 1), $urandom_range(0, 15), pattern($urandom()),
                16'($urandom_range(1, 16'hFFFF)));
        end
      end
      for (int bank = 0; bank < Banks; bank++) begin
        rd_req[bank] = ($urandom_range(0, 2) != 0);
        rd_row[RowW*bank+:RowW] = RowW'($urandom_range(0, 15));
      end
      if (i % 5000 == 0) $display("tb_ceu_regfile: cycle %0d, %0d save reads", i, save_promised);
    end
    save_run = 1'b0;
    rate = real'(save_promised - promised_start) / real'(cycle - start);
    @(negedge clk);
    rd_req = '0;
    while (wr_valid != '0 || sv_rd_req) @(negedge clk);
    drain(4);
    save_report(what, promised_start, cycle - start);
    check(rate >= min_rate, $sformatf("%s: %.3f save reads a cycle, below %.3f", what, rate,
                                      min_rate));
    save_percent = 50;
  endtask

  // Every writer streams to the save read's bank in every cycle and the
  // collectors ask for it too: the reads wait for the hold, and the writes
  // still flow between them
  task automatic save_flood_case();
    int promised_start = save_promised;
    int writes_before = 0;
    int writes_after = 0;
    longint start = cycle;
    $display("tb_ceu_regfile: save reads against every writer on their bank");
    fill_rows(3);
    for (int writer = 0; writer < Writers; writer++) writes_before += accepted_count[writer];
    save_wait_max = 0;
    save_bank_only = 2;
    save_percent = 100;
    save_run = 1'b1;
    for (int i = 0; i < 4000; i++) begin
      @(negedge clk);
      for (int writer = 0; writer < Writers; writer++) begin
        if (!wr_valid[writer]) offer(writer, 2, $urandom_range(0, 15), pattern($urandom()), '1);
      end
      rd_req[2] = 1'b1;
      rd_row[RowW*2+:RowW] = RowW'($urandom_range(0, 15));
    end
    save_run = 1'b0;
    @(negedge clk);
    rd_req = '0;
    while (wr_valid != '0 || sv_rd_req) @(negedge clk);
    drain(4);
    for (int writer = 0; writer < Writers; writer++) writes_after += accepted_count[writer];
    save_report("writes flooding the bank", promised_start, cycle - start);
    $display("tb_ceu_regfile: %0d writes taken beside them", writes_after - writes_before);
    check(save_wait_max > 8, $sformatf("longest save wait %0d never reached the hold",
                                       save_wait_max));
    check(save_promised - promised_start > 150, "too few save reads against the flood");
    check(writes_after - writes_before > 2000, "writes starved by the save reads");
    save_bank_only = -1;
    save_percent = 50;
  endtask

  // Reset while a save read waits and after one is promised
  task automatic save_reset_case();
    $display("tb_ceu_regfile: reset during save reads");
    save_run = 1'b1;
    for (int i = 0; i < 200; i++) begin
      @(negedge clk);
      for (int writer = 0; writer < Writers; writer++) begin
        if (!wr_valid[writer] && $urandom_range(0, 1) == 0) begin
          offer(writer, $urandom_range(0, Banks - 1), $urandom_range(0, 15), pattern($urandom()),
                '1);
        end
      end
    end
    rst_n = 1'b0;
    save_run = 1'b0;
    @(negedge clk);
    wr_valid = '0;
    rd_req = '0;
    rst_n = 1'b1;
    @(negedge clk);
    @(negedge clk);
    // A write and a save read in the first cycles after reset
    offer(1, 0, 5, pattern(6000), '1);
    @(negedge clk);
    @(negedge clk);
    save_run = 1'b1;
    save_percent = 100;
    save_bank_only = 0;
    repeat (20) @(negedge clk);
    save_run = 1'b0;
    while (sv_rd_req) @(negedge clk);
    save_percent = 50;
    save_bank_only = -1;
    drain(4);
  endtask

  initial begin
    automatic string seed_name;
    automatic int seed_value = 0;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "regfile_mixed";
    foreach (seed_name[i]) seed_value = (seed_value ^ seed_name[i]) * 32'h0100_0193;
    void'($urandom(seed_value));
    $display("tb_ceu_regfile: seed %s (%0d)", seed_name, seed_value);
    foreach (known[bank, row]) known[bank][row] = '0;
    wr_bank = '0;
    wr_row = '0;
    wr_data = '0;
    wr_mask = '0;
    rd_row = '0;
    idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    sv_rd_bank = '0;
    sv_rd_row = '0;
    if ($test$plusargs("save")) begin
      save_random_case("a writer in six cycles, engine saturating", 6, 100, 0.375);
      save_random_case("a writer in three cycles, engine at half rate", 3, 50, 0.0);
      save_flood_case();
      save_reset_case();
      check(save_promised > RandomCycles / 2, $sformatf("only %0d save reads", save_promised));
      $display("tb_ceu_regfile: mean save wait %.2f cycles", real'(save_wait_sum) /
               real'(save_promised));
    end else begin
      collision_case();
      rate_case();
      one_bank_case();
      reset_case();
      random_case();
    end
    check(read_checks > RandomCycles, $sformatf("only %0d reads checked", read_checks));
    $display("tb_ceu_regfile: %0d passed, %0d failed, %0d reads checked", passed, failed,
             read_checks);
    if (failed != 0) $error("tb_ceu_regfile: %0d checks failed", failed);
    $finish;
  end

endmodule
