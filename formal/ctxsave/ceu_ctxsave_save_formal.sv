// Save stream proof harness

`include "ceu_defs.vh"

module ceu_ctxsave_save_formal #(
    parameter int Warps = 2,
    parameter int Tags = 4,
    parameter int TagIndexW = 2,
    // Pool of register blocks shared by the saved warps
    parameter int Blocks = 2,
    // Neighbour bounds in cycles
    parameter int StReadyBound = 2,
    parameter int StDoneBound = 2,
    parameter int GrantBound = 2,
    parameter int CmdReadyBound = 2,
    parameter int RspBound = 4,
    // Proved bounds in cycles
    parameter int JobBound = 160,
    parameter int StopBound = 11
) (
    input logic                                          clk,
    input logic                                          start,
    input logic [                          `CEU_CTX_W-1:0] start_ctx,
    input logic [                     `CEU_AXI_ADDR_W-1:0] start_base,
    input logic                                          stop,
    input logic [                               Warps-1:0] warp_valid,
    input logic [                    Warps*`CEU_CTX_W-1:0] warp_ctx,
    input logic [                   Warps*`CEU_NBLK_W-1:0] warp_blocks,
    input logic [Warps*`CEU_MAP_ENTRIES*`CEU_BLOCK_W-1:0] warp_map,
    input logic [                            Warps*16-1:0] warp_tag,
    input logic [                             Warps*4-1:0] warp_wg,
    input logic [                               Warps-1:0] head_valid,
    input logic [                     Warps*`CEU_PC_W-1:0] head_pc,
    input logic [                     Warps*`CEU_PC_W-1:0] warp_pc,
    input logic                                          st_rd_ready,
    input logic                                          st_rd_done,
    input logic                                          sv_rd_gnt,
    input logic                                          cs_wr_cmd_ready,
    input logic                                          cs_wr_rsp_valid,
    input logic [                      `CEU_AXI_TAG_W-1:0] cs_wr_rsp_tag,
    input logic [                                     1:0] cs_wr_rsp_resp
);

  localparam int NblkW = `CEU_NBLK_W;
  localparam int AddrW = `CEU_AXI_ADDR_W;
  localparam int LineW = 12;
  localparam int MaxLines = 1 + 2 * Warps + 8 * Blocks;

  // Hold reset for the first cycle and check from the next
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  logic                         job_end;
  logic                         job_ok;
  logic [`CEU_SAVE_BYTES_W-1:0] job_bytes;
  logic                         busy;
  logic                         fault_valid;
  logic [      `CEU_FREP_W-1:0] fault_report;
  logic                         st_rd_valid;
  logic [      `CEU_SLOT_W-1:0] st_rd_slot;
  logic                         sv_rd_req;
  logic [                  1:0] sv_rd_bank;
  logic [       `CEU_ROW_W-1:0] sv_rd_row;
  logic                         cs_wr_cmd_valid;
  logic [   `CEU_AXI_TAG_W-1:0] cs_wr_cmd_tag;
  logic [             AddrW-1:0] cs_wr_cmd_addr;
  logic [      `CEU_LINE_W-1:0] cs_wr_cmd_data;
  logic [       `CEU_CTX_W-1:0] cs_wr_cmd_ctx;

  ceu_ctxsave_save #(
      .WARPS      (Warps),
      .TAGS       (Tags),
      .TAG_INDEX_W(TagIndexW)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .start_ctx      (start_ctx),
      .start_base     (start_base),
      .stop           (stop),
      .job_end        (job_end),
      .job_ok         (job_ok),
      .job_bytes      (job_bytes),
      .busy           (busy),
      .fault_valid    (fault_valid),
      .fault_report   (fault_report),
      .warp_valid     (warp_valid),
      .warp_ctx       (warp_ctx),
      .warp_blocks    (warp_blocks),
      .warp_map       (warp_map),
      .warp_tag       (warp_tag),
      .warp_wg        (warp_wg),
      .head_valid     (head_valid),
      .head_pc        (head_pc),
      .warp_pc        (warp_pc),
      .st_rd_valid    (st_rd_valid),
      .st_rd_ready    (st_rd_ready),
      .st_rd_slot     (st_rd_slot),
      .st_rd_done     (st_rd_done),
      .st_active      ('0),
      .st_preds       ('0),
      .st_depth       ('0),
      .st_loop        ('0),
      .st_else        ('0),
      .st_entry       ('0),
      .st_other       ('0),
      .st_bar         (1'b0),
      .st_bar_pc      ('0),
      .sv_rd_req      (sv_rd_req),
      .sv_rd_bank     (sv_rd_bank),
      .sv_rd_row      (sv_rd_row),
      .sv_rd_gnt      (sv_rd_gnt),
      .rf_rd_data     ('0),
      .cs_wr_cmd_valid(cs_wr_cmd_valid),
      .cs_wr_cmd_ready(cs_wr_cmd_ready),
      .cs_wr_cmd_tag  (cs_wr_cmd_tag),
      .cs_wr_cmd_addr (cs_wr_cmd_addr),
      .cs_wr_cmd_data (cs_wr_cmd_data),
      .cs_wr_cmd_ctx  (cs_wr_cmd_ctx),
      .cs_wr_rsp_valid(cs_wr_rsp_valid),
      .cs_wr_rsp_tag  (cs_wr_rsp_tag),
      .cs_wr_rsp_resp (cs_wr_rsp_resp)
  );

  // ---------------------------------------------------------------------
  // Job and its image
  // ---------------------------------------------------------------------

  logic [Warps-1:0] start_live;
  logic [5:0] start_count;
  logic [8:0] start_blocks;

  always_comb begin
    start_count  = '0;
    start_blocks = '0;
    for (int w = 0; w < Warps; w++) begin
      start_live[w] = warp_valid[w] && warp_ctx[`CEU_CTX_W*w+:`CEU_CTX_W] == start_ctx;
      if (start_live[w]) begin
        start_count  = start_count + 1'b1;
        start_blocks = start_blocks + 9'(warp_blocks[NblkW*w+:NblkW]);
      end
    end
  end

  // The engine starts only when idle, on a line-aligned base, and the
  // context's warps hold at most the pool's blocks
  always_comb begin
    if (start) begin
      assume (!dut.active_reg);
      assume (start_base[5:0] == 6'd0);
      assume (start_blocks <= 9'(Blocks));
    end
  end

  logic [Warps-1:0] job_live;
  logic [LineW-1:0] job_lines;
  logic [AddrW-1:0] job_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_live  <= '0;
      job_lines <= '0;
      job_base  <= '0;
    end else if (start) begin
      job_live  <= start_live;
      job_lines <= LineW'(1) + LineW'(2 * start_count) + LineW'(8 * start_blocks);
      job_base  <= start_base;
    end
  end

  // The context's warps keep their table entries while the job runs
  logic [Warps*NblkW-1:0] blocks_prev;
  logic [    Warps*4-1:0] wg_prev;

  always_ff @(posedge clk) begin
    blocks_prev <= warp_blocks;
    wg_prev     <= warp_wg;
  end

  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      if (dut.active_reg && !start && job_live[w]) begin
        assume (warp_blocks[NblkW*w+:NblkW] == blocks_prev[NblkW*w+:NblkW]);
        assume (warp_wg[4*w+:4] == wg_prev[4*w+:4]);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Neighbours
  // ---------------------------------------------------------------------

  // SIMT control takes a read within its bound and answers it within its
  // bound, once per read
  logic [3:0] st_ready_wait;
  logic [3:0] st_done_wait;
  logic       st_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st_ready_wait <= '0;
      st_done_wait  <= '0;
      st_pending    <= 1'b0;
    end else begin
      st_ready_wait <= (st_rd_valid && !st_rd_ready) ? st_ready_wait + 1'b1 : '0;
      if (st_rd_valid && st_rd_ready) begin
        st_pending   <= 1'b1;
        st_done_wait <= '0;
      end else if (st_rd_done) begin
        st_pending   <= 1'b0;
        st_done_wait <= '0;
      end else if (st_pending) begin
        st_done_wait <= st_done_wait + 1'b1;
      end
    end
  end

  always_comb begin
    if (st_rd_valid && st_ready_wait == 4'(StReadyBound)) assume (st_rd_ready);
    if (st_rd_done) assume (st_pending);
    if (st_pending && st_done_wait == 4'(StDoneBound)) assume (st_rd_done);
  end

  // The register read port grants within its bound
  logic [3:0] grant_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) grant_wait <= '0;
    else grant_wait <= (sv_rd_req && !sv_rd_gnt) ? grant_wait + 1'b1 : '0;
  end

  always_comb if (sv_rd_req && grant_wait == 4'(GrantBound)) assume (sv_rd_gnt);

  // The data master takes a command within its bound and answers each
  // command once, within its bound, in any order
  logic [3:0] cmd_wait;
  logic [Tags-1:0] outstanding;
  logic [3:0] rsp_age[Tags];

  wire cmd_take = cs_wr_cmd_valid && cs_wr_cmd_ready;
  wire [TagIndexW-1:0] cmd_index = cs_wr_cmd_tag[TagIndexW-1:0];
  wire [TagIndexW-1:0] rsp_index = cs_wr_rsp_tag[TagIndexW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_wait    <= '0;
      outstanding <= '0;
      for (int t = 0; t < Tags; t++) rsp_age[t] <= '0;
    end else begin
      cmd_wait <= (cs_wr_cmd_valid && !cs_wr_cmd_ready) ? cmd_wait + 1'b1 : '0;
      for (int t = 0; t < Tags; t++) begin
        if (cmd_take && int'(cmd_index) == t) begin
          outstanding[t] <= 1'b1;
          rsp_age[t] <= '0;
        end else if (cs_wr_rsp_valid && int'(rsp_index) == t) begin
          outstanding[t] <= 1'b0;
        end else if (outstanding[t]) begin
          rsp_age[t] <= rsp_age[t] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (cs_wr_cmd_valid && cmd_wait == 4'(CmdReadyBound)) assume (cs_wr_cmd_ready);
    if (cs_wr_rsp_valid) begin
      assume ((cs_wr_rsp_tag >> TagIndexW) == '0);
      assume (outstanding[rsp_index]);
    end
    for (int t = 0; t < Tags; t++) begin
      if (outstanding[t] && rsp_age[t] == 4'(RspBound)) begin
        assume (cs_wr_rsp_valid && int'(rsp_index) == t);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Lines written
  // ---------------------------------------------------------------------

  logic [MaxLines-1:0] written;
  logic stopped;
  logic [7:0] job_wait;
  logic [7:0] stop_wait;

  wire [AddrW-1:0] wr_offset = cs_wr_cmd_addr - job_base;
  wire [LineW-1:0] wr_line = wr_offset[LineW+5:6];
  wire halting = stop || (cs_wr_rsp_valid && cs_wr_rsp_resp[1]);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      written   <= '0;
      stopped   <= 1'b0;
      job_wait  <= '0;
      stop_wait <= '0;
    end else if (dut.active_reg && !job_end) begin
      if (cmd_take && wr_line < LineW'(MaxLines)) written[wr_line] <= 1'b1;
      if (halting) stopped <= 1'b1;
      if (job_wait != 8'hff) job_wait <= job_wait + 1'b1;
      if ((stopped || halting) && stop_wait != 8'hff) stop_wait <= stop_wait + 1'b1;
    end
  end

  wire [MaxLines-1:0] image_mask = ~({MaxLines{1'b1}} << job_lines);

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------

  always_comb begin
    if (started) begin
      // Each write has a tag with no response outstanding
      if (cmd_take) begin
        assert (dut.active_reg);
        assert ((cs_wr_cmd_tag >> TagIndexW) == '0 && !outstanding[cmd_index]);
      end

      // A job ends with every write answered, and a halted one as soon as
      // it is
      if (dut.active_reg && dut.halt_reg && dut.answered) assert (job_end);
      if (job_end) assert (outstanding == '0 && !cs_wr_cmd_valid);

      // The job ends within the stop bound once told to stop or given a
      // write error
      assert (stop_wait < 8'(StopBound));
    end
  end

  // ---------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------

  // Cycles left until each request in flight is answered, at the latest
  wire [7:0] cmd_left = 8'(CmdReadyBound) - 8'(cmd_wait) + 8'(RspBound) + 8'd4;
  wire [7:0] st_ready_left = 8'(StReadyBound) - 8'(st_ready_wait) + 8'(StDoneBound) + 8'd2;
  wire [7:0] st_done_left = 8'(StDoneBound) - 8'(st_done_wait) + 8'd1;
  wire [7:0] grant_left = 8'(GrantBound) - 8'(grant_wait) + 8'd3;
  logic [7:0] rsp_left[Tags];

  always_comb begin
    for (int t = 0; t < Tags; t++) rsp_left[t] = 8'(RspBound) - 8'(rsp_age[t]) + 8'd3;
  end

  always_comb begin
    if (started) begin
      // Neighbour records agree with the engine
      assert (cmd_wait <= 4'(CmdReadyBound) && (cs_wr_cmd_valid || cmd_wait == '0));
      assert (st_ready_wait <= 4'(StReadyBound) && (st_rd_valid || st_ready_wait == '0));
      assert (st_done_wait <= 4'(StDoneBound) && (st_pending || st_done_wait == '0));
      assert (grant_wait <= 4'(GrantBound) && (sv_rd_req || grant_wait == '0));
      assert (st_pending == dut.st_wait_reg && !(st_rd_valid && st_pending));
      assert (dut.inflight_reg == $countones(dut.tag_busy_reg));
      for (int t = 0; t < Tags; t++) begin
        assert (!outstanding[t] || rsp_age[t] <= 4'(RspBound));
        assert (dut.tag_busy_reg[t] ==
                (outstanding[t] || (cs_wr_cmd_valid && int'(cmd_index) == t)));
        assert (!(outstanding[t] && cs_wr_cmd_valid && int'(cmd_index) == t));
      end
      assert ((cs_wr_cmd_tag >> TagIndexW) == '0);

      // An idle stream has nothing in flight
      if (!dut.active_reg) begin
        assert (!dut.halt_reg && !cs_wr_cmd_valid && dut.tag_busy_reg == '0);
        assert (!st_rd_valid && !dut.st_wait_reg && !sv_rd_req);
        assert (!dut.land_early_valid_reg && !dut.land_valid_reg);
        assert (!dut.error_read_reg && !dut.fault_valid_reg);
      end

      // A halted stream finishes what it has in flight in time
      if (dut.active_reg) assert (stopped == dut.halt_reg);
      if (!stopped) assert (stop_wait == '0);
      if (dut.active_reg && dut.halt_reg) begin
        if (cs_wr_cmd_valid) assert (stop_wait + cmd_left < 8'(StopBound));
        if (st_rd_valid) assert (stop_wait + st_ready_left < 8'(StopBound));
        if (st_pending) assert (stop_wait + st_done_left < 8'(StopBound));
        if (sv_rd_req) assert (stop_wait + grant_left < 8'(StopBound));
        if (dut.land_early_valid_reg) assert (stop_wait + 8'd2 < 8'(StopBound));
        if (dut.land_valid_reg) assert (stop_wait + 8'd1 < 8'(StopBound));
        if (dut.error_read_reg) assert (stop_wait + 8'd2 < 8'(StopBound));
        if (dut.fault_valid_reg) assert (stop_wait + 8'd1 < 8'(StopBound));
        for (int t = 0; t < Tags; t++) begin
          if (outstanding[t]) assert (stop_wait + rsp_left[t] < 8'(StopBound));
        end
      end
    end
  end

endmodule
