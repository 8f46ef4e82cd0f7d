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
    input logic [1:0] fpu_alloc_buf,
    input logic [`CEU_ISS_W-1:0] fpu_alloc_bus,
    input logic int_feed_valid,
    input logic int_feed_ready,
    input logic [`CEU_PTAG_W-1:0] int_feed_tag,
    input logic int_alloc_valid,
    input logic [1:0] int_alloc_buf,
    input logic [`CEU_ISS_W-1:0] int_alloc_bus
);

  import ceu_tb_pkg::*;

  // Open instruction of each result buffer, per pipe
  logic [`CEU_ISS_W-1:0] open_iss[2][4];
  int open_cycles[2][4];
  bit open_valid[2][4];

  task automatic track(int pipe, logic feed_valid, logic feed_ready, logic [`CEU_PTAG_W-1:0] tag,
                       logic alloc_valid, logic [1:0] alloc_buf, logic [`CEU_ISS_W-1:0] alloc_bus);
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

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (open_valid[p, b]) open_valid[p][b] = 0;
    end else begin
      ceu_obs::cycle++;
      for (int port = 0; port < `CEU_RET_PORTS; port++) begin
        // The first three writes of a SAMPLE are checked at the register file, not retired
        if (ret_valid[port] && !(port == `CEU_RET_MSG && ret_bus[port*`CEU_RET_W+`CEU_RET_PART]))
          ceu_obs::retires.push_back(ceu_obs::decode(port, ret_bus[port*`CEU_RET_W+:`CEU_RET_W]));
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
