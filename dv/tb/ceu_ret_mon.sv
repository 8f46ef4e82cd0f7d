// Retire and pipe occupancy monitor

`include "ceu_defs.vh"

module ceu_ret_mon (
    input logic clk,
    input logic rst_n,
    input logic [`CEU_RET_PORTS-1:0] ret_valid,
    input logic [`CEU_RET_PORTS*`CEU_RET_W-1:0] ret_bus,
    input logic fpu_feed_valid,
    input logic fpu_feed_ready,
    input logic [`CEU_PTAG_W-1:0] fpu_feed_tag,
    input logic fpu_alloc_valid,
    input logic [`CEU_WQ_ID_W-1:0] fpu_alloc_buf,
    input logic [`CEU_ISS_W-1:0] fpu_alloc_bus,
    input logic int_feed_valid,
    input logic int_feed_ready,
    input logic [`CEU_PTAG_W-1:0] int_feed_tag,
    input logic int_alloc_valid,
    input logic [`CEU_WQ_ID_W-1:0] int_alloc_buf,
    input logic [`CEU_ISS_W-1:0] int_alloc_bus
);

  import ceu_tb_pkg::*;

  // Partial writes of load-store instructions, per slot and sequence number
  ceu_retire_t parts[int unsigned][$];

  // Merge the partial writes into the retire event, so the union is compared at retirement.
  // A piece writes the destination (and with DST_PAIR its pair), or the second register of the
  // pair alone when its DST is one above the retiring one.
  function automatic ceu_retire_t merge(ceu_retire_t ev);
    int unsigned key = (ev.slot << 8) | ev.seq;
    logic [15:0] low_mask = ev.dst_wr ? ev.wmask : 16'h0;
    logic [15:0] high_mask = (ev.dst_wr && ev.dst_pair) ? ev.wmask : 16'h0;
    ceu_retire_t pieces[$];
    if (!parts.exists(key)) return ev;

    // A retirement that writes nothing (a dropped load) takes its register from the pieces
    if (!ev.dst_wr && parts[key].size() > 0) begin
      ev.dst = parts[key][0].dst;
      ev.dst_pair = parts[key][0].dst_pair;
    end
    pieces = parts[key];
    foreach (pieces[i]) begin
      ceu_retire_t piece = pieces[i];
      bit high_only = (piece.dst == ev.dst + 1) && !piece.dst_pair;
      if (!piece.dst_wr) continue;
      if (!high_only && piece.dst != ev.dst)
        ceu_obs::error($sformatf("slot %0d seq %0d: piece writes r%0d, the instruction r%0d",
                                 ev.slot, ev.seq, piece.dst, ev.dst));
      for (int c = 0; c < `CEU_CHANNELS; c++) begin
        if (!piece.wmask[c]) continue;
        if (high_only) begin
          ev.data_hi[c] = piece.data[c];
          high_mask[c]  = 1;
          continue;
        end
        if (low_mask[c] || (piece.dst_pair && high_mask[c]))
          ceu_obs::error($sformatf("slot %0d seq %0d: channel %0d written by two pieces", ev.slot,
                                   ev.seq, c));
        ev.data[c] = piece.data[c];
        low_mask[c] = 1;
        if (piece.dst_pair) begin
          ev.data_hi[c] = piece.data_hi[c];
          high_mask[c]  = 1;
        end
      end
      ev.dst_wr = 1;
    end
    if (ev.dst_pair && high_mask != low_mask)
      ceu_obs::error($sformatf("slot %0d seq %0d: pair halves written for channels %h and %h",
                               ev.slot, ev.seq, low_mask, high_mask));
    ev.wmask = low_mask;
    parts.delete(key);
    return ev;
  endfunction

  // Open instruction of each result buffer, per pipe
  logic [`CEU_ISS_W-1:0] open_iss[2][`CEU_WQ_DEPTH];
  int open_cycles[2][`CEU_WQ_DEPTH];
  bit open_valid[2][`CEU_WQ_DEPTH];

  task automatic track(int pipe, logic feed_valid, logic feed_ready, logic [`CEU_PTAG_W-1:0] tag,
                       logic alloc_valid, logic [`CEU_WQ_ID_W-1:0] alloc_buf, logic [`CEU_ISS_W-1:0] alloc_bus);
    ceu_occupancy_t record;
    int buffer;
    if (alloc_valid) begin
      if (open_valid[pipe][alloc_buf])
        ceu_obs::error($sformatf("pipe %0d buffer %0d allocated while open", pipe, alloc_buf));
      open_iss[pipe][alloc_buf] = alloc_bus;
      open_cycles[pipe][alloc_buf] = 0;
      open_valid[pipe][alloc_buf] = 1;
    end
    if (feed_valid && feed_ready) begin
      ceu_obs::busy[pipe]++;
      buffer = tag[`CEU_PTAG_BUF];
      if (!open_valid[pipe][buffer]) begin
        ceu_obs::error($sformatf("pipe %0d fed buffer %0d with no allocation", pipe, buffer));
      end else begin
        if (tag[`CEU_PTAG_FIRST] != (open_cycles[pipe][buffer] == 0))
          ceu_obs::error(
              $sformatf(
              "pipe %0d buffer %0d FIRST flag at cycle %0d", pipe, buffer, open_cycles[pipe][buffer]
              ));
        open_cycles[pipe][buffer]++;
        if (tag[`CEU_PTAG_LAST]) begin
          record.pipe = pipe;
          record.slot = open_iss[pipe][buffer][`CEU_ISS_SLOT];
          record.seq = open_iss[pipe][buffer][`CEU_ISS_SEQ];
          record.exec = open_iss[pipe][buffer][`CEU_ISS_EXEC];
          record.mode = open_iss[pipe][buffer][`CEU_ISS_MODE];
          record.op = open_iss[pipe][buffer][7:0];
          record.cycles = open_cycles[pipe][buffer];
          ceu_obs::occupancy.push_back(record);
          open_valid[pipe][buffer] = 0;
        end
      end
    end
  endtask

  // Take nothing while the core's logic is in reset, which lasts to the first cycle with rst_n
  // high
  logic rst_seen = 1'b0;
  always @(posedge clk) rst_seen <= rst_n;

  always @(posedge clk) begin
    if (!rst_n || !rst_seen) begin
      foreach (open_valid[p, b]) open_valid[p][b] = 0;
      parts.delete();
    end else begin
      ceu_obs::cycle++;
      for (int port = 0; port < `CEU_RET_PORTS; port++) begin
        logic [`CEU_RET_W-1:0] bus;
        ceu_retire_t ev;
        if (!ret_valid[port]) continue;
        bus = ret_bus[port*`CEU_RET_W+:`CEU_RET_W];
        // The first writes of a SAMPLE are checked at the register file, not retired
        if (port == `CEU_RET_MSG && bus[`CEU_RET_PART]) continue;
        ev  = ceu_obs::decode(port, bus);
        if (port == `CEU_RET_LSU_WB && bus[`CEU_RET_PART]) begin
          parts[(ev.slot<<8)|ev.seq].push_back(ev);
          continue;
        end
        if (port == `CEU_RET_LSU_WB) ev = merge(ev);
        ceu_obs::retires.push_back(ev);
      end
      track(0, fpu_feed_valid, fpu_feed_ready, fpu_feed_tag, fpu_alloc_valid, fpu_alloc_buf,
            fpu_alloc_bus);
      track(1, int_feed_valid, int_feed_ready, int_feed_tag, int_alloc_valid, int_alloc_buf,
            int_alloc_bus);
    end
  end

endmodule

bind ceu_core ceu_ret_mon u_ret_mon (
    .clk            (clk),
    .rst_n          (rst_n),
    .ret_valid      (ret_valid),
    .ret_bus        (ret_bus),
    .fpu_feed_valid (fpu_feed_valid),
    .fpu_feed_ready (fpu_feed_ready),
    .fpu_feed_tag   (fpu_feed_tag),
    .fpu_alloc_valid(fpu_alloc_valid),
    .fpu_alloc_buf  (fpu_alloc_buf),
    .fpu_alloc_bus  (fpu_alloc_bus),
    .int_feed_valid (int_feed_valid),
    .int_feed_ready (int_feed_ready),
    .int_feed_tag   (int_feed_tag),
    .int_alloc_valid(int_alloc_valid),
    .int_alloc_buf  (int_alloc_buf),
    .int_alloc_bus  (int_alloc_bus)
);
