// Dispatch preemption testbench

`include "ceu_defs.vh"

module tb;

  localparam int Warps = `CEU_WARPS;
  localparam int Ctxs = `CEU_CONTEXTS;
  localparam int Banks = `CEU_BANKS;
  localparam int PstW = `CEU_PST_W;
  localparam int Timeout = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design ports
  // ---------------------------------------------------------------------------
  logic s_dispatch_tvalid;
  logic s_dispatch_tready;
  logic [127:0] s_dispatch_tdata;
  logic s_dispatch_tlast;
  logic m_done_tvalid;
  logic m_done_tready;
  logic [`CEU_DONE_W-1:0] m_done_tdata;
  logic [Ctxs*5-1:0] cfg_quota_warps;
  logic [Ctxs*9-1:0] cfg_quota_blocks;
  logic [Ctxs*2-1:0] ctx_state;
  logic [Ctxs*PstW-1:0] ctx_pstate;
  logic [Ctxs-1:0] ctx_drain_kill;
  logic [Banks-1:0] rf_wr_valid;
  logic [Banks-1:0] rf_wr_ready;
  logic [Banks*2-1:0] rf_wr_bank;
  logic [Banks*`CEU_ROW_W-1:0] rf_wr_row;
  logic [Banks*`CEU_VEC_W-1:0] rf_wr_data;
  logic [Banks*`CEU_CHANNELS-1:0] rf_wr_mask;
  logic launch_valid;
  logic [`CEU_SLOT_W-1:0] launch_slot;
  logic [`CEU_PC_W-1:0] launch_pc;
  logic [`CEU_CHANNELS-1:0] launch_mask;
  logic launch_restore;
  logic [Warps-1:0] warp_valid;
  logic [Warps*`CEU_CTX_W-1:0] warp_ctx;
  logic [Warps*`CEU_NBLK_W-1:0] warp_blocks;
  logic [`CEU_MAP_W-1:0] warp_map;
  logic [Warps*16-1:0] warp_tag;
  logic [Warps*`CEU_SLOT_W-1:0] warp_wg;
  logic bar_arrive_valid;
  logic [`CEU_SLOT_W-1:0] bar_arrive_slot;
  logic [Warps-1:0] bar_release;
  logic [Ctxs-1:0] bar_withdraw;
  logic exit_valid;
  logic [`CEU_SLOT_W-1:0] exit_slot;
  logic [Warps-1:0] sb_idle;
  logic free_valid;
  logic [`CEU_SLOT_W-1:0] free_slot;
  logic [Ctxs-1:0] ctx_live;
  logic [Ctxs-1:0] ctx_header;
  logic [Ctxs*5-1:0] ctx_headroom_warps;
  logic [Ctxs*9-1:0] ctx_headroom_blocks;
  logic [Ctxs-1:0] drop_pulse;
  logic [Ctxs-1:0] retire_pulse;
  logic [Ctxs-1:0] disp_quiet;
  logic [Ctxs-1:0] cs_save_done;
  logic rs_resv_valid;
  logic rs_resv_ready;
  logic [1:0] rs_resv_ctx;
  logic [4:0] rs_resv_warps;
  logic [8:0] rs_resv_blocks;
  logic [Ctxs-1:0] rs_resv_whole;
  logic rs_place_valid;
  logic rs_place_ready;
  logic [1:0] rs_place_ctx;
  logic [5:0] rs_place_blocks;
  logic rs_place_first;
  logic [4:0] rs_place_wg_warps;
  logic rs_slot_valid;
  logic [`CEU_SLOT_W-1:0] rs_slot;
  logic rs_reg_valid;
  logic rs_reg_ready;
  logic [`CEU_SLOT_W-1:0] rs_reg_slot;
  logic [7:0] rs_reg_index;
  logic [`CEU_VEC_W-1:0] rs_reg_data;
  logic rs_launch_valid;
  logic rs_launch_ready;
  logic [`CEU_SLOT_W-1:0] rs_launch_slot;
  logic [`CEU_PC_W-1:0] rs_launch_pc;
  logic [`CEU_CHANNELS-1:0] rs_launch_mask;
  logic [15:0] rs_launch_tag;
  logic fault_valid;
  logic [`CEU_FREP_W-1:0] fault_report;
  logic ret_valid;
  logic [`CEU_RET_W-1:0] ret_bus;

  ceu_dispatch u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_dispatch_tvalid  (s_dispatch_tvalid),
      .s_dispatch_tready  (s_dispatch_tready),
      .s_dispatch_tdata   (s_dispatch_tdata),
      .s_dispatch_tlast   (s_dispatch_tlast),
      .m_done_tvalid      (m_done_tvalid),
      .m_done_tready      (m_done_tready),
      .m_done_tdata       (m_done_tdata),
      .cfg_quota_warps    (cfg_quota_warps),
      .cfg_quota_blocks   (cfg_quota_blocks),
      .ctx_state          (ctx_state),
      .ctx_pstate         (ctx_pstate),
      .ctx_drain_kill     (ctx_drain_kill),
      .rf_wr_valid        (rf_wr_valid),
      .rf_wr_ready        (rf_wr_ready),
      .rf_wr_bank         (rf_wr_bank),
      .rf_wr_row          (rf_wr_row),
      .rf_wr_data         (rf_wr_data),
      .rf_wr_mask         (rf_wr_mask),
      .launch_valid       (launch_valid),
      .launch_slot        (launch_slot),
      .launch_pc          (launch_pc),
      .launch_mask        (launch_mask),
      .launch_restore     (launch_restore),
      .warp_valid         (warp_valid),
      .warp_ctx           (warp_ctx),
      .warp_blocks        (warp_blocks),
      .warp_map           (warp_map),
      .warp_tag           (warp_tag),
      .warp_wg            (warp_wg),
      .bar_arrive_valid   (bar_arrive_valid),
      .bar_arrive_slot    (bar_arrive_slot),
      .bar_release        (bar_release),
      .bar_withdraw       (bar_withdraw),
      .exit_valid         (exit_valid),
      .exit_slot          (exit_slot),
      .sb_idle            (sb_idle),
      .free_valid         (free_valid),
      .free_slot          (free_slot),
      .ctx_live           (ctx_live),
      .ctx_header         (ctx_header),
      .ctx_headroom_warps (ctx_headroom_warps),
      .ctx_headroom_blocks(ctx_headroom_blocks),
      .drop_pulse         (drop_pulse),
      .retire_pulse       (retire_pulse),
      .disp_quiet         (disp_quiet),
      .cs_save_done       (cs_save_done),
      .rs_resv_valid      (rs_resv_valid),
      .rs_resv_ready      (rs_resv_ready),
      .rs_resv_ctx        (rs_resv_ctx),
      .rs_resv_warps      (rs_resv_warps),
      .rs_resv_blocks     (rs_resv_blocks),
      .rs_resv_whole      (rs_resv_whole),
      .rs_place_valid     (rs_place_valid),
      .rs_place_ready     (rs_place_ready),
      .rs_place_ctx       (rs_place_ctx),
      .rs_place_blocks    (rs_place_blocks),
      .rs_place_first     (rs_place_first),
      .rs_place_wg_warps  (rs_place_wg_warps),
      .rs_slot_valid      (rs_slot_valid),
      .rs_slot            (rs_slot),
      .rs_reg_valid       (rs_reg_valid),
      .rs_reg_ready       (rs_reg_ready),
      .rs_reg_slot        (rs_reg_slot),
      .rs_reg_index       (rs_reg_index),
      .rs_reg_data        (rs_reg_data),
      .rs_launch_valid    (rs_launch_valid),
      .rs_launch_ready    (rs_launch_ready),
      .rs_launch_slot     (rs_launch_slot),
      .rs_launch_pc       (rs_launch_pc),
      .rs_launch_mask     (rs_launch_mask),
      .rs_launch_tag      (rs_launch_tag),
      .fault_valid        (fault_valid),
      .fault_report       (fault_report),
      .ret_valid          (ret_valid),
      .ret_bus            (ret_bus)
  );

  // ---------------------------------------------------------------------------
  // Checks and their count
  // ---------------------------------------------------------------------------
  int passed;
  int failed;
  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("[%0d] %s", cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Models of the warps' execution and of the register file
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [15:0] tag;
    logic [1:0]  ctx;
    logic [1:0]  status;
    logic [3:0]  slot;
    bit          preempted;
  } beat_t;

  beat_t beats[$];
  bit at_barrier[Warps];
  bit live_model[Warps];
  logic [15:0] launched_tag[Warps];
  bit launched_restore[Warps];
  logic [`CEU_PC_W-1:0] launched_pc[Warps];
  logic [15:0] launched_mask[Warps];
  int launches;
  int frees;
  int releases[Warps];
  int restore_writes;
  int free_count[Warps];
  logic [Banks-1:0] rf_stall = '0;
  bit done_hold = 0;

  // Backpressure on the register file and the completion stream
  always @(posedge clk) begin
    rf_wr_ready   <= ~rf_stall & 4'($urandom);
    m_done_tready <= !done_hold && (($urandom % 4) != 0);
  end

  // A warp waiting at a barrier has its BAR outstanding, so it is not idle
  always_comb begin
    for (int s = 0; s < Warps; s++) sb_idle[s] = !at_barrier[s];
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_done_tvalid && m_done_tready) begin
        beat_t beat;
        beat.tag = m_done_tdata[`CEU_DONE_TAG];
        beat.ctx = m_done_tdata[`CEU_DONE_CTX];
        beat.status = m_done_tdata[`CEU_DONE_STATUS];
        beat.slot = m_done_tdata[`CEU_DONE_SLOT];
        beat.preempted = m_done_tdata[`CEU_DONE_PREEMPTED];
        check(m_done_tdata[`CEU_DONE_RSVD] == '0, "reserved bits of a completion beat set");
        beats.push_back(beat);
      end
      if (launch_valid) begin
        check(
            ret_valid && ret_bus[`CEU_RET_SLOT] == launch_slot &&
              ret_bus[`CEU_RET_OP] == `CEU_RET_OP_LAUNCH &&
              ret_bus[`CEU_RET_RESTORE] == launch_restore,
            "launch event does not match the launch");
        live_model[launch_slot] = 1;
        launched_tag[launch_slot] = ret_bus[`CEU_RET_TAG];
        launched_restore[launch_slot] = launch_restore;
        launched_pc[launch_slot] = launch_pc;
        launched_mask[launch_slot] = launch_mask;
        launches++;
      end
      if (free_valid) begin
        live_model[free_slot] = 0;
        at_barrier[free_slot] = 0;
        free_count[free_slot]++;
        frees++;
      end
      for (int s = 0; s < Warps; s++) begin
        if (bar_release[s]) begin
          at_barrier[s] = 0;
          releases[s]++;
        end
      end
    end
  end

  // Payload of a warp from the stream: beat k of register j
  function automatic logic [127:0] payload_beat(logic [15:0] tag, int j, int k);
    return {16'hBEEF, tag, 32'(j), 32'(k), 32'h5A5A_0000 + 32'(tag)};
  endfunction

  function automatic logic [`CEU_VEC_W-1:0] restored_value(int s, int r);
    logic [`CEU_VEC_W-1:0] value = '0;
    value[3:0] = 4'(s);
    value[15:8] = 8'(r);
    value[511:480] = 32'hCAFE_0000;
    return value;
  endfunction

  // Register file contents as the accepted dispatch writes leave them
  logic [`CEU_VEC_W-1:0] shadow[bit [10:0]];
  int npayload_of[logic [15:0]];
  int contents_checked;

  // Check every register of a warp at its launch against what its packet
  // or the save image gives
  task automatic check_contents(int s, bit restored);
    int blocks;
    logic [15:0] tag;
    bit ok = 1;
    blocks = warp_blocks[s*`CEU_NBLK_W+:`CEU_NBLK_W];
    tag = warp_tag[s*16+:16];
    for (int r = 0; r < 8 * blocks; r++) begin
      logic [7:0] block;
      bit [10:0] key;
      logic [`CEU_VEC_W-1:0] expected;
      block = warp_map[8*(32*s+(r>>3))+:8];
      key   = {2'(r + s), block, 1'(r >> 2)};
      if (restored) begin
        expected = restored_value(s, r);
      end else if (npayload_of.exists(tag) && r < npayload_of[tag]) begin
        for (int k = 0; k < 4; k++) expected[128*k+:128] = payload_beat(tag, r, k);
      end else begin
        expected = '0;
      end
      if (!shadow.exists(key) || shadow[key] !== expected) begin
        if (ok) $error("[%0d] slot %0d launched with r%0d wrong", cycle, s, r);
        ok = 0;
      end
    end
    check(ok, $sformatf("register contents of slot %0d at its launch", s));
    contents_checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n && launch_valid) check_contents(launch_slot, launch_restore);
  end

  // Restored writes carry their slot and register in the data, so every
  // accepted write can be checked against the bank and row rule
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        if (rf_wr_valid[b] && rf_wr_ready[b]) begin
          logic [`CEU_VEC_W-1:0] data;
          data = rf_wr_data[b*`CEU_VEC_W+:`CEU_VEC_W];
          shadow[{2'(b), rf_wr_row[b*9+:9]}] = data;
          check(rf_wr_mask[b*16+:16] == 16'hFFFF, "dispatch write without every channel");
          check(rf_wr_bank[b*2+:2] == 2'(b), "dispatch writer on another bank");
          if (data[511:480] == 32'hCAFE_0000) begin
            int s;
            int r;
            logic [7:0] block;
            s = data[3:0];
            r = data[15:8];
            block = warp_map[8*(32*s+(r>>3))+:8];
            restore_writes++;
            check(2'(r + s) == 2'(b), $sformatf("restored r%0d of slot %0d on bank %0d", r, s, b));
            check(rf_wr_row[b*9+:9] == {block, 1'(r >> 2)}, $sformatf(
                  "restored r%0d of slot %0d to row %0d", r, s, rf_wr_row[b*9+:9]));
            check(!warp_valid[s], $sformatf("restored write to slot %0d after its launch", s));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic step(int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // Set what software and the units see of a context
  task automatic set_state(int c, logic [2:0] pst, bit kill = 0);
    logic [1:0] run;
    case (pst)
      `CEU_PST_PREEMPTING, `CEU_PST_RESUMING: run = `CEU_CTX_ENABLED;
      `CEU_PST_PREEMPTED: run = `CEU_CTX_HALTED;
      default: run = pst[1:0];
    endcase
    ctx_pstate[c*PstW+:PstW] = pst;
    ctx_state[c*2+:2] = run;
    ctx_drain_kill[c] = kill;
  endtask

  task automatic send_header(int c, bit first, int warps, int blocks, logic [15:0] tag);
    s_dispatch_tdata = '0;
    s_dispatch_tdata[`CEU_DH_CTX] = 2'(c);
    s_dispatch_tdata[`CEU_DH_FIRST] = first;
    s_dispatch_tdata[`CEU_DH_WARPS] = 5'(warps);
    s_dispatch_tdata[`CEU_DH_BLOCKS] = 6'(blocks);
    s_dispatch_tdata[`CEU_DH_PC] = 32'h1000 + 32'(tag) * 16;
    s_dispatch_tdata[`CEU_DH_MASK] = 16'hFFFF;
    s_dispatch_tdata[`CEU_DH_TAG] = tag;
    s_dispatch_tlast = 1'b1;
    s_dispatch_tvalid = 1'b1;
    do @(posedge clk); while (!s_dispatch_tready);
    #1;
    s_dispatch_tvalid = 1'b0;
  endtask

  // Send a packet with its payload, every beat held until it is taken
  task automatic send_packet(int c, bit first, int warps, int blocks, logic [15:0] tag,
                             int npayload);
    npayload_of[tag] = npayload;
    s_dispatch_tdata = '0;
    s_dispatch_tdata[`CEU_DH_CTX] = 2'(c);
    s_dispatch_tdata[`CEU_DH_FIRST] = first;
    s_dispatch_tdata[`CEU_DH_WARPS] = 5'(warps);
    s_dispatch_tdata[`CEU_DH_BLOCKS] = 6'(blocks);
    s_dispatch_tdata[`CEU_DH_NPAYLOAD] = 8'(npayload);
    s_dispatch_tdata[`CEU_DH_PC] = 32'h1000 + 32'(tag) * 16;
    s_dispatch_tdata[`CEU_DH_MASK] = 16'hFFFF;
    s_dispatch_tdata[`CEU_DH_TAG] = tag;
    s_dispatch_tlast = npayload == 0;
    s_dispatch_tvalid = 1'b1;
    do @(posedge clk); while (!s_dispatch_tready);
    #1;
    for (int j = 0; j < npayload; j++) begin
      for (int k = 0; k < 4; k++) begin
        s_dispatch_tdata = payload_beat(tag, j, k);
        s_dispatch_tlast = (j == npayload - 1) && (k == 3);
        do @(posedge clk); while (!s_dispatch_tready);
        #1;
      end
    end
    s_dispatch_tvalid = 1'b0;
    s_dispatch_tlast  = 1'b0;
  endtask

  task automatic wait_for(string what, ref bit flag);
    int n = 0;
    while (!flag && n < Timeout) begin
      step();
      n++;
    end
    check(flag, {"timed out waiting for ", what});
  endtask

  task automatic wait_launches(int count);
    int n = 0;
    while (launches < count && n < Timeout) begin
      step();
      n++;
    end
    check(launches >= count, $sformatf("%0d launches seen, %0d expected", launches, count));
  endtask

  task automatic wait_frees(int count);
    int n = 0;
    while (frees < count && n < Timeout) begin
      step();
      n++;
    end
    check(frees >= count, $sformatf("%0d frees seen, %0d expected", frees, count));
  endtask

  task automatic wait_beats(int count);
    int n = 0;
    while (beats.size() < count && n < Timeout) begin
      step();
      n++;
    end
    check(beats.size() >= count, $sformatf("%0d beats seen, %0d expected", beats.size(), count));
  endtask

  task automatic arrive(int s);
    bar_arrive_valid = 1'b1;
    bar_arrive_slot = 4'(s);
    at_barrier[s] = 1;
    step();
    bar_arrive_valid = 1'b0;
  endtask

  task automatic end_warp(int s);
    exit_valid = 1'b1;
    exit_slot  = 4'(s);
    step();
    exit_valid = 1'b0;
  endtask

  task automatic pulse_withdraw(int c);
    bar_withdraw[c] = 1'b1;
    step();
    bar_withdraw[c] = 1'b0;
  endtask

  task automatic pulse_save_done(int c);
    cs_save_done[c] = 1'b1;
    step();
    cs_save_done[c] = 1'b0;
  endtask

  task automatic reserve(int c, int warps, int blocks);
    rs_resv_valid = 1'b1;
    rs_resv_ctx = 2'(c);
    rs_resv_warps = 5'(warps);
    rs_resv_blocks = 9'(blocks);
    do @(posedge clk); while (!rs_resv_ready);
    #1;
    rs_resv_valid = 1'b0;
  endtask

  // Place one warp and return its slot
  task automatic place(int c, int blocks, bit first, int wg_warps, output int slot);
    int n = 0;
    rs_place_valid = 1'b1;
    rs_place_ctx = 2'(c);
    rs_place_blocks = 6'(blocks);
    rs_place_first = first;
    rs_place_wg_warps = 5'(wg_warps);
    do @(posedge clk); while (!rs_place_ready);
    #1;
    rs_place_valid = 1'b0;
    while (!rs_slot_valid && n < 8) begin
      step();
      n++;
    end
    check(rs_slot_valid, "no slot answered a placement");
    slot = rs_slot;
  endtask

  // Write every register of a placed warp, in register order
  task automatic restore_registers(int slot, int blocks);
    for (int r = 0; r < 8 * blocks; r++) begin
      rs_reg_valid = 1'b1;
      rs_reg_slot  = 4'(slot);
      rs_reg_index = 8'(r);
      rs_reg_data  = restored_value(slot, r);
      do @(posedge clk); while (!rs_reg_ready);
      #1;
    end
    rs_reg_valid = 1'b0;
  endtask

  // Write one restored register
  task automatic write_register(int slot, int r);
    rs_reg_valid = 1'b1;
    rs_reg_slot  = 4'(slot);
    rs_reg_index = 8'(r);
    rs_reg_data  = restored_value(slot, r);
    do @(posedge clk); while (!rs_reg_ready);
    #1;
    rs_reg_valid = 1'b0;
  endtask

  task automatic launch_restored(int slot, logic [31:0] pc, logic [15:0] mask, logic [15:0] tag);
    rs_launch_valid = 1'b1;
    rs_launch_slot = 4'(slot);
    rs_launch_pc = pc;
    rs_launch_mask = mask;
    rs_launch_tag = tag;
    do @(posedge clk); while (!rs_launch_ready);
    #1;
    rs_launch_valid = 1'b0;
  endtask

  // Find the beats of a context and check their fields
  function automatic int count_beats(int c, logic [1:0] status, bit preempted);
    int n = 0;
    foreach (beats[i])
    if (beats[i].ctx == 2'(c) && beats[i].status == status && beats[i].preempted == preempted) n++;
    return n;
  endfunction

  function automatic bit has_beat(logic [15:0] tag, logic [1:0] status, bit preempted);
    foreach (beats[i])
    if (beats[i].tag == tag && beats[i].status == status && beats[i].preempted == preempted)
      return 1;
    return 0;
  endfunction

  function automatic int slots_of(int c);
    int n = 0;
    for (int s = 0; s < Warps; s++) if (warp_valid[s] && warp_ctx[2*s+:2] == 2'(c)) n++;
    return n;
  endfunction

  function automatic int find_slot(logic [15:0] tag);
    for (int s = 0; s < Warps; s++) if (live_model[s] && launched_tag[s] == tag) return s;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  int slot_of_tag[logic [15:0]];
  int restored_slots[$];

  // Preempt a context with a workgroup open and two warps at a barrier
  task automatic scenario_preempt();
    int base;
    int s;
    bit quiet;
    $display("tb_ceu_dispatch: preempt with an open workgroup and barrier waiters");
    base = launches;

    // Workgroup A of three warps of two blocks
    send_header(0, 1, 3, 2, 16'h0A00);
    send_header(0, 0, 0, 0, 16'h0A01);
    send_header(0, 0, 0, 0, 16'h0A02);
    wait_launches(base + 3);
    for (int t = 0; t < 3; t++) slot_of_tag[16'h0A00+t] = find_slot(16'h0A00 + 16'(t));
    arrive(slot_of_tag[16'h0A00]);
    arrive(slot_of_tag[16'h0A01]);
    step(10);
    check(!at_barrier[slot_of_tag[16'h0A00]] == 0, "barrier released before its last arrival");

    // Workgroup B opens, then PREEMPT: it must be completed
    // The PREEMPT takes effect in the cycle in which the header is placed
    send_header(0, 1, 2, 1, 16'h0B00);
    while (!u_dut.hdr_place) #1;
    @(posedge clk);
    #1;
    set_state(0, `CEU_PST_PREEMPTING);
    step(3);
    check(!disp_quiet[0], "context quiet while its workgroup is open");
    send_header(0, 0, 0, 0, 16'h0B01);
    wait_launches(base + 5);
    slot_of_tag[16'h0B00] = find_slot(16'h0B00);
    slot_of_tag[16'h0B01] = find_slot(16'h0B01);
    check(slot_of_tag[16'h0B01] >= 0, "second warp of the open workgroup not launched");

    // A new workgroup of the context is dropped
    send_header(0, 1, 1, 1, 16'h0C00);
    wait_beats(1);
    check(has_beat(16'h0C00, `CEU_DONE_DROPPED, 0), "header in PREEMPTING not dropped");
    step(4);
    check(disp_quiet[0], "context not quiet after its workgroup completed");

    // Withdraw the arrivals: the barrier must not open on the last arrival
    pulse_withdraw(0);
    step(20);
    check(at_barrier[slot_of_tag[16'h0A00]] && at_barrier[slot_of_tag[16'h0A01]],
          "withdrawn warps released");

    // Save done frees all five with PREEMPTED beats, without sb_idle
    pulse_save_done(0);
    wait_beats(6);
    step(20);
    check(count_beats(0, `CEU_DONE_OK, 1) == 5, $sformatf(
          "%0d PREEMPTED beats for context 0, 5 expected", count_beats(0, `CEU_DONE_OK, 1)));
    foreach (slot_of_tag[tag]) begin
      check(has_beat(tag, `CEU_DONE_OK, 1), $sformatf("no PREEMPTED beat for tag %h", tag));
    end
    check(!ctx_live[0], "context live after its save");
    check(slots_of(0) == 0, "warps of the saved context still valid");
    check(u_dut.retire_pulse == 0, "retire pulse for a saved warp");
    set_state(0, `CEU_PST_PREEMPTED);
    step(2);
    check(ctx_headroom_warps[0+:5] == 5'd16, "headroom not restored after the save");
    beats.delete();
  endtask

  // Kill in PREEMPTING after the withdrawal: the withdrawn waiter is released
  task automatic scenario_kill_preempting();
    int s0;
    int s1;
    int base;
    $display("tb_ceu_dispatch: kill in PREEMPTING after the withdrawal");
    base = launches;
    set_state(2, `CEU_PST_ENABLED);
    step();
    send_header(2, 1, 2, 1, 16'h2A00);
    send_header(2, 0, 0, 0, 16'h2A01);
    wait_launches(base + 2);
    s0 = find_slot(16'h2A00);
    s1 = find_slot(16'h2A01);
    arrive(s0);
    set_state(2, `CEU_PST_PREEMPTING);
    step(4);
    pulse_withdraw(2);
    step(10);
    check(at_barrier[s0] && releases[s0] == 0, "withdrawn warp released before the drain");
    set_state(2, `CEU_PST_DRAINING, 1);
    wait_beats(2);
    step(10);
    check(releases[s0] == 1, "withdrawn warp not released by the drain");
    check(has_beat(16'h2A00, `CEU_DONE_KILLED, 0) && has_beat(16'h2A01, `CEU_DONE_KILLED, 0),
          "killed warps without KILLED beats");
    check(!ctx_live[2], "killed context still live");
    set_state(2, `CEU_PST_HALTED);
    beats.delete();
  endtask

  // The resume waits for room, claims ahead of the stream and restores
  task automatic scenario_resume();
    int base;
    int c2_slots[$];
    int placed[5];
    int blocks_of[5];
    $display("tb_ceu_dispatch: resume claims ahead of the stream");

    // Fill the slots: twelve warps of context 1, four of context 2
    set_state(1, `CEU_PST_ENABLED);
    set_state(2, `CEU_PST_ENABLED);
    step();
    base = launches;
    for (int w = 0; w < 12; w++) send_header(1, 1, 1, 1, 16'h1000 + 16'(w));
    for (int w = 0; w < 4; w++) send_header(2, 1, 1, 1, 16'h2000 + 16'(w));
    wait_launches(base + 16);
    for (int w = 0; w < 4; w++) c2_slots.push_back(find_slot(16'h2000 + 16'(w)));

    // Resume context 0: three warps of two blocks and two of one block
    set_state(0, `CEU_PST_RESUMING);
    step();
    reserve(0, 5, 8);
    step(5);
    check(!rs_resv_whole[0], "reservation whole with no free slot");

    // A warp of context 2 ends and a header of it waits: the claim wins
    send_header(2, 1, 1, 1, 16'h2100);
    end_warp(c2_slots[0]);
    end_warp(c2_slots[1]);
    step(30);
    check(find_slot(16'h2100) < 0, "stream took a slot that the resume needs");
    check(!rs_resv_whole[0], "reservation whole too early");
    check(ctx_headroom_warps[2*5+:5] == 5'd0, "headroom of another context shows claimed slots");
    check(ctx_headroom_warps[0+:5] == 5'd0, "headroom of the resuming context above zero");
    end_warp(c2_slots[2]);
    end_warp(c2_slots[3]);
    step(30);
    check(find_slot(16'h2100) < 0, "stream took a slot that the resume needs");

    // Preempt context 1 to make room
    set_state(1, `CEU_PST_PREEMPTING);
    step(4);
    pulse_withdraw(1);
    step(2);
    pulse_save_done(1);
    wait_frees(base == 0 ? 0 : 0);
    begin
      int n = 0;
      while (!rs_resv_whole[0] && n < Timeout) begin
        step();
        n++;
      end
    end
    check(rs_resv_whole[0], "reservation not whole after the save freed slots");
    step(40);
    set_state(1, `CEU_PST_PREEMPTED);
    check(count_beats(1, `CEU_DONE_OK, 1) == 12, "context 1 not saved whole");
    check(find_slot(16'h2100) >= 0, "held header not placed after the reservation");
    check(ctx_headroom_warps[2*5+:5] == 5'd16 - 5'd5 - 5'd1, $sformatf(
          "headroom %0d with five slots claimed and one live", ctx_headroom_warps[2*5+:5]));

    // Place, write and launch the five warps
    blocks_of = '{2, 2, 2, 1, 1};
    for (int k = 0; k < 5; k++) begin
      place(0, blocks_of[k], k == 0 || k == 3, (k < 3) ? 3 : 2, placed[k]);
      check(!warp_valid[placed[k]], "placed warp valid before its launch");
      for (int j = 0; j < k; j++) check(placed[j] != placed[k], "two warps placed in one slot");
    end
    check(
        warp_wg[placed[0]*4+:4] == warp_wg[placed[1]*4+:4] &&
          warp_wg[placed[0]*4+:4] == warp_wg[placed[2]*4+:4] &&
          warp_wg[placed[3]*4+:4] == warp_wg[placed[4]*4+:4] &&
          warp_wg[placed[0]*4+:4] != warp_wg[placed[3]*4+:4] &&
          warp_wg[placed[0]*4+:4] != warp_wg[find_slot(
        16'h2100)*4+:4], "restored workgroups do not have barriers of their own");
    base = launches;
    for (int k = 0; k < 5; k++) begin
      restore_registers(placed[k], blocks_of[k]);
      launch_restored(placed[k], 32'h8000 + 32'(k) * 16, 16'h00FF, 16'h0E00 + 16'(k));
    end
    wait_launches(base + 5);
    for (int k = 0; k < 5; k++) begin
      check(
          launched_restore[placed[k]] && launched_tag[placed[k]] == 16'h0E00 + 16'(k) &&
            launched_pc[placed[k]] == 32'h8000 + 32'(k) * 16 &&
            launched_mask[placed[k]] == 16'h00FF,
          $sformatf("restored launch %0d wrong", k));
      check(warp_tag[placed[k]*16+:16] == 16'h0E00 + 16'(k), "warp table tag not from the image");
    end
    check(restore_writes == 8 * 8, $sformatf("%0d restored writes, 64 expected", restore_writes));
    check(!launched_restore[find_slot(16'h2100)], "stream launch marked restored");
    set_state(0, `CEU_PST_ENABLED);

    // The restored barrier starts with no arrival
    arrive(placed[0]);
    arrive(placed[1]);
    step(10);
    check(releases[placed[0]] == 0, "restored barrier opened early");
    arrive(placed[2]);
    step(4);
    check(releases[placed[0]] == 1 && releases[placed[1]] == 1 && releases[placed[2]] == 1,
          "restored barrier did not open on its last arrival");

    // Restored warps end as ordinary warps
    beats.delete();
    for (int k = 0; k < 5; k++) end_warp(placed[k]);
    wait_beats(5);
    step(10);
    for (int k = 0; k < 5; k++)
      check(has_beat(16'h0E00 + 16'(k), `CEU_DONE_OK, 0), "restored warp without its final beat");
    beats.delete();
  endtask

  // Kill in RESUMING: the unlaunched warp is freed without a beat
  task automatic scenario_kill_resuming();
    int s0;
    int s1;
    int base_frees;
    $display("tb_ceu_dispatch: kill in RESUMING with a placed warp not launched");
    set_state(3, `CEU_PST_RESUMING);
    step();
    reserve(3, 2, 4);
    step(3);
    check(rs_resv_whole[3], "reservation not whole with room free");
    place(3, 2, 1, 2, s0);
    place(3, 2, 0, 2, s1);
    restore_registers(s0, 2);
    launch_restored(s0, 32'h9000, 16'hFFFF, 16'h3E00);
    step(8);
    check(warp_valid[s0] && !warp_valid[s1], "launch state of the restored warps");
    base_frees = free_count[s1];
    set_state(3, `CEU_PST_DRAINING, 1);
    wait_beats(1);
    step(40);
    check(has_beat(16'h3E00, `CEU_DONE_KILLED, 0), "launched restored warp not killed");
    check(beats.size() == 1, $sformatf("%0d beats, only the launched warp has one", beats.size()));
    check(free_count[s1] == base_frees + 1, "unlaunched warp not freed");
    check(!ctx_live[3] && !rs_resv_whole[3], "killed resume still holds its warps");
    check(u_dut.u_resv.claim_warps_reg[3] == 0, "claim kept after the kill");
    set_state(3, `CEU_PST_HALTED);
    beats.delete();
  endtask

  // Two resumes wait: the older claims everything before the younger
  task automatic scenario_two_resumes();
    int base;
    int fill [$];
    $display("tb_ceu_dispatch: two resumes in arrival order");
    set_state(2, `CEU_PST_ENABLED);
    step();
    base = launches;
    for (int w = 0; w < 14; w++) send_header(2, 1, 1, 1, 16'h2200 + 16'(w));
    wait_launches(base + 14);
    for (int w = 0; w < 14; w++) fill.push_back(find_slot(16'h2200 + 16'(w)));
    set_state(1, `CEU_PST_RESUMING);
    set_state(3, `CEU_PST_RESUMING);
    step();
    reserve(1, 6, 6);
    reserve(3, 1, 1);
    step(5);
    check(!rs_resv_whole[1] && !rs_resv_whole[3], "a reservation whole without room");
    check(u_dut.u_resv.claim_warps_reg[3] == 0, "younger resume claimed ahead of the older");
    for (int w = 0; w < 6; w++) begin
      end_warp(fill[w]);
      step(6);
      check(!rs_resv_whole[3] || rs_resv_whole[1], "younger resume whole before the older");
    end
    step(20);
    check(rs_resv_whole[1], "older reservation not whole");
    check(rs_resv_whole[3], "younger reservation not whole once the older is");
    set_state(1, `CEU_PST_HALTED);
    set_state(3, `CEU_PST_HALTED);
    step(4);
    check(u_dut.u_resv.claim_warps_reg[1] == 0 && u_dut.u_resv.claim_warps_reg[3] == 0,
          "claims kept after the resumes ended");
    beats.delete();
  endtask

  // End every live warp and wait for the slots to empty
  task automatic end_all();
    int n = 0;
    for (int s = 0; s < Warps; s++) if (live_model[s]) end_warp(s);
    while (u_dut.slot_busy_reg != '0 && n < Timeout) begin
      step();
      n++;
    end
    check(u_dut.slot_busy_reg == '0, "slots still taken after every warp ended");
    beats.delete();
  endtask

  // A restore and warps from the stream share the register writers
  task automatic scenario_shared_writers();
    int base;
    int placed[3];
    $display("tb_ceu_dispatch: restore beside payload from the stream");
    end_all();
    base = launches;
    set_state(2, `CEU_PST_ENABLED);
    set_state(3, `CEU_PST_RESUMING);
    step();
    reserve(3, 3, 12);
    step(3);
    check(rs_resv_whole[3], "reservation not whole with room free");
    fork
      begin
        for (int w = 0; w < 6; w++) send_packet(2, 1, 1, 2, 16'h2300 + 16'(w), 12);
      end
      begin
        for (int k = 0; k < 3; k++) place(3, 4, k == 0, 3, placed[k]);
        for (int k = 0; k < 3; k++) begin
          restore_registers(placed[k], 4);
          launch_restored(placed[k], 32'hA000, 16'hFFFF, 16'h3F00 + 16'(k));
        end
      end
    join
    wait_launches(base + 9);
    check(contents_checked >= 9, "launched warps without a contents check");
    set_state(3, `CEU_PST_ENABLED);

    end_all();
  endtask

  // A launch waits for restored writes held back by the register file, and
  // a kill while a placed warp still takes its blocks frees them all
  task automatic scenario_stalls();
    int s0;
    int sx;
    int s1;
    int base;
    int base_frees;
    int stalled;
    int rx;
    $display("tb_ceu_dispatch: launch behind stalled writes, kill while blocks are taken");
    end_all();
    set_state(1, `CEU_PST_RESUMING);
    step();
    reserve(1, 3, 35);
    step(3);
    place(1, 2, 1, 1, s0);
    place(1, 1, 1, 1, sx);

    // Write all but r15 of the first warp and all but one register of the
    // second on the bank of r15, and let the register file take them
    stalled = (15 + s0) % 4;
    rx = (stalled - sx + 8) % 4;
    for (int r = 0; r < 15; r++) write_register(s0, r);
    for (int r = 0; r < 8; r++) if (r != rx) write_register(sx, r);
    step(20);

    // Hold that bank back: the second warp's register waits in its writer
    // and r15 of the first in the buffer, with no other write of its slot
    rf_stall = 4'b0001 << stalled;
    write_register(sx, rx);
    step(3);
    write_register(s0, 15);
    base = launches;
    fork
      launch_restored(s0, 32'hB000, 16'h0F0F, 16'h1F00);
      step(30);
    join
    check(launches == base, "restored warp launched while its last write waits in the buffer");
    rf_stall = '0;
    wait_launches(base + 1);
    check(launched_restore[s0] && launched_tag[s0] == 16'h1F00, "launch after the stall");
    launch_restored(sx, 32'hB100, 16'h00F0, 16'h1F01);
    wait_launches(base + 2);
    end_warp(sx);
    wait_beats(1);
    beats.delete();

    // Kill while the second warp still takes its 32 blocks
    place(1, 32, 1, 1, s1);
    base_frees = free_count[s1];
    set_state(1, `CEU_PST_DRAINING, 1);
    wait_beats(1);
    step(80);
    check(free_count[s1] == base_frees + 1, "warp killed while taking blocks not freed");
    check(has_beat(16'h1F00, `CEU_DONE_KILLED, 0) && beats.size() == 1,
          "only the launched warp has a beat");
    check(u_dut.slot_busy_reg == '0 && !ctx_live[1], "slots left after the kill");
    set_state(1, `CEU_PST_HALTED);
    beats.delete();
  endtask

  // Hold the completion stream until the context's slots are free, then
  // let it go and end the drain or save as the control block does, in the
  // first cycle in which ctx_live is low
  task automatic hold_then_end(int c, logic [15:0] tags[$], logic [1:0] status[$],
                               bit preempted, logic [2:0] final_state);
    int n = 0;
    bit live_kept = 1;
    while (!(m_done_tvalid && m_done_tdata[`CEU_DONE_TAG] == tags[0]) && n < Timeout) begin
      step();
      n++;
    end
    check(m_done_tvalid && m_done_tdata[`CEU_DONE_TAG] == tags[0],
          $sformatf("beat of tag %h not presented", tags[0]));
    n = 0;
    while (slots_of(c) > tags.size() - 1 && n < Timeout) begin
      step();
      n++;
    end
    for (int k = 0; k < 20; k++) begin
      live_kept &= ctx_live[c];
      step();
    end
    check(live_kept, $sformatf("context %0d not live while its beat waits", c));
    check(m_done_tvalid && beats.size() == 0, "beat taken while the stream was held");

    // Release the stream and end the drain or save once the context is idle
    done_hold = 0;
    n = 0;
    while (ctx_live[c] && n < Timeout) begin
      step();
      n++;
    end
    check(!ctx_live[c], $sformatf("context %0d still live after its beats were taken", c));
    foreach (tags[k]) begin
      check(has_beat(tags[k], status[k], preempted && k == 0), $sformatf(
            "beat of tag %h not taken before the context went idle", tags[k]));
    end
    check(beats.size() == tags.size(), $sformatf(
          "%0d beats before the context went idle, %0d expected", beats.size(), tags.size()));
    set_state(c, final_state);
    step(20);
    check(beats.size() == tags.size(), "beat of the context after its kill-done or save");
    beats.delete();
  endtask

  // A beat that waits at the port keeps its context live, so the control
  // block sets kill-done or PREEMPTED only after every beat is taken
  task automatic scenario_beat_waits();
    int base;
    int s0;
    int s1;
    $display("tb_ceu_dispatch: kill-done and PREEMPTED wait for the context's beats");
    end_all();
    set_state(2, `CEU_PST_ENABLED);
    step();

    // Preempt with the saved warp's beat held
    base = launches;
    send_header(2, 1, 1, 2, 16'h2400);
    wait_launches(base + 1);
    done_hold = 1;
    step(2);
    set_state(2, `CEU_PST_PREEMPTING);
    step(4);
    pulse_withdraw(2);
    pulse_save_done(2);
    hold_then_end(2, '{16'h2400}, '{`CEU_DONE_OK}, 1, `CEU_PST_PREEMPTED);

    // Kill with the killed warp's beat held
    set_state(2, `CEU_PST_ENABLED);
    step();
    base = launches;
    send_header(2, 1, 1, 1, 16'h2401);
    wait_launches(base + 1);
    done_hold = 1;
    step(2);
    set_state(2, `CEU_PST_DRAINING, 1);
    hold_then_end(2, '{16'h2401}, '{`CEU_DONE_KILLED}, 0, `CEU_PST_HALTED);

    // Fault with an ended warp's beat held and a faulted warp behind it
    set_state(2, `CEU_PST_ENABLED);
    step();
    base = launches;
    send_header(2, 1, 1, 1, 16'h2402);
    send_header(2, 1, 1, 1, 16'h2403);
    wait_launches(base + 2);
    s0 = find_slot(16'h2402);
    s1 = find_slot(16'h2403);
    check(s0 >= 0 && s1 >= 0, "warps of the fault case not launched");
    done_hold = 1;
    step(2);
    end_warp(s0);
    step(4);
    set_state(2, `CEU_PST_DRAINING, 0);
    hold_then_end(2, '{16'h2402, 16'h2403}, '{`CEU_DONE_OK, `CEU_DONE_FAULTED}, 0,
                  `CEU_PST_HALTED);
    set_state(2, `CEU_PST_ENABLED);
    step();
  endtask

  // Reset in the middle of a restore abandons it
  task automatic scenario_reset();
    int s0;
    int s1;
    int base;
    $display("tb_ceu_dispatch: reset in the middle of a restore");
    set_state(1, `CEU_PST_RESUMING);
    step();
    reserve(1, 2, 8);
    step(3);
    place(1, 4, 1, 2, s0);
    place(1, 4, 0, 2, s1);
    fork
      restore_registers(s0, 4);
      begin
        step(5);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    rs_reg_valid = 1'b0;
    for (int c = 0; c < Ctxs; c++) set_state(c, `CEU_PST_DISABLED);
    foreach (at_barrier[s]) at_barrier[s] = 0;
    foreach (live_model[s]) live_model[s] = 0;
    step(3);
    rst_n = 1'b1;
    check(
        !s_dispatch_tready && !rs_resv_ready && !rs_place_ready && !rs_reg_ready &&
          !rs_launch_ready,
        "a port ready while its logic is in reset");
    step();
    check(warp_valid == '0 && ctx_live == '0 && rs_resv_whole == '0 && !m_done_tvalid,
          "state left after the reset");
    check(u_dut.slot_busy_reg == '0 && u_dut.u_resv.claim_warps_reg[1] == 0,
          "slots or claims left after the reset");

    // The first transfer after the reset is accepted normally
    base = launches;
    set_state(0, `CEU_PST_ENABLED);
    send_packet(0, 1, 1, 1, 16'h0F00, 2);
    wait_launches(base + 1);
    end_warp(find_slot(16'h0F00));
    wait_beats(1);
    check(has_beat(16'h0F00, `CEU_DONE_OK, 0), "warp after the reset without its beat");
    beats.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  string seed_name;
  int unsigned seed_value;

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "dispatch_preempt";
    seed_value = 32'h811C9DC5;
    foreach (seed_name[i]) seed_value = (seed_value ^ seed_name[i]) * 32'h0100_0193;
    void'($urandom(seed_value));
    $display("tb_ceu_dispatch: seed %s (%0d)", seed_name, seed_value);

    s_dispatch_tvalid = 0;
    s_dispatch_tdata  = '0;
    s_dispatch_tlast  = 0;
    for (int c = 0; c < Ctxs; c++) begin
      cfg_quota_warps[c*5+:5]  = 5'd16;
      cfg_quota_blocks[c*9+:9] = 9'd256;
      set_state(c, `CEU_PST_DISABLED);
    end
    set_state(0, `CEU_PST_ENABLED);
    bar_arrive_valid = 0;
    bar_arrive_slot = '0;
    bar_withdraw = '0;
    exit_valid = 0;
    exit_slot = '0;
    cs_save_done = '0;
    rs_resv_valid = 0;
    rs_resv_ctx = '0;
    rs_resv_warps = '0;
    rs_resv_blocks = '0;
    rs_place_valid = 0;
    rs_place_ctx = '0;
    rs_place_blocks = '0;
    rs_place_first = 0;
    rs_place_wg_warps = '0;
    rs_reg_valid = 0;
    rs_reg_slot = '0;
    rs_reg_index = '0;
    rs_reg_data = '0;
    rs_launch_valid = 0;
    rs_launch_slot = '0;
    rs_launch_pc = '0;
    rs_launch_mask = '0;
    rs_launch_tag = '0;
    foreach (at_barrier[s]) at_barrier[s] = 0;

    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    step(3);

    scenario_preempt();
    scenario_kill_preempting();
    scenario_resume();
    scenario_kill_resuming();
    scenario_two_resumes();
    scenario_shared_writers();
    scenario_stalls();
    scenario_beat_waits();
    scenario_reset();

    $display("tb_ceu_dispatch: %0d launches with their registers checked, %0d restored writes",
             contents_checked, restore_writes);
    $display("tb_ceu_dispatch: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2000000;
    $error("tb_ceu_dispatch: watchdog");
    $display("tb_ceu_dispatch: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
