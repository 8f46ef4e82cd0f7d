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
    parameter int GapBound = 14,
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
  logic [Warps*NblkW-1:0] job_blocks;
  logic [Warps*4-1:0] job_wg;
  logic [LineW-1:0] job_lines;
  logic [AddrW-1:0] job_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_live  <= '0;
      job_blocks <= '0;
      job_wg <= '0;
      job_lines <= '0;
      job_base  <= '0;
    end else if (start) begin
      job_live  <= start_live;
      job_blocks <= warp_blocks;
      job_wg <= warp_wg;
      job_lines <= LineW'(1) + LineW'(2 * start_count) + LineW'(8 * start_blocks);
      job_base  <= start_base;
    end
  end

  // The context's warps keep their table entries while the job runs
  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      if (dut.active_reg && job_live[w]) begin
        assume (warp_blocks[NblkW*w+:NblkW] == job_blocks[NblkW*w+:NblkW]);
        assume (warp_wg[4*w+:4] == job_wg[4*w+:4]);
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

  // One line of the image, chosen freely and then fixed, is followed
  logic [LineW-1:0] track;
  logic track_written;
  logic stopped;
  logic [7:0] gap_wait;
  logic [7:0] stop_wait;

  always_ff @(posedge clk) track <= track;

  wire [AddrW-1:0] wr_offset = cs_wr_cmd_addr - job_base;
  wire [LineW-1:0] wr_line = wr_offset[LineW+5:6];
  wire halting = stop || (cs_wr_rsp_valid && cs_wr_rsp_resp[1]);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      track_written <= 1'b0;
      stopped       <= 1'b0;
      gap_wait      <= '0;
      stop_wait     <= '0;
    end else if (dut.active_reg && !job_end) begin
      if (cmd_take && wr_offset == {track, 6'd0}) track_written <= 1'b1;
      if (halting) stopped <= 1'b1;
      if (cmd_take) gap_wait <= '0;
      else if (!stopped && !halting && gap_wait != 8'hff) gap_wait <= gap_wait + 1'b1;
      if ((stopped || halting) && stop_wait != 8'hff) stop_wait <= stop_wait + 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------

  always_comb begin
    if (started) begin
      // Each write hits a line of the image that was not written before,
      // with a tag that has no response outstanding
      if (cmd_take) begin
        assert (dut.active_reg && wr_offset[5:0] == 6'd0);
        assert ((cs_wr_cmd_tag >> TagIndexW) == '0 && !outstanding[cmd_index]);
      end
      if (cmd_take) assert (wr_offset >> (LineW + 6) == '0);
      if (cmd_take && wr_line == track) assert (track < job_lines && !track_written);

      // A save that was neither stopped nor given a write error ends with
      // every line of the image written
      if (job_end && !stopped && !halting) assert (job_ok);
      if (job_ok) assert (track_written == (track < job_lines) && job_bytes == 18'(64 * job_lines));

      // A job ends with every write answered, and a halted one as soon as
      // it is
      if (dut.active_reg && dut.halt_reg && dut.answered) assert (job_end);
      if (job_end) assert (outstanding == '0 && !cs_wr_cmd_valid);

      // The job ends within the stop bound once told to stop or given a
      // write error
      assert (stop_wait < 8'(StopBound));

      // A running job has a line taken, or ends, within the gap bound of
      // its start or of its last line taken
      assert (gap_wait < 8'(GapBound));
    end
  end

  // Reach a whole save of two warps and one block, and a stopped one
  always_comb begin
    if (started) begin
      cover (job_ok && job_lines == LineW'(13) && job_live == 2'b11);
      cover (job_end && stopped);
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
        assert (dut.walk_state_reg == 2'd3 && dut.remaining_reg == '0);
        assert (dut.record_line_reg == LineW'(1) && !dut.header_sent_reg);
        assert (dut.record_count_reg == '0 && dut.block_total_reg == '0);
        assert (dut.reg_index_reg == '0 && dut.reserved_reg == '0);
        assert (!dut.line_a_pending_reg && !dut.line_b_pending_reg);
        assert (dut.u_state_rec.count_reg == '0 && dut.u_state_rec.head_reg == '0 &&
                dut.u_state_rec.tail_reg == '0);
        assert (dut.u_reg_rec.count_reg == '0 && dut.u_reg_rec.head_reg == '0 &&
                dut.u_reg_rec.tail_reg == '0);
        assert (dut.u_data.count_reg == '0 && dut.u_data.head_reg == '0 && dut.u_data.tail_reg == '0);
        assert (dut.u_data_line.count_reg == '0 && dut.u_data_line.head_reg == '0 &&
                dut.u_data_line.tail_reg == '0);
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

  // ---------------------------------------------------------------------
  // Line invariants
  // ---------------------------------------------------------------------

  localparam int RecW = LineW + `CEU_SLOT_W + NblkW + 1 + 5;

  // Image layout. Two warps are always walked in slot order, whatever
  // their workgroups.
  logic [LineW-1:0] rec_line[Warps];
  logic [LineW-1:0] rec_size[Warps];
  logic [LineW-1:0] left_lines;

  always_comb begin
    logic [LineW-1:0] next_line;
    left_lines = dut.record_line_reg;
    next_line  = LineW'(1);
    for (int w = 0; w < Warps; w++) begin
      rec_size[w] = LineW'(2) + LineW'(8 * job_blocks[NblkW*w+:NblkW]);
      rec_line[w] = next_line;
      if (job_live[w]) next_line = next_line + rec_size[w];
      if (dut.remaining_reg[w]) left_lines = left_lines + rec_size[w];
    end
  end

  logic [8:0] job_blocks_sum;
  logic [LineW-1:0] job_lines_sum;
  logic [4:0] emitted_count;
  logic [8:0] emitted_blocks;

  always_comb begin
    job_blocks_sum = '0;
    job_lines_sum  = LineW'(1);
    emitted_count  = '0;
    emitted_blocks = '0;
    for (int w = 0; w < Warps; w++) begin
      if (job_live[w] && !dut.remaining_reg[w]) begin
        emitted_count  = emitted_count + 1'b1;
        emitted_blocks = emitted_blocks + 9'(job_blocks[NblkW*w+:NblkW]);
      end
      if (job_live[w]) begin
        job_blocks_sum = job_blocks_sum + 9'(job_blocks[NblkW*w+:NblkW]);
        job_lines_sum  = job_lines_sum + rec_size[w];
      end
    end
  end

  // A queued record belongs to a live slot and has its place and size
  function automatic logic rec_ok(input logic [RecW-1:0] rec);
    logic [LineW-1:0] line;
    logic [`CEU_SLOT_W-1:0] slot;
    logic [NblkW-1:0] blocks;
    {line, slot, blocks} = rec[RecW-1:6];
    rec_ok = int'(slot) < Warps && job_live[slot] && line == rec_line[slot] &&
        blocks == job_blocks[NblkW*slot+:NblkW];
  endfunction

  function automatic logic [`CEU_SLOT_W-1:0] rec_slot(input logic [RecW-1:0] rec);
    rec_slot = rec[RecW-LineW-1-:`CEU_SLOT_W];
  endfunction

  function automatic logic [LineW-1:0] rec_first(input logic [RecW-1:0] rec);
    rec_first = rec[RecW-1-:LineW];
  endfunction

  function automatic logic [LineW-1:0] rec_end(input logic [RecW-1:0] rec);
    rec_end = rec[RecW-1-:LineW] + LineW'(2) + LineW'(8 * rec[6+:NblkW]);
  endfunction

  // Queue entries in order
  wire [RecW-1:0] state_q0 = dut.u_state_rec.entry_reg[dut.u_state_rec.head_reg];
  wire [RecW-1:0] state_q1 = dut.u_state_rec.entry_reg[~dut.u_state_rec.head_reg];
  wire [1:0] state_qn = dut.u_state_rec.count_reg;
  wire [RecW-1:0] reg_q0 = dut.u_reg_rec.entry_reg[dut.u_reg_rec.head_reg];
  wire [RecW-1:0] reg_q1 = dut.u_reg_rec.entry_reg[~dut.u_reg_rec.head_reg];
  wire [1:0] reg_qn = dut.u_reg_rec.count_reg;
  wire [3:0] data_qn = dut.u_data_line.count_reg;
  logic [LineW-1:0] data_q[8];

  always_comb begin
    for (int k = 0; k < 8; k++) data_q[k] = dut.u_data_line.entry_reg[3'(dut.u_data_line.head_reg + 3'(k))];
  end

  // Places where the followed line can be
  wire state_busy = st_rd_valid || dut.st_wait_reg;
  wire [LineW-1:0] state_line = dut.state_line_reg;
  wire [LineW-1:0] head_next = rec_first(reg_q0) + LineW'(2) + LineW'(dut.reg_index_reg);
  wire [AddrW-1:0] out_offset = dut.out_addr_reg - job_base;
  logic [7:0] places;

  // A register line of a live record
  function automatic logic is_reg(input logic [LineW-1:0] line);
    is_reg = 1'b0;
    for (int w = 0; w < Warps; w++) begin
      if (job_live[w] && line >= rec_line[w] + LineW'(2) && line < rec_line[w] + rec_size[w])
        is_reg = 1'b1;
    end
  endfunction

  // Register reads in flight, oldest first, are register lines in rising
  // order below the next line of the head record
  logic reads_ordered;
  logic [LineW-1:0] read_last;
  logic read_any;

  always_comb begin
    reads_ordered = 1'b1;
    read_any = 1'b0;
    read_last = '0;
    for (int k = 0; k < 8; k++) begin
      if (4'(k) < data_qn) begin
        if (!is_reg(data_q[k]) || (read_any && data_q[k] <= read_last)) reads_ordered = 1'b0;
        read_any = 1'b1;
        read_last = data_q[k];
      end
    end
    if (dut.land_valid_reg) begin
      if (!is_reg(dut.land_line_reg) || (read_any && dut.land_line_reg <= read_last))
        reads_ordered = 1'b0;
      read_any = 1'b1;
      read_last = dut.land_line_reg;
    end
    if (dut.land_early_valid_reg) begin
      if (!is_reg(dut.land_early_line_reg) || (read_any && dut.land_early_line_reg <= read_last))
        reads_ordered = 1'b0;
      read_any = 1'b1;
      read_last = dut.land_early_line_reg;
    end
    if (sv_rd_req) begin
      if (!is_reg(dut.req_line_reg) || (read_any && dut.req_line_reg <= read_last))
        reads_ordered = 1'b0;
      read_any = 1'b1;
      read_last = dut.req_line_reg;
    end
    if (read_any && reg_qn != 2'd0 && read_last >= head_next) reads_ordered = 1'b0;
    if (read_any && read_last >= dut.record_line_reg) reads_ordered = 1'b0;
  end

  always_comb begin
    places = '0;
    if (track >= dut.record_line_reg && track < job_lines) places = places + 1'b1;
    if (track == '0 && !dut.header_sent_reg) places = places + 1'b1;
    if (state_qn >= 2'd1 && (track == rec_first(state_q0) || track == rec_first(state_q0) + 1'b1))
      places = places + 1'b1;
    if (state_qn == 2'd2 && (track == rec_first(state_q1) || track == rec_first(state_q1) + 1'b1))
      places = places + 1'b1;
    if ((state_busy || dut.line_a_pending_reg) && track == state_line) places = places + 1'b1;
    if ((state_busy || dut.line_b_pending_reg) && track == state_line + 1'b1) places = places + 1'b1;
    if (reg_qn >= 2'd1 && track >= head_next && track < rec_end(reg_q0)) places = places + 1'b1;
    if (reg_qn == 2'd2 && track >= rec_first(reg_q1) + LineW'(2) && track < rec_end(reg_q1))
      places = places + 1'b1;
    if (sv_rd_req && dut.req_line_reg == track) places = places + 1'b1;
    if (dut.land_early_valid_reg && dut.land_early_line_reg == track) places = places + 1'b1;
    if (dut.land_valid_reg && dut.land_line_reg == track) places = places + 1'b1;
    for (int k = 0; k < 8; k++) begin
      if (4'(k) < data_qn && data_q[k] == track) places = places + 1'b1;
    end
    if (cs_wr_cmd_valid && out_offset == {track, 6'd0}) places = places + 1'b1;
    if (track_written) places = places + 1'b1;
  end

  always_comb begin
    if (started && dut.active_reg) begin
      // Every line of the image is in exactly one place, and no other line
      // is anywhere
      assert (places == ((track < job_lines) ? 8'd1 : 8'd0));

      // The job
      assert (job_blocks_sum <= 9'(Blocks) && job_lines == job_lines_sum);

      // The walk
      assert (dut.base_reg == job_base && job_base[5:0] == 6'd0);
      assert ((dut.remaining_reg & ~job_live) == '0);
      assert (!dut.remaining_reg[0] || dut.remaining_reg[1] == job_live[1]);
      assert (left_lines == job_lines);
      assert (dut.record_count_reg == emitted_count && dut.block_total_reg == emitted_blocks);
      assert (dut.record_line_reg >= LineW'(1));
      for (int w = 0; w < Warps; w++) begin
        if (job_live[w] && !dut.remaining_reg[w]) assert (rec_line[w] < dut.record_line_reg);
        if (dut.remaining_reg[w]) assert (rec_line[w] >= dut.record_line_reg);
      end
      if (dut.walk_state_reg == 2'd3) assert (dut.remaining_reg == '0);
      if (dut.walk_state_reg == 2'd2) begin
        assert (dut.group_left_reg != '0 && (dut.group_left_reg & ~dut.remaining_reg) == '0);
        assert (!dut.group_left_reg[1] || dut.group_left_reg[0] == dut.remaining_reg[0]);
      end
      if (dut.header_sent_reg) assert (dut.walk_state_reg == 2'd3);

      // Queued records
      assert (state_qn <= 2'd2 && reg_qn <= 2'd2 && data_qn <= 4'd8);
      if (state_qn >= 2'd1) assert (rec_ok(state_q0) && rec_end(state_q0) <= dut.record_line_reg);
      if (state_qn == 2'd2) assert (rec_ok(state_q1) && rec_end(state_q1) <= dut.record_line_reg &&
                                    rec_slot(state_q0) < rec_slot(state_q1));
      if (reg_qn >= 2'd1) assert (rec_ok(reg_q0) && rec_end(reg_q0) <= dut.record_line_reg);
      if (reg_qn == 2'd2) assert (rec_ok(reg_q1) && rec_end(reg_q1) <= dut.record_line_reg &&
                                  rec_slot(reg_q0) < rec_slot(reg_q1));

      // The state reader's record precedes the queued ones
      if (state_busy || dut.line_a_pending_reg || dut.line_b_pending_reg) begin
        assert (int'(st_rd_slot) < Warps && job_live[st_rd_slot]);
        assert (state_line == rec_line[st_rd_slot] && state_line + LineW'(2) <= dut.record_line_reg);
        if (state_qn >= 2'd1) assert (st_rd_slot < rec_slot(state_q0));
      end
      assert (!(state_busy && (dut.line_a_pending_reg || dut.line_b_pending_reg)));

      assert (reads_ordered);
      assert (dut.reserved_reg <= 4'd8);
      assert (dut.reserved_reg == data_qn + 4'(dut.land_valid_reg) + 4'(dut.land_early_valid_reg) +
              4'(sv_rd_req));
      assert (dut.u_data.count_reg == data_qn && dut.u_data.head_reg == dut.u_data_line.head_reg);
      assert (dut.u_data.tail_reg == dut.u_data_line.tail_reg);
      assert (dut.u_state_rec.tail_reg == dut.u_state_rec.head_reg + state_qn[0]);
      assert (dut.u_reg_rec.tail_reg == dut.u_reg_rec.head_reg + reg_qn[0]);
      assert (dut.u_data_line.tail_reg == 3'(dut.u_data_line.head_reg + data_qn));
      if (cs_wr_cmd_valid) assert (out_offset[5:0] == 6'd0 && out_offset < AddrW'(64 * job_lines));

      // The register reader walks the head record, and the reads in flight
      // are older lines of the same or earlier records
      if (reg_qn == 2'd0 || reg_q0[6+:NblkW] == '0) assert (dut.reg_index_reg == '0);
      if (reg_qn >= 2'd1 && reg_q0[6+:NblkW] != '0)
        assert (head_next < rec_end(reg_q0));
    end
  end

  // ---------------------------------------------------------------------
  // Progress invariants
  // ---------------------------------------------------------------------

  // Cycles until the next line could be issued from each place, at the
  // latest, or 255 where the place holds no line
  localparam logic [7:0] None = 8'hff;
  localparam int StateRead = StReadyBound + StDoneBound + 2;
  localparam int QueueRead = 1 + StateRead;

  logic [7:0] line_left;
  logic [7:0] tag_left;
  logic [7:0] end_left;
  logic [7:0] take_left;
  logic any_line;

  function automatic logic [7:0] min8(input logic [7:0] a, input logic [7:0] b);
    min8 = (a < b) ? a : b;
  endfunction

  function automatic logic [7:0] max8(input logic [7:0] a, input logic [7:0] b);
    max8 = (a > b) ? a : b;
  endfunction

  always_comb begin
    line_left = None;
    if (dut.line_a_pending_reg || dut.line_b_pending_reg || data_qn != '0) line_left = 8'd0;
    if (dut.walk_state_reg == 2'd3 && !dut.header_sent_reg) line_left = 8'd0;
    if (dut.land_valid_reg) line_left = min8(line_left, 8'd1);
    if (dut.land_early_valid_reg) line_left = min8(line_left, 8'd2);
    if (sv_rd_req) line_left = min8(line_left, 8'(GrantBound) - 8'(grant_wait) + 8'd3);
    if (st_rd_valid) line_left = min8(line_left, 8'(StReadyBound) - 8'(st_ready_wait) +
                                     8'(StDoneBound) + 8'd2);
    if (dut.st_wait_reg) line_left = min8(line_left, 8'(StDoneBound) - 8'(st_done_wait) + 8'd1);
    if (state_qn != '0) line_left = min8(line_left, 8'(QueueRead));
    if (reg_qn != '0 && reg_q0[6+:NblkW] != '0 && dut.reserved_reg != 4'd8)
      line_left = min8(line_left, 8'(GrantBound) + 8'd4);
    if (reg_qn == 2'd2 && reg_q0[6+:NblkW] == '0 && reg_q1[6+:NblkW] != '0)
      line_left = min8(line_left, 8'(GrantBound) + 8'd5);
    if (dut.walk_state_reg == 2'd0 && dut.remaining_reg == '0) line_left = min8(line_left, 8'd1);
    if (dut.walk_state_reg == 2'd0 && dut.remaining_reg != '0)
      line_left = min8(line_left, 8'(3 + QueueRead));
    if (dut.walk_state_reg == 2'd1) line_left = min8(line_left, 8'(2 + QueueRead));
    if (dut.walk_state_reg == 2'd2) line_left = min8(line_left, 8'(1 + QueueRead));
    any_line = line_left != None;

    // The tag to be used next, and the last response for the job's end
    tag_left = 8'd0;
    end_left = 8'd0;
    for (int t = 0; t < Tags; t++) begin
      if (outstanding[t]) begin
        if (TagIndexW'(t) == dut.next_tag_reg) tag_left = rsp_left[t] - 8'd2;
        end_left = max8(end_left, rsp_left[t] - 8'd2);
      end
    end

    if (cs_wr_cmd_valid) take_left = 8'(CmdReadyBound) - 8'(cmd_wait);
    else if (any_line) take_left = max8(line_left, tag_left) + 8'd1 + 8'(CmdReadyBound);
    else take_left = end_left;
  end

  always_comb begin
    if (started && dut.active_reg && !dut.halt_reg) begin
      assert (gap_wait + take_left < 8'(GapBound));
      if (!cs_wr_cmd_valid && !any_line) assert (dut.written);
    end
  end

endmodule
