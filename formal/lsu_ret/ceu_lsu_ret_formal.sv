// Return unit completion proof harness

`include "ceu_defs.vh"

module ceu_lsu_ret_formal (
    input logic                       clk,
    input logic                       itab_alloc_valid,
    input logic [    `CEU_ITAB_W-1:0] itab_alloc_id,
    input logic [     `CEU_ISS_W-1:0] itab_alloc_bus,
    input logic [`CEU_CONTEXTS*2-1:0] ctx_state,
    input logic                       l1_piece_valid,
    input logic [      `CEU_LP_W-1:0] l1_piece_bus,
    input logic                       slm_piece_valid,
    input logic [      `CEU_LP_W-1:0] slm_piece_bus,
    input logic                       drop_piece_valid,
    input logic [      `CEU_LP_W-1:0] drop_piece_bus,
    input logic                       rf_wr_ready
);

  localparam int Channels = `CEU_CHANNELS;
  localparam int ItabW = `CEU_ITAB_W;

  logic                     started = 1'b0;
  logic                     active = 1'b0;
  logic                     rst_n;
  logic                     itab_free;
  logic [        ItabW-1:0] itab_free_id;
  logic                     l1_piece_ready;
  logic                     slm_piece_ready;
  logic                     drop_piece_ready;
  logic                     rf_wr_valid;
  logic [              1:0] rf_wr_bank;
  logic [   `CEU_ROW_W-1:0] rf_wr_row;
  logic [   `CEU_VEC_W-1:0] rf_wr_data;
  logic [     Channels-1:0] rf_wr_mask;
  logic                     ret_valid;
  logic [   `CEU_RET_W-1:0] ret_bus;
  logic                     rel_valid;
  logic [  `CEU_SLOT_W-1:0] rel_slot;
  logic [ `CEU_SB_ID_W-1:0] rel_id;
  logic                     mem_dec_valid;
  logic [  `CEU_SLOT_W-1:0] mem_dec_slot;
  logic                     fault_valid;
  logic [  `CEU_FREP_W-1:0] fault_report;
  logic [`CEU_CONTEXTS-1:0] ctx_busy;

  // Follow the unit's own reset register, which leaves reset a cycle after
  // rst_n rises and clears the unit at the end of that cycle
  always_ff @(posedge clk) started <= 1'b1;
  always_ff @(posedge clk) active <= started;
  assign rst_n = started;

  ceu_lsu_ret dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .itab_free       (itab_free),
      .itab_free_id    (itab_free_id),
      .itab_alloc_valid(itab_alloc_valid),
      .itab_alloc_id   (itab_alloc_id),
      .itab_alloc_bus  (itab_alloc_bus),
      .ctx_state       (ctx_state),
      .l1_piece_valid  (l1_piece_valid),
      .l1_piece_ready  (l1_piece_ready),
      .l1_piece_bus    (l1_piece_bus),
      .slm_piece_valid (slm_piece_valid),
      .slm_piece_ready (slm_piece_ready),
      .slm_piece_bus   (slm_piece_bus),
      .drop_piece_valid(drop_piece_valid),
      .drop_piece_ready(drop_piece_ready),
      .drop_piece_bus  (drop_piece_bus),
      .rf_wr_valid     (rf_wr_valid),
      .rf_wr_ready     (rf_wr_ready),
      .rf_wr_bank      (rf_wr_bank),
      .rf_wr_row       (rf_wr_row),
      .rf_wr_data      (rf_wr_data),
      .rf_wr_mask      (rf_wr_mask),
      .ret_valid       (ret_valid),
      .ret_bus         (ret_bus),
      .rel_valid       (rel_valid),
      .rel_slot        (rel_slot),
      .rel_id          (rel_id),
      .mem_dec_valid   (mem_dec_valid),
      .mem_dec_slot    (mem_dec_slot),
      .fault_valid     (fault_valid),
      .fault_report    (fault_report),
      .unit_ctx_busy   ('0),
      .ctx_busy        (ctx_busy)
  );

  // Allocate any free entry. The address unit takes the entry the table
  // offered in the cycle before, which is still free.
  always_comb assume (!itab_alloc_valid || !dut.busy_reg[itab_alloc_id]);

  // One entry, chosen freely and then fixed, is followed
  logic [ItabW-1:0] track;
  always_ff @(posedge clk) track <= track;

  // Piece taken this cycle
  logic                piece_take;
  logic [   ItabW-1:0] piece_itab;
  logic [Channels-1:0] piece_mask;

  always_comb begin
    piece_take = 1'b1;
    piece_itab = l1_piece_bus[`CEU_LP_ITAB];
    piece_mask = l1_piece_bus[`CEU_LP_MASK];
    if (slm_piece_valid && slm_piece_ready) begin
      piece_itab = slm_piece_bus[`CEU_LP_ITAB];
      piece_mask = slm_piece_bus[`CEU_LP_MASK];
    end else if (drop_piece_valid && drop_piece_ready) begin
      piece_itab = drop_piece_bus[`CEU_LP_ITAB];
      piece_mask = drop_piece_bus[`CEU_LP_MASK];
    end else if (!(l1_piece_valid && l1_piece_ready)) begin
      piece_take = 1'b0;
    end
  end

  // Shadow of the followed entry
  logic                live;
  logic                any_piece;
  logic [Channels-1:0] exec;
  logic [Channels-1:0] sent;
  logic                dst_wr;
  logic [Channels-1:0] written_lo;
  logic [Channels-1:0] written_hi;
  logic [Channels-1:0] reported;

  wire                 alloc_here = itab_alloc_valid && itab_alloc_id == track;
  wire                 take_here = piece_take && piece_itab == track;
  wire                 complete = live && any_piece && sent == exec;
  wire                 retire_here = dut.retire && dut.report_itab_reg == track;
  wire                 write_here = rf_wr_valid && rf_wr_ready && dut.s2_itab_reg == track;
  wire                 report_here = write_here && dut.last_write;

  // Pieces of the followed entry cover its channels once, while it is live
  always_comb assume (!take_here || (live && !complete && (piece_mask & ~(exec & ~sent)) == '0));

  always_ff @(posedge clk) begin
    if (!active) begin
      live <= 1'b0;
      any_piece <= 1'b0;
      sent <= '0;
      written_lo <= '0;
      written_hi <= '0;
      reported <= '0;
    end else begin
      if (alloc_here) begin
        live <= 1'b1;
        any_piece <= 1'b0;
        exec <= itab_alloc_bus[`CEU_ISS_EXEC];
        dst_wr <= itab_alloc_bus[`CEU_ISS_INFO] >> `CEU_INFO_DST_WR;
        sent <= '0;
        written_lo <= '0;
        written_hi <= '0;
        reported <= '0;
      end else begin
        if (retire_here) live <= 1'b0;
        if (take_here) begin
          any_piece <= 1'b1;
          sent <= sent | piece_mask;
        end
        if (write_here && !dut.s2_second_reg) written_lo <= written_lo | rf_wr_mask;
        if (write_here && dut.s2_second_reg) written_hi <= written_hi | rf_wr_mask;
        if (report_here) reported <= reported | rf_wr_mask;
      end
    end
  end

  // Pieces of the followed entry inside the unit
  wire [ItabW-1:0] s1_itab = dut.s1_piece_reg[6:0];
  wire [Channels-1:0] s1_mask = dut.s1_piece_reg[22:7];
  wire s1_here = dut.s1_valid_reg && s1_itab == track;
  wire s2_here = dut.s2_valid_reg && dut.s2_itab_reg == track;
  wire report_final_here = dut.report_valid_reg && dut.report_final_reg &&
      dut.report_itab_reg == track;
  wire [Channels-1:0] in_unit = s1_here ? s1_mask : '0;
  wire [Channels-1:0] pending = dut.pending_reg[track];

  // Properties: retirement only once and only after the last piece, no
  // channel written twice, and every channel written when nothing failed
  always_comb begin
    if (active) begin
      if (retire_here) assert (live && complete && !s1_here);
      if (write_here && !dut.s2_second_reg) assert ((rf_wr_mask & written_lo) == '0);
      if (write_here && dut.s2_second_reg) assert ((rf_wr_mask & written_hi) == '0);
      if (retire_here && dst_wr && !ret_bus[`CEU_RET_FAULT])
        assert ((reported | (report_here ? rf_wr_mask : '0)) == exec);
    end
  end

  // Count the cycles with the register file ready, from the cycle after the
  // last piece of the followed entry was taken until it retires from the
  // report register
  logic [3:0] ready_wait;

  always_ff @(posedge clk) begin
    if (!active || !complete || retire_here) ready_wait <= '0;
    else if (rf_wr_ready && ready_wait != 4'hf) ready_wait <= ready_wait + 1'b1;
  end

  // Work left before the followed entry retires, in cycles with the register
  // file ready. Its last piece is the youngest of its pieces in the unit, and
  // it needs its move to stage 2, the writes left in stage 2, two writes of
  // its own, and the move to the report register.
  wire [1:0] s2_writes_left = (dut.s2_valid_reg && dut.s2_write_reg) ?
      ((dut.s2_pair && !dut.s2_second_reg) ? 2'd2 : 2'd1) : 2'd0;
  wire [3:0] work_left = s1_here ? 4'd4 + 4'(s2_writes_left) :
      s2_here ? 4'd1 + 4'(s2_writes_left) : 4'd0;

  // The entry retires within six such cycles
  always_comb if (active) assert (ready_wait <= 4'd6);

  // Invariants that make the properties inductive
  always_comb begin
    if (active) begin
      assert (dut.busy_reg[track] == live);
      assert (!(s1_here || s2_here) || live);
      assert (!live || pending == ((exec & ~sent) | in_unit));
      assert ((in_unit & ~sent) == '0);
      assert (!live || ((written_lo | written_hi | reported) & ~(exec & ~pending)) == '0);
      assert (!complete || s1_here || (s2_here && dut.s2_final_reg) || report_final_here);
      assert (!report_final_here || (complete && !s1_here && !s2_here));
      assert (!report_final_here || dut.report_fault_reg == dut.err_reg[track]);
      assert (!(s2_here && dut.s2_final_reg) || (complete && !s1_here));
      assert (!(s2_here && dut.s2_write_reg) || (dut.s2_mask_reg & ~(exec & ~pending)) == '0);
      assert (!(s2_here && dut.s2_write_reg && !dut.s2_second_reg) ||
              (dut.s2_mask_reg & (written_lo | written_hi | reported)) == '0);
      assert (!(s2_here && dut.s2_write_reg && dut.s2_second_reg) ||
              (dut.s2_mask_reg & (written_hi | reported)) == '0);
      assert (!live || (reported & ~written_lo) == '0);
      assert (!live || (written_hi & ~written_lo) == '0);
      assert (!live || (sent & ~exec) == '0);
      assert (!(dut.s2_valid_reg && dut.s2_write_reg) || dut.s2_mask_reg != '0);
      assert (any_piece || (sent == '0 && !s1_here && !s2_here));
      assert (!(complete && s1_here) || s1_mask != '0 || (exec == '0 && !s2_here));
      assert (!live || dut.u_table.g_flops.mem[track][dut.T_DST_WR] == dst_wr);
      assert (!s1_here || dut.entry_dst_wr == dst_wr);
      assert (!s2_here || dut.s2_entry_reg[dut.T_DST_WR] == dst_wr);
      assert (!(s2_here && dut.s2_final_reg) || dut.s2_fault_reg == dut.err_reg[track]);
      assert (!live || !dst_wr || dut.err_reg[track] ||
              (exec & ~pending) == (reported | ((s2_here && dut.s2_write_reg) ? dut.s2_mask_reg : '0)));
      assert (!dut.s2_second_reg || (dut.s2_valid_reg && dut.s2_write_reg && dut.s2_pair));
      assert (!(s2_here && dut.s2_second_reg) || (dut.s2_mask_reg & ~written_lo) == '0);
      assert (!complete || 5'(ready_wait) + 5'(work_left) <= 5'd6);
    end
  end

endmodule
