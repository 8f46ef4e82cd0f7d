// Restore stream unit test

`include "ceu_defs.vh"

module tb_ceu_ctxsave_restore #(
    parameter int RingLines = 128
);

  localparam int Ctxs = `CEU_CONTEXTS;
  localparam int Slots = `CEU_WARPS;
  localparam int Ids = 12;
  localparam int MemLatency = 170;
  // Cycles that the load-store unit's AXI master adds to a read: the command
  // and address registers before the burst, the second beat and the line
  // register after it
  localparam int MasterLatency = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------

  logic [Ctxs*`CEU_PST_W-1:0] ctx_pstate;
  logic hdr_start;
  logic [1:0] hdr_ctx;
  logic [31:0] hdr_base;
  logic [4:0] hdr_quota_warps;
  logic [8:0] hdr_quota_blocks;
  logic hdr_done;
  logic rec_start;
  logic [1:0] rec_ctx;
  logic rec_done;
  logic [Ctxs-1:0] resume_done;
  logic [Ctxs-1:0] busy;
  logic fault_valid;
  logic [`CEU_FREP_W-1:0] fault_report;
  logic cs_rd_cmd_valid;
  logic cs_rd_cmd_ready;
  logic [7:0] cs_rd_cmd_tag;
  logic [31:0] cs_rd_cmd_addr;
  logic cs_rd_cmd_pair;
  logic [1:0] cs_rd_cmd_ctx;
  logic cs_rd_rsp_valid;
  logic [7:0] cs_rd_rsp_tag;
  logic cs_rd_rsp_half;
  logic [511:0] cs_rd_rsp_data;
  logic [1:0] cs_rd_rsp_resp;
  logic rs_resv_valid;
  logic rs_resv_ready;
  logic [1:0] rs_resv_ctx;
  logic [4:0] rs_resv_warps;
  logic [8:0] rs_resv_blocks;
  logic rs_place_valid;
  logic rs_place_ready;
  logic [1:0] rs_place_ctx;
  logic [5:0] rs_place_blocks;
  logic rs_place_first;
  logic [4:0] rs_place_wg_warps;
  logic rs_slot_valid;
  logic [3:0] rs_slot;
  logic rs_reg_valid;
  logic rs_reg_ready;
  logic [3:0] rs_reg_slot;
  logic [7:0] rs_reg_index;
  logic [511:0] rs_reg_data;
  logic rs_launch_valid;
  logic rs_launch_ready;
  logic [3:0] rs_launch_slot;
  logic [31:0] rs_launch_pc;
  logic [15:0] rs_launch_mask;
  logic [15:0] rs_launch_tag;
  logic st_ld_valid;
  logic st_ld_ready;
  logic [3:0] st_ld_slot;
  logic [63:0] st_ld_preds;
  logic [4:0] st_ld_depth;
  logic [15:0] st_ld_loop;
  logic [15:0] st_ld_else;
  logic [255:0] st_ld_entry;
  logic [255:0] st_ld_other;

  ceu_ctxsave_restore #(
      .RING_LINES(RingLines)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_pstate       (ctx_pstate),
      .hdr_start        (hdr_start),
      .hdr_ctx          (hdr_ctx),
      .hdr_base         (hdr_base),
      .hdr_quota_warps  (hdr_quota_warps),
      .hdr_quota_blocks (hdr_quota_blocks),
      .hdr_done         (hdr_done),
      .rec_start        (rec_start),
      .rec_ctx          (rec_ctx),
      .rec_done         (rec_done),
      .resume_done      (resume_done),
      .busy             (busy),
      .fault_valid      (fault_valid),
      .fault_report     (fault_report),
      .cs_rd_cmd_valid  (cs_rd_cmd_valid),
      .cs_rd_cmd_ready  (cs_rd_cmd_ready),
      .cs_rd_cmd_tag    (cs_rd_cmd_tag),
      .cs_rd_cmd_addr   (cs_rd_cmd_addr),
      .cs_rd_cmd_pair   (cs_rd_cmd_pair),
      .cs_rd_cmd_ctx    (cs_rd_cmd_ctx),
      .cs_rd_rsp_valid  (cs_rd_rsp_valid),
      .cs_rd_rsp_tag    (cs_rd_rsp_tag),
      .cs_rd_rsp_half   (cs_rd_rsp_half),
      .cs_rd_rsp_data   (cs_rd_rsp_data),
      .cs_rd_rsp_resp   (cs_rd_rsp_resp),
      .rs_resv_valid    (rs_resv_valid),
      .rs_resv_ready    (rs_resv_ready),
      .rs_resv_ctx      (rs_resv_ctx),
      .rs_resv_warps    (rs_resv_warps),
      .rs_resv_blocks   (rs_resv_blocks),
      .rs_place_valid   (rs_place_valid),
      .rs_place_ready   (rs_place_ready),
      .rs_place_ctx     (rs_place_ctx),
      .rs_place_blocks  (rs_place_blocks),
      .rs_place_first   (rs_place_first),
      .rs_place_wg_warps(rs_place_wg_warps),
      .rs_slot_valid    (rs_slot_valid),
      .rs_slot          (rs_slot),
      .rs_reg_valid     (rs_reg_valid),
      .rs_reg_ready     (rs_reg_ready),
      .rs_reg_slot      (rs_reg_slot),
      .rs_reg_index     (rs_reg_index),
      .rs_reg_data      (rs_reg_data),
      .rs_launch_valid  (rs_launch_valid),
      .rs_launch_ready  (rs_launch_ready),
      .rs_launch_slot   (rs_launch_slot),
      .rs_launch_pc     (rs_launch_pc),
      .rs_launch_mask   (rs_launch_mask),
      .rs_launch_tag    (rs_launch_tag),
      .st_ld_valid      (st_ld_valid),
      .st_ld_ready      (st_ld_ready),
      .st_ld_slot       (st_ld_slot),
      .st_ld_preds      (st_ld_preds),
      .st_ld_depth      (st_ld_depth),
      .st_ld_loop       (st_ld_loop),
      .st_ld_else       (st_ld_else),
      .st_ld_entry      (st_ld_entry),
      .st_ld_other      (st_ld_other)
  );

  // -------------------------------------------------------------------------
  // Results
  // -------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;
  int seed;
  string test_name;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $error("tb_ceu_ctxsave_restore: %s", what);
    end
  endtask

  // -------------------------------------------------------------------------
  // Reference image, built from the save image format
  // -------------------------------------------------------------------------

  // Memory, one 64-byte line per line address
  logic [511:0] mem[logic [25:0]];
  bit read_error[logic [25:0]];

  typedef struct {
    int ctx;
    logic [31:0] base;
    int warps;
    int blocks;
    int wgs;
    int dir[16];
    bit first[16];
    int wg_size[16];
    int record_line[16];
  } image_t;

  image_t img;

  function automatic logic [511:0] random_line();
    logic [511:0] line;
    for (int w = 0; w < 16; w++) line[32*w+:32] = $urandom;
    return line;
  endfunction

  function automatic logic [25:0] line_of(logic [31:0] addr);
    return addr[31:6];
  endfunction

  // Lay out the header and every record of an image at its base
  function automatic void write_image();
    logic [511:0] header;
    int line;
    int wg_start;

    header = '0;
    header[`CEU_SH_FORMAT] = `CEU_SAVE_FORMAT;
    header[`CEU_SH_CTX] = 8'(img.ctx);
    header[`CEU_SH_WGS] = 8'(img.wgs);
    header[`CEU_SH_WARPS] = 8'(img.warps);
    header[`CEU_SH_BLOCKS] = 16'(img.blocks);
    header[`CEU_SH_BYTES] = 32'(64 + 128 * img.warps + 512 * img.blocks);
    for (int k = 0; k < 16; k++) begin
      header[128+8*k+:8] = 8'(img.dir[k]);
      header[256+k] = img.first[k];
    end
    mem[line_of(img.base)] = header;

    // Workgroup sizes from the first bits
    wg_start = 0;
    for (int k = 0; k < img.warps; k++) begin
      if (img.first[k]) wg_start = k;
      img.wg_size[k] = 0;
      for (int j = wg_start; j < img.warps; j++) begin
        if (j > wg_start && img.first[j]) break;
        img.wg_size[k]++;
      end
    end

    line = 1;
    for (int k = 0; k < img.warps; k++) begin
      logic [511:0] state0;
      logic [511:0] state1;
      int depth;

      img.record_line[k] = line;
      depth = $urandom_range(0, 16);
      state0 = '0;
      state0[`CEU_SS_PC] = $urandom;
      state0[`CEU_SS_ACTIVE] = 16'($urandom);
      state0[`CEU_SS_TAG] = 16'($urandom);
      state0[`CEU_SS_PREDS] = {$urandom, $urandom};
      state0[`CEU_SS_DEPTH] = 8'(depth);
      state0[`CEU_SS_BLOCKS] = 8'(img.dir[k]);
      state0[`CEU_SS_WG_WARPS] = 8'(img.wg_size[k]);
      state1 = '0;
      for (int f = 0; f < depth; f++) begin
        state0[160+f] = $urandom_range(0, 1);
        state0[176+f] = $urandom_range(0, 1);
        state1[16*f+:16] = 16'($urandom);
        state1[256+16*f+:16] = 16'($urandom);
      end
      mem[line_of(img.base)+line] = state0;
      mem[line_of(img.base)+line+1] = state1;
      line += 2;
      for (int r = 0; r < 8 * img.dir[k]; r++) begin
        mem[line_of(img.base)+line] = random_line();
        line++;
      end
    end
  endfunction

  // A random image of a context within the given limits; a warp takes
  // warp_blocks blocks, or 0 to 32 when it is -1, or 0 to 3 when it is -2
  function automatic void make_image(int ctx, int max_warps, int max_blocks, int warp_blocks);
    int left;
    int wg_left;

    img.ctx = ctx;
    img.base = 32'h1000_0000 * (ctx + 1) + 32'(64 * $urandom_range(0, 1 << 17));
    img.warps = $urandom_range(0, max_warps);
    img.blocks = 0;
    img.wgs = 0;
    left = max_blocks;
    wg_left = 0;
    for (int k = 0; k < 16; k++) begin
      img.dir[k] = 0;
      img.first[k] = 1'b0;
    end
    for (int k = 0; k < img.warps; k++) begin
      int want;
      want = (warp_blocks >= 0) ? warp_blocks :
          ((warp_blocks == -1) ? $urandom_range(0, 32) : $urandom_range(0, 3));
      if (want > left) want = left;
      img.dir[k] = want;
      left -= want;
      img.blocks += want;
      if (wg_left == 0) begin
        img.first[k] = 1'b1;
        img.wgs++;
        wg_left = $urandom_range(1, 6);
      end
      wg_left--;
    end
    read_error.delete();
    write_image();
  endfunction

  function automatic logic [25:0] record_addr_line(int k, int offset);
    return line_of(img.base) + 26'(img.record_line[k] + offset);
  endfunction

  // -------------------------------------------------------------------------
  // Memory model: responses in order per ID, any order across IDs, one line
  // per two cycles on the data bus
  // -------------------------------------------------------------------------

  typedef struct {
    logic [7:0] tag;
    logic [25:0] line;
    bit half;
    longint ready_at;
  } line_req_t;

  line_req_t id_queue[Ids][$];
  longint cycle = 0;
  longint bus_next = 0;
  int latency_jitter = 0;
  int cmd_ready_percent = 100;
  int next_id = 0;
  int lines_requested = 0;
  int lines_returned = 0;
  int header_reads = 0;
  longint first_record_cmd = -1;
  longint last_record_line = -1;

  // Reads must stop soon after an error response or an abort. The command
  // queue can still hold two.
  longint stop_after = -1;
  int reads_after_stop = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < Ids; id++) id_queue[id].delete();
      cs_rd_rsp_valid <= 1'b0;
      cs_rd_cmd_ready <= 1'b0;
    end else begin
      // Take a command
      if (cs_rd_cmd_valid && cs_rd_cmd_ready) begin
        int id;
        longint ready_at;
        id = (latency_jitter == 0) ? next_id : $urandom_range(0, Ids - 1);
        next_id = (next_id + 1) % Ids;
        ready_at = cycle + MemLatency + MasterLatency +
            ((latency_jitter == 0) ? 0 : $urandom_range(0, latency_jitter));
        check(cs_rd_cmd_ctx == 2'(img.ctx), "read command with the wrong context");
        check(cs_rd_cmd_addr[5:0] == 6'd0, "read command not line aligned");
        if (stop_after >= 0 && cycle > stop_after) begin
          reads_after_stop++;
          check(reads_after_stop <= 2, "reads issued after an error response or an abort");
        end
        if (cs_rd_cmd_tag[7]) begin
          header_reads++;
        end else if (first_record_cmd < 0) begin
          first_record_cmd = cycle;
        end
        for (int h = 0; h <= int'(cs_rd_cmd_pair); h++) begin
          id_queue[id].push_back('{tag: cs_rd_cmd_tag, line: line_of(cs_rd_cmd_addr) + 26'(h),
                                   half: h[0], ready_at: ready_at});
          lines_requested++;
        end
      end

      // Return one line when the bus is free
      cs_rd_rsp_valid <= 1'b0;
      if (cycle >= bus_next) begin
        int ready_ids[$];
        ready_ids.delete();
        for (int id = 0; id < Ids; id++) begin
          if (id_queue[id].size() != 0 && id_queue[id][0].ready_at <= cycle) ready_ids.push_back(id);
        end
        if (ready_ids.size() != 0) begin
          line_req_t req;
          int pick;
          pick = ready_ids[$urandom_range(0, ready_ids.size() - 1)];
          req = id_queue[pick].pop_front();
          cs_rd_rsp_valid <= 1'b1;
          cs_rd_rsp_tag <= req.tag;
          cs_rd_rsp_half <= req.half;
          cs_rd_rsp_data <= mem.exists(req.line) ? mem[req.line] : random_line();
          cs_rd_rsp_resp <= read_error.exists(req.line) ? `CEU_RESP_SLVERR : `CEU_RESP_OKAY;
          lines_returned++;
          if (!req.tag[7]) last_record_line = cycle;
          if (read_error.exists(req.line) && stop_after < 0) stop_after = cycle + 3;
          bus_next = cycle + 2;
        end
      end
      cs_rd_cmd_ready <= ($urandom_range(1, 100) <= cmd_ready_percent);
    end
  end

  function automatic int reads_in_flight();
    int count = 0;
    for (int id = 0; id < Ids; id++) count += id_queue[id].size();
    return count;
  endfunction

  // -------------------------------------------------------------------------
  // Dispatch and SIMT control models
  // -------------------------------------------------------------------------

  int place_ready_percent = 100;
  int reg_ready_percent = 100;
  int reg_stall_every = 0;
  int launch_ready_percent = 100;
  int st_ready_percent = 100;
  int resv_ready_percent = 100;

  int resv_seen;
  int resv_warps;
  int resv_blocks;
  int places;
  int slot_of_record[16];
  int record_of_slot[Slots];
  bit slot_used[Slots];
  int slot_queue[$];
  int slot_wait[$];
  bit written[Slots][256];
  int writes[Slots];
  int total_writes;
  bit state_loaded[Slots];
  int launches;
  int launch_records[$];

  task automatic clear_dispatch();
    resv_seen = 0;
    places = 0;
    slot_queue.delete();
    slot_wait.delete();
    total_writes = 0;
    launches = 0;
    launch_records.delete();
    for (int s = 0; s < Slots; s++) begin
      slot_used[s] = 1'b0;
      record_of_slot[s] = -1;
      writes[s] = 0;
      state_loaded[s] = 1'b0;
      for (int r = 0; r < 256; r++) written[s][r] = 1'b0;
    end
    for (int k = 0; k < 16; k++) slot_of_record[k] = -1;
  endtask

  function automatic int free_slot();
    int free[$];
    for (int s = 0; s < Slots; s++) if (!slot_used[s]) free.push_back(s);
    return (free.size() == 0) ? -1 : free[$urandom_range(0, free.size() - 1)];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_queue.delete();
      slot_wait.delete();
      rs_resv_ready <= 1'b0;
      rs_place_ready <= 1'b0;
      rs_slot_valid <= 1'b0;
      rs_reg_ready <= 1'b0;
      rs_launch_ready <= 1'b0;
      st_ld_ready <= 1'b0;
    end else begin
      // Reservation
      if (rs_resv_valid && rs_resv_ready) begin
        resv_seen++;
        resv_warps = rs_resv_warps;
        resv_blocks = rs_resv_blocks;
        check(rs_resv_ctx == 2'(img.ctx), "reservation for the wrong context");
      end

      // Placement in image order, each slot returned a few cycles later
      if (rs_place_valid && rs_place_ready) begin
        int k;
        int slot;
        k = places;
        places++;
        check(k < img.warps, "placement beyond the image's warps");
        if (k < img.warps) begin
          check(rs_place_ctx == 2'(img.ctx), "placement for the wrong context");
          check(rs_place_blocks == 6'(img.dir[k]), $sformatf(
                "placement %0d blocks %0d, image %0d", k, rs_place_blocks, img.dir[k]));
          check(rs_place_first == img.first[k], $sformatf("placement %0d first bit", k));
          check(rs_place_wg_warps == 5'(img.wg_size[k]), $sformatf(
                "placement %0d workgroup warps %0d, image %0d", k, rs_place_wg_warps,
                img.wg_size[k]));
        end
        slot = free_slot();
        check(slot >= 0, "placement with no free slot");
        if (slot >= 0 && k < 16) begin
          slot_used[slot] = 1'b1;
          record_of_slot[slot] = k;
          slot_of_record[k] = slot;
          slot_queue.push_back(slot);
          slot_wait.push_back($urandom_range(0, 3));
        end
      end
      rs_slot_valid <= 1'b0;
      if (slot_queue.size() != 0) begin
        if (slot_wait[0] == 0) begin
          rs_slot_valid <= 1'b1;
          rs_slot <= 4'(slot_queue.pop_front());
          void'(slot_wait.pop_front());
        end else begin
          slot_wait[0]--;
        end
      end

      // Register writes
      if (rs_reg_valid && rs_reg_ready) begin
        int k;
        k = record_of_slot[rs_reg_slot];
        check(k >= 0, "register write to a slot that was not placed");
        if (k >= 0) begin
          check(rs_reg_index < 8 * img.dir[k], $sformatf(
                "record %0d register %0d beyond its %0d blocks", k, rs_reg_index, img.dir[k]));
          check(!written[rs_reg_slot][rs_reg_index], $sformatf(
                "record %0d register %0d written twice", k, rs_reg_index));
          check(rs_reg_data == mem[record_addr_line(k, 2+int'(rs_reg_index))], $sformatf(
                "record %0d register %0d data", k, rs_reg_index));
          written[rs_reg_slot][rs_reg_index] = 1'b1;
          writes[rs_reg_slot]++;
          total_writes++;
        end
      end

      // SIMT state loads
      if (st_ld_valid && st_ld_ready) begin
        int k;
        logic [511:0] state0;
        logic [511:0] state1;
        k = record_of_slot[st_ld_slot];
        check(k >= 0, "state load to a slot that was not placed");
        if (k >= 0) begin
          state0 = mem[record_addr_line(k, 0)];
          state1 = mem[record_addr_line(k, 1)];
          check(!state_loaded[st_ld_slot], $sformatf("record %0d state loaded twice", k));
          check(st_ld_preds == state0[`CEU_SS_PREDS] && st_ld_depth == state0[132:128] &&
                st_ld_loop == state0[`CEU_SS_LOOP] && st_ld_else == state0[`CEU_SS_ELSE],
                $sformatf("record %0d state from the first line", k));
          check(st_ld_entry == state1[`CEU_SS_ENTRY] && st_ld_other == state1[`CEU_SS_OTHER],
                $sformatf("record %0d frame masks", k));
          state_loaded[st_ld_slot] = 1'b1;
        end
      end

      // Launches, in image order, after every write of the warp
      if (rs_launch_valid && rs_launch_ready) begin
        int k;
        logic [511:0] state0;
        k = record_of_slot[rs_launch_slot];
        check(k == launches, $sformatf("launch of record %0d, expected %0d", k, launches));
        if (k >= 0) begin
          state0 = mem[record_addr_line(k, 0)];
          check(rs_launch_pc[31:4] == state0[31:4], $sformatf("record %0d resume PC", k));
          check(rs_launch_mask == state0[`CEU_SS_ACTIVE], $sformatf("record %0d mask", k));
          check(rs_launch_tag == state0[`CEU_SS_TAG], $sformatf("record %0d tag", k));
          check(writes[rs_launch_slot] == 8 * img.dir[k], $sformatf(
                "record %0d launched after %0d of %0d writes", k, writes[rs_launch_slot],
                8 * img.dir[k]));
          check(state_loaded[rs_launch_slot], $sformatf(
                "record %0d launched before its state load", k));
          launch_records.push_back(k);
        end
        launches++;
      end

      rs_resv_ready <= ($urandom_range(1, 100) <= resv_ready_percent);
      rs_place_ready <= ($urandom_range(1, 100) <= place_ready_percent);
      rs_reg_ready <= ($urandom_range(1, 100) <= reg_ready_percent) &&
          !(reg_stall_every != 0 && (cycle % reg_stall_every) < 3);
      rs_launch_ready <= ($urandom_range(1, 100) <= launch_ready_percent);
      st_ld_ready <= ($urandom_range(1, 100) <= st_ready_percent);
    end
  end

  // Faults and resume completions
  int faults;
  logic [31:0] fault_addr;
  int fault_ctx;
  int resumes[Ctxs];

  always @(posedge clk) begin
    if (rst_n && fault_valid) begin
      faults++;
      fault_addr = fault_report[`CEU_FREP_ADDR];
      fault_ctx = int'(fault_report[`CEU_FREP_CTX]);
      check(fault_report[`CEU_FREP_CODE] == `CEU_FAULT_RESTORE, "fault code");
    end
    if (rst_n) begin
      for (int c = 0; c < Ctxs; c++) if (resume_done[c]) resumes[c]++;
    end
  end

  // -------------------------------------------------------------------------
  // Jobs, as the engine's queue starts them
  // -------------------------------------------------------------------------

  // Change one context's state and let a cycle pass, so that two changes
  // never fall in one cycle
  task automatic set_state(input int ctx, input logic [2:0] state);
    ctx_pstate[3*ctx+:3] <= state;
    @(posedge clk);
  endtask

  task automatic clear_counts();
    faults = 0;
    for (int c = 0; c < Ctxs; c++) resumes[c] = 0;
    lines_requested = 0;
    lines_returned = 0;
    header_reads = 0;
    first_record_cmd = -1;
    last_record_line = -1;
    stop_after = -1;
    reads_after_stop = 0;
  endtask

  // Wait for a done pulse, or fail after a limit
  task automatic wait_for(input bit records, input int limit, input string what, output bit seen);
    seen = 1'b0;
    for (int n = 0; n < limit; n++) begin
      @(posedge clk);
      if (records ? rec_done : hdr_done) begin
        seen = 1'b1;
        break;
      end
    end
    check(seen, {what, " timed out"});
  endtask

  task automatic header_phase(input int quota_warps, input int quota_blocks, output bit seen);
    if (ctx_pstate[3*img.ctx+:3] != `CEU_PST_RESUMING) set_state(img.ctx, `CEU_PST_RESUMING);
    hdr_start <= 1'b1;
    hdr_ctx <= 2'(img.ctx);
    hdr_base <= img.base;
    hdr_quota_warps <= 5'(quota_warps);
    hdr_quota_blocks <= 9'(quota_blocks);
    @(posedge clk);
    hdr_start <= 1'b0;
    hdr_base <= 32'hxxxx_xxxx;
    wait_for(1'b0, 2000, "header phase", seen);
    @(posedge clk);
  endtask

  task automatic records_phase(output bit seen);
    clear_dispatch();
    rec_start <= 1'b1;
    rec_ctx <= 2'(img.ctx);
    @(posedge clk);
    rec_start <= 1'b0;
    wait_for(1'b1, 40000, "records phase", seen);
    @(posedge clk);
  endtask

  // A restore that must succeed
  task automatic restore_clean(input string what);
    bit seen;
    longint start_cycle;
    clear_counts();
    header_phase(16, 256, seen);
    check(faults == 0, {what, ": fault in the header phase"});
    check(header_reads == 1, {what, ": header read once"});
    if (img.warps == 0) begin
      check(resv_seen == 0, {what, ": reservation for an empty image"});
      check(resumes[img.ctx] == 1, {what, ": no resume done for an empty image"});
    end else begin
      check(resv_seen == 1 && resv_warps == img.warps && resv_blocks == img.blocks,
            {what, ": reservation request"});
      repeat ($urandom_range(0, 20)) @(posedge clk);
      start_cycle = cycle;
      records_phase(seen);
      check(faults == 0, {what, ": fault in the records phase"});
      check(launches == img.warps, $sformatf("%s: %0d of %0d warps launched", what, launches,
                                             img.warps));
      check(total_writes == 8 * img.blocks, $sformatf("%s: %0d of %0d registers written", what,
                                                     total_writes, 8 * img.blocks));
      check(resumes[img.ctx] == 1, {what, ": resume done"});
      check(lines_requested == 1 + 2 * img.warps + 8 * img.blocks, {what, ": lines read"});
    end
    for (int c = 0; c < Ctxs; c++) begin
      if (c != img.ctx) check(resumes[c] == 0, {what, ": resume done of another context"});
    end
    check(reads_in_flight() == 0, {what, ": reads in flight after the job"});
    set_state(img.ctx, `CEU_PST_ENABLED);
  endtask

  // A restore that must fault at one line
  task automatic restore_fault(input string what, input logic [31:0] addr, input int quota_warps,
                               input int quota_blocks, input bit in_header);
    bit seen;
    clear_counts();
    header_phase(quota_warps, quota_blocks, seen);
    if (in_header) begin
      check(faults == 1 && fault_addr == addr && fault_ctx == img.ctx, $sformatf(
            "%s: header fault %0d at %h, expected %h", what, faults, fault_addr, addr));
      check(resv_seen == 0, {what, ": reservation after a header fault"});
    end else begin
      check(faults == 0, {what, ": header fault"});
      records_phase(seen);
      check(faults == 1 && fault_addr == addr && fault_ctx == img.ctx, $sformatf(
            "%s: record fault %0d at %h, expected %h", what, faults, fault_addr, addr));
      foreach (launch_records[i]) begin
        automatic int done_k = launch_records[i];
        check(record_addr_line(done_k, 1 + 8 * img.dir[done_k]) < line_of(addr), $sformatf(
              "%s: record %0d launched at or past the fault", what, launch_records[i]));
      end
    end
    check(resumes[img.ctx] == 0, {what, ": resume done after a fault"});
    check(reads_in_flight() == 0, {what, ": reads in flight after the job"});
    set_state(img.ctx, `CEU_PST_HALTED);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // -------------------------------------------------------------------------
  // Tests
  // -------------------------------------------------------------------------

  task automatic random_backpressure();
    cmd_ready_percent = $urandom_range(30, 100);
    place_ready_percent = $urandom_range(20, 100);
    reg_ready_percent = $urandom_range(40, 100);
    launch_ready_percent = $urandom_range(20, 100);
    st_ready_percent = $urandom_range(20, 100);
    resv_ready_percent = $urandom_range(20, 100);
    latency_jitter = $urandom_range(0, 1) ? 0 : $urandom_range(1, 120);
  endtask

  task automatic test_random();
    for (int n = 0; n < 24; n++) begin
      random_backpressure();
      case (n % 6)
        4: make_image(n % Ctxs, 16, 256, -2);
        5: make_image(n % Ctxs, (n % 12 == 5) ? 0 : 1, 256, -1);
        default: make_image(n % Ctxs, 16, 256, -1);
      endcase
      $display("tb_ceu_ctxsave_restore: restore %0d, context %0d, %0d warps, %0d blocks", n,
               img.ctx, img.warps, img.blocks);
      restore_clean($sformatf("restore %0d", n));
    end

    // Two contexts between their phases at once
    begin
      image_t first_img;
      bit seen;
      $display("tb_ceu_ctxsave_restore: two headers before their records");
      random_backpressure();
      make_image(1, 8, 128, -1);
      while (img.warps == 0) make_image(1, 8, 128, -1);
      first_img = img;
      clear_counts();
      header_phase(16, 256, seen);
      make_image(2, 8, 128, -1);
      while (img.warps == 0) make_image(2, 8, 128, -1);
      header_phase(16, 256, seen);
      check(faults == 0, "two headers: fault");
      // The second image stays in memory beside the first
      records_phase(seen);
      check(launches == img.warps, "two headers: second context launches");
      img = first_img;
      records_phase(seen);
      check(launches == img.warps && faults == 0, "two headers: first context launches");
      check(resumes[1] == 1 && resumes[2] == 1, "two headers: resume done of both");
    end
  endtask

  task automatic test_rate();
    bit seen;
    longint start_cycle;
    real rate;
    int bytes;

    cmd_ready_percent = 100;
    place_ready_percent = 100;
    reg_ready_percent = 100;
    reg_stall_every = 16;
    launch_ready_percent = 100;
    st_ready_percent = 100;
    latency_jitter = 0;
    make_image(3, 16, 256, 16);
    while (img.warps != 16) make_image(3, 16, 256, 16);
    $display("tb_ceu_ctxsave_restore: full image, %0d warps, %0d blocks, %0d-cycle memory",
             img.warps, img.blocks, MemLatency);
    clear_counts();
    header_phase(16, 256, seen);
    start_cycle = cycle;
    records_phase(seen);
    bytes = 64 * (2 * img.warps + 8 * img.blocks);
    rate = real'(bytes) / real'(cycle - start_cycle);
    $display("tb_ceu_ctxsave_restore: %0d bytes in %0d cycles from the records start, %.2f B/cycle",
             bytes, cycle - start_cycle, rate);
    $display("tb_ceu_ctxsave_restore: %0d cycles from the first record read to the last line",
             last_record_line - first_record_cmd);
    check(faults == 0 && launches == 16 && total_writes == 8 * img.blocks, "full image restored");
    check(rate >= 24.0, $sformatf("restore rate %.2f B/cycle under 24", rate));
    set_state(img.ctx, `CEU_PST_ENABLED);
    reg_stall_every = 0;
  endtask

  // Every range check of the header and of a record
  task automatic test_checks();
    int k;
    logic [25:0] line;
    logic [511:0] saved;

    for (int n = 0; n < 19; n++) begin
      random_backpressure();
      make_image(n % Ctxs, 16, 256, -1);
      while (img.warps < 3 || img.blocks == 0) make_image(n % Ctxs, 16, 256, -1);
      line = line_of(img.base);
      case (n)
        0: begin
          mem[line][`CEU_SH_FORMAT] = `CEU_SAVE_FORMAT ^ 32'h0000_0100;
          restore_fault("format", img.base, 16, 256, 1);
        end
        1: begin
          mem[line][`CEU_SH_CTX] = 8'((img.ctx + 1) % Ctxs);
          restore_fault("context", img.base, 16, 256, 1);
        end
        2: begin
          mem[line][`CEU_SH_CTX] = 8'(img.ctx + 4);
          restore_fault("context out of range", img.base, 16, 256, 1);
        end
        3: begin
          mem[line][`CEU_SH_WARPS] = 8'd17;
          restore_fault("warps over 16", img.base, 16, 256, 1);
        end
        4: restore_fault("warps over the quota", img.base, img.warps - 1, 256, 1);
        5: begin
          mem[line][`CEU_SH_BLOCKS] = 16'd257;
          restore_fault("blocks over 256", img.base, 16, 256, 1);
        end
        6: restore_fault("blocks over the quota", img.base, 16, img.blocks - 1, 1);
        7: begin
          mem[line][`CEU_SH_BYTES] = mem[line][`CEU_SH_BYTES] + 32'd64;
          restore_fault("bytes", img.base, 16, 256, 1);
        end
        8: begin
          mem[line][128+8*1+:8] = 8'd33;
          restore_fault("directory entry over 32", img.base, 16, 256, 1);
        end
        9: begin
          if (img.warps < 16) begin
            mem[line][128+8*img.warps+:8] = 8'd1;
          end else begin
            mem[line][`CEU_SH_WARPS] = 8'd15;
          end
          restore_fault("directory entry past the warps", img.base, 16, 256, 1);
        end
        10: begin
          mem[line][`CEU_SH_BLOCKS] = 16'(img.blocks - 1);
          mem[line][`CEU_SH_BYTES] = 32'(64 + 128 * img.warps + 512 * (img.blocks - 1));
          restore_fault("directory sum", img.base, 16, 256, 1);
        end
        11: begin
          mem[line][256] = 1'b0;
          mem[line][`CEU_SH_WGS] = mem[line][`CEU_SH_WGS] - 8'd1;
          restore_fault("first bit 0 clear", img.base, 16, 256, 1);
        end
        12: begin
          if (img.warps < 16) begin
            mem[line][256+img.warps] = 1'b1;
            mem[line][`CEU_SH_WGS] = mem[line][`CEU_SH_WGS] + 8'd1;
          end else begin
            mem[line][`CEU_SH_WARPS] = 8'd15;
          end
          restore_fault("first bit past the warps", img.base, 16, 256, 1);
        end
        13: begin
          mem[line][`CEU_SH_WGS] = mem[line][`CEU_SH_WGS] + 8'd1;
          restore_fault("workgroup count", img.base, 16, 256, 1);
        end
        14: begin
          k = $urandom_range(0, img.warps - 1);
          mem[record_addr_line(k, 0)][`CEU_SS_DEPTH] = 8'd17;
          restore_fault("stack depth", {record_addr_line(k, 0), 6'd0}, 16, 256, 0);
        end
        15: begin
          k = $urandom_range(0, img.warps - 1);
          mem[record_addr_line(k, 0)][`CEU_SS_BLOCKS] = 8'(img.dir[k] + 1);
          restore_fault("record blocks", {record_addr_line(k, 0), 6'd0}, 16, 256, 0);
        end
        16: begin
          k = $urandom_range(0, img.warps - 1);
          mem[record_addr_line(k, 0)][`CEU_SS_WG_WARPS] = 8'(img.wg_size[k] + 1);
          restore_fault("record workgroup warps", {record_addr_line(k, 0), 6'd0}, 16, 256, 0);
        end
        17: begin
          // The limits themselves pass
          make_image(n % Ctxs, 16, 256, 16);
          while (img.warps != 16) make_image(n % Ctxs, 16, 256, 16);
          img.dir[0] = 32;
          img.dir[1] = 0;
          write_image();
          saved = mem[record_addr_line(15, 0)];
          saved[`CEU_SS_DEPTH] = 8'd16;
          mem[record_addr_line(15, 0)] = saved;
          $display("tb_ceu_ctxsave_restore: limits: 16 warps, 256 blocks, 32 blocks in a warp");
          restore_clean("limits");
        end
        default: begin
          k = img.warps - 1;
          mem[record_addr_line(k, 0)][`CEU_SS_WG_WARPS] = 8'd0;
          restore_fault("last record workgroup warps", {record_addr_line(k, 0), 6'd0}, 16, 256,
                        0);
        end
      endcase
      // The engine takes the next restore
      make_image((n + 1) % Ctxs, 16, 256, -1);
      restore_clean($sformatf("restore after check %0d", n));
    end
  endtask

  task automatic test_errors();
    int k;
    logic [25:0] bad;
    logic [25:0] other;

    for (int n = 0; n < 8; n++) begin
      random_backpressure();
      make_image(n % Ctxs, 16, 256, -1);
      while (img.warps < 2 || img.blocks == 0) make_image(n % Ctxs, 16, 256, -1);
      k = $urandom_range(0, img.warps - 1);
      case (n % 4)
        0: begin
          read_error[line_of(img.base)] = 1'b1;
          restore_fault("header read error", img.base, 16, 256, 1);
        end
        1: begin
          bad = record_addr_line(k, $urandom_range(0, 1));
          read_error[bad] = 1'b1;
          restore_fault("state line read error", {bad, 6'd0}, 16, 256, 0);
        end
        2: begin
          while (img.dir[k] == 0) k = $urandom_range(0, img.warps - 1);
          bad = record_addr_line(k, 2 + $urandom_range(0, 8 * img.dir[k] - 1));
          read_error[bad] = 1'b1;
          restore_fault("register line read error", {bad, 6'd0}, 16, 256, 0);
        end
        default: begin
          // Two failing lines: the lower one is reported
          bad = record_addr_line(k, 1);
          other = line_of(img.base) + 26'(1 + 2 * img.warps + 8 * img.blocks - 1);
          read_error[bad] = 1'b1;
          read_error[other] = 1'b1;
          restore_fault("two read errors", {bad, 6'd0}, 16, 256, 0);
        end
      endcase
      make_image((n + 1) % Ctxs, 16, 256, -1);
      restore_clean($sformatf("restore after error %0d", n));
    end
  endtask

  task automatic test_abort();
    bit seen;
    for (int n = 0; n < 9; n++) begin
      random_backpressure();
      make_image(n % Ctxs, 16, 256, -1);
      while (img.warps < 2 || img.blocks < 16) make_image(n % Ctxs, 16, 256, -1);
      clear_counts();
      case (n % 3)
        0: begin
          // In the records phase
          header_phase(16, 256, seen);
          clear_dispatch();
          rec_start <= 1'b1;
          rec_ctx <= 2'(img.ctx);
          @(posedge clk);
          rec_start <= 1'b0;
          // Abort before the last line can have landed, which takes two cycles
          // a line after the first read's latency. The first abort comes while
          // the landing buffer still has room.
          repeat ((n == 0) ? $urandom_range(20, 60) :
              $urandom_range(20, 150 + 2 * img.warps + 8 * img.blocks)) @(posedge clk);
          check(!rec_done && launches < img.warps, "records phase ended before the abort");
          set_state(img.ctx, `CEU_PST_DRAINING);
          stop_after = cycle + 4;
          $display("tb_ceu_ctxsave_restore: abort %0d after %0d launches, %0d lines in flight", n,
                   launches, reads_in_flight());
          wait_for(1'b1, 2000, "aborted records phase", seen);
          @(posedge clk);
        end
        1: begin
          // While the header read is in flight
          set_state(img.ctx, `CEU_PST_RESUMING);
          hdr_start <= 1'b1;
          hdr_ctx <= 2'(img.ctx);
          hdr_base <= img.base;
          hdr_quota_warps <= 5'd16;
          hdr_quota_blocks <= 9'd256;
          @(posedge clk);
          hdr_start <= 1'b0;
          repeat ($urandom_range(1, 100)) @(posedge clk);
          set_state(img.ctx, `CEU_PST_DRAINING);
          wait_for(1'b0, 2000, "aborted header phase", seen);
          @(posedge clk);
          check(resv_seen == 0, "reservation after an abort in the header phase");
        end
        default: begin
          // While the reservation waits
          resv_ready_percent = 0;
          set_state(img.ctx, `CEU_PST_RESUMING);
          hdr_start <= 1'b1;
          hdr_ctx <= 2'(img.ctx);
          hdr_base <= img.base;
          hdr_quota_warps <= 5'd16;
          hdr_quota_blocks <= 9'd256;
          @(posedge clk);
          hdr_start <= 1'b0;
          for (int wait_cycles = 0; wait_cycles < 2000 && !rs_resv_valid; wait_cycles++) begin
            @(posedge clk);
          end
          repeat ($urandom_range(1, 20)) @(posedge clk);
          check(rs_resv_valid, "reservation requested");
          set_state(img.ctx, `CEU_PST_DRAINING);
          wait_for(1'b0, 100, "header phase aborted at the reservation", seen);
          @(posedge clk);
          resv_ready_percent = 100;
        end
      endcase
      check(faults == 0, "fault after an abort");
      check(resumes[img.ctx] == 0, "resume done after an abort");
      check(reads_in_flight() == 0, "reads in flight after an abort");
      set_state(img.ctx, `CEU_PST_HALTED);
      make_image((n + 1) % Ctxs, 16, 256, -1);
      restore_clean($sformatf("restore after abort %0d", n));
    end
  endtask

  task automatic test_reset();
    bit seen;
    for (int n = 0; n < 6; n++) begin
      random_backpressure();
      make_image(n % Ctxs, 16, 256, -1);
      while (img.warps < 2 || img.blocks < 16) make_image(n % Ctxs, 16, 256, -1);
      clear_counts();
      header_phase(16, 256, seen);
      clear_dispatch();
      rec_start <= 1'b1;
      rec_ctx <= 2'(img.ctx);
      @(posedge clk);
      rec_start <= 1'b0;
      repeat ($urandom_range(10, 1200)) @(posedge clk);
      $display("tb_ceu_ctxsave_restore: reset %0d with %0d lines in flight", n, reads_in_flight());

      // A job in the first cycle after reset, its context already resuming
      rst_n <= 1'b0;
      ctx_pstate <= 12'(`CEU_PST_RESUMING) << (3 * ((n + 1) % Ctxs));
      @(posedge clk);
      make_image((n + 1) % Ctxs, 16, 256, -1);
      clear_counts();
      rst_n <= 1'b1;
      restore_clean($sformatf("restore right after reset %0d", n));
    end
  endtask

  // -------------------------------------------------------------------------
  // Main
  // -------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) $fatal(1, "tb_ceu_ctxsave_restore: +SEED missing");
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "tb_ceu_ctxsave_restore: +TEST missing");
    void'($urandom(seed));
    ctx_pstate = '0;
    hdr_start = 1'b0;
    rec_start = 1'b0;
    hdr_ctx = 2'd0;
    rec_ctx = 2'd0;
    hdr_base = 32'd0;
    hdr_quota_warps = 5'd0;
    hdr_quota_blocks = 9'd0;
    img.ctx = 0;
    clear_dispatch();
    clear_counts();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("tb_ceu_ctxsave_restore: test %s, landing buffer of %0d lines", test_name, RingLines);
    case (test_name)
      "random": test_random();
      "rate": test_rate();
      "checks": test_checks();
      "errors": test_errors();
      "abort": test_abort();
      "reset": test_reset();
      default: $fatal(1, "tb_ceu_ctxsave_restore: unknown test %s", test_name);
    endcase

    repeat (10) @(posedge clk);
    check(busy == '0, "engine busy at the end");
    $display("tb_ceu_ctxsave_restore: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #50ms;
    $display("tb_ceu_ctxsave_restore: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_ceu_ctxsave_restore: time out");
  end

endmodule
