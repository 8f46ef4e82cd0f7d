// Completion monitor self-test

`include "ceu_defs.vh"

module ceu_done_mon_selftest;

  import ceu_tb_pkg::*;
  import ceu_done_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dispatch_valid = 1'b0;
  logic [127:0] dispatch_data = '0;
  logic dispatch_last = 1'b0;
  logic done_valid = 1'b0;
  logic [31:0] done_data = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic pslverr = 1'b0;
  logic [31:0] prdata = '0;

  int checks = 0;
  int failures = 0;

  always #1.5 clk = ~clk;

  ceu_done_mon u_mon (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_dispatch_tvalid(dispatch_valid),
      .s_dispatch_tready(1'b1),
      .s_dispatch_tdata (dispatch_data),
      .s_dispatch_tlast (dispatch_last),
      .m_done_tvalid    (done_valid),
      .m_done_tready    (1'b1),
      .m_done_tdata     (done_data),
      .s_apb_psel       (psel),
      .s_apb_penable    (penable),
      .s_apb_pwrite     (pwrite),
      .s_apb_paddr      (paddr),
      .s_apb_pwdata     (pwdata),
      .s_apb_pready     (1'b1),
      .s_apb_pslverr    (pslverr),
      .s_apb_prdata     (prdata)
  );

  // Drive one beat or transfer in the next cycle
  task automatic header(int ctx, int tag, int warps = 1);
    logic [127:0] beat = '0;
    beat[`CEU_DH_CTX] = ctx;
    beat[`CEU_DH_FIRST] = 1;
    beat[`CEU_DH_WARPS] = warps;
    beat[`CEU_DH_TAG] = tag;
    dispatch_valid <= 1;
    dispatch_data <= beat;
    dispatch_last <= 1;
    @(posedge clk);
    dispatch_valid <= 0;
  endtask

  task automatic beat(int ctx, int tag, logic [1:0] status, bit preempted, int slot = 1,
                      logic [6:0] reserved = 0);
    logic [31:0] data = '0;
    data[`CEU_DONE_TAG] = tag;
    data[`CEU_DONE_CTX] = ctx;
    data[`CEU_DONE_STATUS] = status;
    data[`CEU_DONE_SLOT] = (status == `CEU_DONE_DROPPED) ? 0 : slot;
    data[`CEU_DONE_PREEMPTED] = preempted;
    data[`CEU_DONE_RSVD] = reserved;
    done_valid <= 1;
    done_data  <= data;
    @(posedge clk);
    done_valid <= 0;
  endtask

  task automatic apb(bit write, logic [11:0] addr, logic [31:0] wdata, logic [31:0] rdata = 0,
                     bit error = 0);
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    @(posedge clk);
    penable <= 1;
    prdata  <= rdata;
    pslverr <= error;
    @(posedge clk);
    psel <= 0;
    penable <= 0;
    pslverr <= 0;
    prdata <= 0;
  endtask

  task automatic command(int ctx, int bit_index, bit error = 0);
    apb(1, `CEU_REG_CTX_BASE + `CEU_REG_CTX_STRIDE * ctx, 32'd1 << bit_index, 0, error);
  endtask

  // A step must leave the breach count as it was, or raise it by one
  task automatic expect_breaches(int mark_before, int want, string what);
    int seen;
    // The monitor judges a beat at the edge after it is driven
    @(posedge clk);
    #1;
    seen = ceu_done_state::breaches - mark_before;
    checks++;
    if (seen != want) begin
      failures++;
      $display("done-mon-selftest: FAIL %s: %0d breaches reported, expected %0d", what, seen, want);
    end else begin
      $display("done-mon-selftest: %s: %0d breaches reported, as expected", what, seen);
    end
  endtask

  // Free the saved tags of a context through a kill and a read of its kill-done bit, after
  // clearing the bit so that the read shows a new one, then enable the context again
  task automatic kill_done(int ctx);
    command(ctx, `CEU_CCTRL_KILL);
    apb(1, `CEU_REG_IRQ_STATUS, 32'h10 << ctx);
    apb(0, `CEU_REG_IRQ_STATUS, 0, 32'h10 << ctx);
    command(ctx, `CEU_CCTRL_ENABLE);
  endtask

  initial begin
    int mark;
    ceu_done_state::count_only = 1;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);

    // Legal lives of a tag
    mark = ceu_done_state::breaches;
    header(0, 1);
    beat(0, 1, `CEU_DONE_OK, 0);
    header(0, 1);
    beat(0, 1, `CEU_DONE_DROPPED, 0);
    header(0, 2);
    command(0, `CEU_CCTRL_PREEMPT);
    beat(0, 2, `CEU_DONE_OK, 1);
    command(0, `CEU_CCTRL_RESUME);
    command(0, `CEU_CCTRL_PREEMPT);
    beat(0, 2, `CEU_DONE_OK, 1);
    command(0, `CEU_CCTRL_RESUME);
    beat(0, 2, `CEU_DONE_KILLED, 0);
    expect_breaches(mark, 0, "run, drop, two saves and a final beat");

    // A beat waiting in the output register when the RESUME is accepted
    mark = ceu_done_state::breaches;
    header(1, 3);
    command(1, `CEU_CCTRL_PREEMPT);
    command(1, `CEU_CCTRL_RESUME);
    beat(1, 3, `CEU_DONE_OK, 1);
    beat(1, 3, `CEU_DONE_OK, 0);
    expect_breaches(mark, 0, "PREEMPTED beat taken after the RESUME");

    // Kill of a saved warp: no beat, and the tag is free once kill-done is read
    mark = ceu_done_state::breaches;
    header(2, 4);
    command(2, `CEU_CCTRL_PREEMPT);
    beat(2, 4, `CEU_DONE_OK, 1);
    command(2, `CEU_CCTRL_KILL);
    apb(0, `CEU_REG_IRQ_STATUS, 0, 32'h0000_0040);
    command(2, `CEU_CCTRL_ENABLE);
    header(2, 4);
    beat(2, 4, `CEU_DONE_OK, 0);
    expect_breaches(mark, 0, "tag reused after the kill-done of a saved warp");

    // A restored warp's KILLED beat leaves before kill-done, and an unlaunched one is freed
    mark = ceu_done_state::breaches;
    header(3, 19);
    header(3, 20);
    command(3, `CEU_CCTRL_PREEMPT);
    beat(3, 19, `CEU_DONE_OK, 1);
    beat(3, 20, `CEU_DONE_OK, 1);
    command(3, `CEU_CCTRL_RESUME);
    command(3, `CEU_CCTRL_KILL);
    beat(3, 19, `CEU_DONE_KILLED, 0);
    apb(0, `CEU_REG_IRQ_STATUS, 0, 32'h80);
    command(3, `CEU_CCTRL_ENABLE);
    header(3, 20);
    beat(3, 20, `CEU_DONE_OK, 0);
    expect_breaches(mark, 0, "restored warp's beat before kill-done, and reuse of an unlaunched one");

    // A dropped header's beat may follow kill-done, and a bit left set across an ENABLE is not
    // a new kill-done
    mark = ceu_done_state::breaches;
    header(2, 27);
    command(2, `CEU_CCTRL_KILL);
    apb(1, `CEU_REG_IRQ_STATUS, 32'h40);
    beat(2, 27, `CEU_DONE_KILLED, 0);
    apb(0, `CEU_REG_IRQ_STATUS, 0, 32'h40);
    header(2, 28);
    beat(2, 28, `CEU_DONE_DROPPED, 0);
    command(2, `CEU_CCTRL_ENABLE);
    header(2, 29);
    apb(0, `CEU_REG_IRQ_STATUS, 0, 32'h40);
    beat(2, 29, `CEU_DONE_OK, 0);
    apb(1, `CEU_REG_IRQ_STATUS, 32'h40);
    expect_breaches(mark, 0, "DROPPED beat after kill-done, and a stale kill-done bit");

    // A workgroup that the stop completes: its last warp's header follows the PREEMPT
    mark = ceu_done_state::breaches;
    header(1, 21, 2);
    command(1, `CEU_CCTRL_PREEMPT);
    header(1, 22);
    beat(1, 21, `CEU_DONE_OK, 1);
    beat(1, 22, `CEU_DONE_OK, 1);
    command(1, `CEU_CCTRL_RESUME);
    beat(1, 21, `CEU_DONE_OK, 0);
    beat(1, 22, `CEU_DONE_OK, 0);
    expect_breaches(mark, 0, "warp launched while its context stops, then saved");

    // Breaches, one at a time
    mark = ceu_done_state::breaches;
    header(0, 5);
    header(0, 5);
    expect_breaches(mark, 1, "header with a tag in use");
    beat(0, 5, `CEU_DONE_OK, 0);

    mark = ceu_done_state::breaches;
    beat(0, 6, `CEU_DONE_OK, 0);
    expect_breaches(mark, 1, "beat for a tag not in use");

    mark = ceu_done_state::breaches;
    header(0, 7);
    beat(0, 7, `CEU_DONE_OK, 0);
    beat(0, 7, `CEU_DONE_OK, 0);
    expect_breaches(mark, 1, "second final beat");

    mark = ceu_done_state::breaches;
    header(3, 8);
    beat(3, 8, `CEU_DONE_OK, 1);
    expect_breaches(mark, 1, "PREEMPTED beat with no PREEMPT of the context");
    kill_done(3);

    mark = ceu_done_state::breaches;
    header(0, 9);
    command(0, `CEU_CCTRL_PREEMPT);
    beat(0, 9, `CEU_DONE_KILLED, 1);
    expect_breaches(mark, 1, "PREEMPTED beat with status KILLED");
    kill_done(0);

    mark = ceu_done_state::breaches;
    header(1, 10);
    command(1, `CEU_CCTRL_PREEMPT);
    beat(1, 10, `CEU_DONE_OK, 1);
    beat(1, 10, `CEU_DONE_OK, 1);
    expect_breaches(mark, 1, "two PREEMPTED beats in one residence");
    kill_done(1);

    mark = ceu_done_state::breaches;
    header(1, 11);
    command(1, `CEU_CCTRL_PREEMPT);
    beat(1, 11, `CEU_DONE_OK, 1);
    beat(1, 11, `CEU_DONE_OK, 0);
    expect_breaches(mark, 1, "final beat of a saved warp with no RESUME");

    mark = ceu_done_state::breaches;
    header(2, 12);
    command(2, `CEU_CCTRL_PREEMPT);
    beat(2, 12, `CEU_DONE_OK, 1);
    command(2, `CEU_CCTRL_KILL);
    beat(2, 12, `CEU_DONE_KILLED, 0);
    expect_breaches(mark, 1, "beat after the kill of a PREEMPTED context");

    mark = ceu_done_state::breaches;
    header(3, 13);
    command(3, `CEU_CCTRL_PREEMPT);
    beat(3, 13, `CEU_DONE_OK, 1);
    command(3, `CEU_CCTRL_KILL);
    header(3, 13);
    expect_breaches(mark, 1, "tag reused before kill-done");
    apb(0, `CEU_REG_IRQ_STATUS, 0, 32'h80);
    command(3, `CEU_CCTRL_ENABLE);

    mark = ceu_done_state::breaches;
    header(1, 14, 2);
    header(3, 15);
    beat(3, 15, `CEU_DONE_OK, 0);
    expect_breaches(mark, 1, "beat names the header's context, not its workgroup's");
    beat(1, 14, `CEU_DONE_OK, 0);

    mark = ceu_done_state::breaches;
    header(0, 16);
    beat(0, 16, `CEU_DONE_OK, 0, 1, 7'h01);
    expect_breaches(mark, 1, "reserved bit set");

    mark = ceu_done_state::breaches;
    header(0, 17);
    command(0, `CEU_CCTRL_PREEMPT, 1);
    command(0, `CEU_CCTRL_RESUME, 1);
    beat(0, 17, `CEU_DONE_OK, 1);
    beat(0, 17, `CEU_DONE_OK, 0);
    expect_breaches(mark, 2, "refused commands change nothing");

    // Beats of a context after its kill-done bit, before an ENABLE
    mark = ceu_done_state::breaches;
    header(1, 23);
    command(1, `CEU_CCTRL_KILL);
    apb(1, `CEU_REG_IRQ_STATUS, 32'h20);
    apb(0, `CEU_REG_IRQ_STATUS, 0, 32'h20);
    beat(1, 23, `CEU_DONE_KILLED, 0);
    expect_breaches(mark, 1, "KILLED beat after kill-done");
    command(1, `CEU_CCTRL_ENABLE);

    mark = ceu_done_state::breaches;
    header(0, 24);
    command(0, `CEU_CCTRL_PREEMPT);
    command(0, `CEU_CCTRL_KILL);
    apb(1, `CEU_REG_IRQ_STATUS, 32'h10);
    apb(0, `CEU_REG_IRQ_STATUS, 0, 32'h10);
    beat(0, 24, `CEU_DONE_OK, 1);
    expect_breaches(mark, 1, "PREEMPTED beat after the kill-done of a stopping context");
    kill_done(0);

    // The read returns the bit of its setup cycle, so a beat in that cycle is already late
    mark = ceu_done_state::breaches;
    header(2, 25);
    command(2, `CEU_CCTRL_KILL);
    apb(1, `CEU_REG_IRQ_STATUS, 32'h40);
    fork
      beat(2, 25, `CEU_DONE_KILLED, 0);
      apb(0, `CEU_REG_IRQ_STATUS, 0, 32'h40);
    join
    expect_breaches(mark, 1, "beat in the setup cycle of the read that shows kill-done");
    command(2, `CEU_CCTRL_ENABLE);

    mark = ceu_done_state::breaches;
    header(3, 26);
    command(3, `CEU_CCTRL_KILL);
    apb(0, `CEU_REG_CTX_STATE, 0, 32'(`CEU_PST_HALTED) << 12);
    beat(3, 26, `CEU_DONE_KILLED, 0);
    expect_breaches(mark, 1, "KILLED beat after the context read HALTED");
    command(3, `CEU_CCTRL_ENABLE);

    // Reset frees every tag
    mark = ceu_done_state::breaches;
    header(0, 18);
    rst_n <= 0;
    repeat (2) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    header(0, 18);
    beat(0, 18, `CEU_DONE_OK, 0);
    expect_breaches(mark, 0, "reset frees a tag in use");

    checks++;
    if (ceu_obs::errors != 0) failures++;
    $display("done-mon-selftest: %0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $fatal(1, "completion monitor self-test failed");
    $finish;
  end

endmodule
