// Sampler and render-target message unit

`include "ceu_defs.vh"

module ceu_msg (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              in_valid,
    output wire                              in_ready,
    // Message instructions use no SRC2 latch, no SRC0 or SRC1 address and no
    // operand schedule
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            `CEU_ISS_W-1:0] in_bus,
    input  wire [`CEU_LSRC_N*`CEU_VEC_W-1:0] in_src,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       `CEU_CONTEXTS*2-1:0] ctx_state,
    input  wire                              free_valid,
    input  wire [           `CEU_SLOT_W-1:0] free_slot,
    output wire                              src_done_valid,
    output wire [           `CEU_SLOT_W-1:0] src_done_slot,
    output wire                              rf_wr_valid,
    input  wire                              rf_wr_ready,
    output wire [                       1:0] rf_wr_bank,
    output wire [            `CEU_ROW_W-1:0] rf_wr_row,
    output wire [            `CEU_VEC_W-1:0] rf_wr_data,
    output wire [                      15:0] rf_wr_mask,
    output wire                              rel_valid,
    output wire [           `CEU_SLOT_W-1:0] rel_slot,
    output wire [          `CEU_SB_ID_W-1:0] rel_id,
    output wire                              ret_valid,
    output wire [            `CEU_RET_W-1:0] ret_bus,
    output wire                              fault_valid,
    output wire [           `CEU_FREP_W-1:0] fault_report,
    output wire                              error_pulse,
    output wire [         `CEU_CONTEXTS-1:0] ctx_busy,
    output wire [            `CEU_WARPS-1:0] slot_full,
    output wire                              sample_room,
    output wire                              rt_room,
    output wire                              m_sampler_req_tvalid,
    input  wire                              m_sampler_req_tready,
    output wire [       `CEU_MSG_DATA_W-1:0] m_sampler_req_tdata,
    output wire                              m_sampler_req_tlast,
    input  wire                              s_sampler_rsp_tvalid,
    output wire                              s_sampler_rsp_tready,
    input  wire [       `CEU_MSG_DATA_W-1:0] s_sampler_rsp_tdata,
    input  wire                              s_sampler_rsp_tlast,
    output wire                              m_rt_tvalid,
    input  wire                              m_rt_tready,
    output wire [       `CEU_MSG_DATA_W-1:0] m_rt_tdata,
    output wire                              m_rt_tlast
);

  localparam CHANNELS = `CEU_CHANNELS;
  localparam WORD = `CEU_DATA_W;
  localparam VEC_W = `CEU_VEC_W;
  localparam BEAT_W = `CEU_MSG_DATA_W;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam CTX_W = `CEU_CTX_W;
  localparam PHYS_W = `CEU_PHYS_W;

  // Two tags per warp slot, tag = {slot, way}
  localparam TAG_W = SLOT_W + 1;
  localparam SAMPLE_BEATS = 4;
  localparam RT_BEATS = 8;

  // Request header fields
  localparam HDR_TAG_LSB = 0;
  localparam HDR_CTX_LSB = 8;
  localparam HDR_SLOT_LSB = 10;
  localparam HDR_MASK_LSB = 16;
  localparam HDR_INDEX_LSB = 32;

  // Register the block's reset, which the unit runs on
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  // Take the collected instruction into the input stage
  // The stage lets in_ready and every output come from registers, so no
  // port of the unit reaches another through logic.
  reg stage_valid_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`CEU_ISS_W-1:0] stage_bus_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`CEU_LSRC_SRC1_HI*VEC_W+VEC_W-1:0] stage_src_reg;
  wire take;
  wire stage_load = in_valid && !stage_valid_reg;

  assign in_ready = !stage_valid_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= stage_load || (stage_valid_reg && !take);
    end
  end

  always @(posedge clk) begin
    if (stage_load) begin
      stage_bus_reg <= in_bus;
      stage_src_reg <= in_src[`CEU_LSRC_SRC1_HI*VEC_W+VEC_W-1:0];
    end
  end

  // Decode the staged instruction
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_INSTR_W-1:0] instr = stage_bus_reg[`CEU_ISS_INSTR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] slot = stage_bus_reg[`CEU_ISS_SLOT];
  wire [CTX_W-1:0] ctx = stage_bus_reg[`CEU_ISS_CTX];
  wire [CHANNELS-1:0] exec = stage_bus_reg[`CEU_ISS_EXEC];
  wire [WORD-1:0] imm = instr[`CEU_I_IMM];
  wire is_sample = (instr[`CEU_I_OP] == `CEU_OP_SAMPLE);

  // Zero the channels outside the execution mask
  function automatic [VEC_W-1:0] masked;
    input [VEC_W-1:0] value;
    input [CHANNELS-1:0] mask;
    integer channel;
    begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        masked[channel*WORD+:WORD] = value[channel*WORD+:WORD] & {WORD{mask[channel]}};
      end
    end
  endfunction

  wire [VEC_W-1:0] coord_u = stage_src_reg[`CEU_LSRC_SRC0_LO*VEC_W+:VEC_W];
  wire [VEC_W-1:0] coord_v = instr[`CEU_I_IMMEN] ? {CHANNELS{imm}} :
      stage_src_reg[`CEU_LSRC_SRC1_LO*VEC_W+:VEC_W];

  // Pick a free tag of the slot
  wire [(1<<TAG_W)-1:0] tag_valid;
  wire [1:0] slot_tags = tag_valid[{slot, 1'b0}+:2];
  wire tag_free = ~&slot_tags;
  wire [TAG_W-1:0] alloc_tag = {slot, slot_tags[0]};

  // Accept when the instruction's own path can take it
  wire smp_empty;
  wire smp_holding;
  wire rt_empty;
  wire rsp_claim;

  wire sample_ok = smp_empty && tag_free;
  wire rt_ok = rt_empty && !rsp_claim;
  assign take = stage_valid_reg && (is_sample ? sample_ok : rt_ok);
  wire sample_accept = take && is_sample;
  wire rt_accept = take && !is_sample;

  // Build the request headers
  function automatic [BEAT_W-1:0] header;
    input [7:0] tag;
    input [CTX_W-1:0] head_ctx;
    input [SLOT_W-1:0] head_slot;
    input [CHANNELS-1:0] head_mask;
    input [WORD-1:0] head_index;
    begin
      header = {BEAT_W{1'b0}};
      header[HDR_TAG_LSB+:8] = tag;
      header[HDR_CTX_LSB+:CTX_W] = head_ctx;
      header[HDR_SLOT_LSB+:SLOT_W] = head_slot;
      header[HDR_MASK_LSB+:CHANNELS] = head_mask;
      header[HDR_INDEX_LSB+:WORD] = head_index;
    end
  endfunction

  wire [BEAT_W-1:0] sample_header = header({{8 - TAG_W{1'b0}}, alloc_tag}, ctx, slot, exec, imm);
  wire [BEAT_W-1:0] rt_header = header(8'd0, ctx, slot, exec, imm);
  wire [SAMPLE_BEATS*BEAT_W-1:0] sample_data = {masked(coord_v, exec), masked(coord_u, exec)};
  wire [RT_BEATS*BEAT_W-1:0] rt_data = {
    masked(stage_src_reg[`CEU_LSRC_SRC1_HI*VEC_W+:VEC_W], exec),
    masked(stage_src_reg[`CEU_LSRC_SRC1_LO*VEC_W+:VEC_W], exec),
    masked(stage_src_reg[`CEU_LSRC_SRC0_HI*VEC_W+:VEC_W], exec),
    masked(stage_src_reg[`CEU_LSRC_SRC0_LO*VEC_W+:VEC_W], exec)
  };

  // Keep the waiting SAMPLE's identity for its start or drop
  reg [TAG_W-1:0] smp_tag_reg;
  reg [CTX_W-1:0] smp_ctx_reg;
  reg [CTX_W-1:0] rt_ctx_reg;

  always @(posedge clk) begin
    if (sample_accept) begin
      smp_tag_reg <= alloc_tag;
      smp_ctx_reg <= ctx;
    end
    if (rt_accept) begin
      rt_ctx_reg <= ctx;
    end
  end

  // Start the SAMPLE packet, or drop it when its context stopped
  wire smp_ctx_enabled = (ctx_state[smp_ctx_reg*2+:2] == `CEU_CTX_ENABLED);
  wire smp_start = smp_holding && smp_ctx_enabled;
  wire smp_drop = smp_holding && !smp_ctx_enabled && !rsp_claim && !rt_accept;

  ceu_msg_send #(
      .DATA_BEATS(SAMPLE_BEATS)
  ) u_sample_send (
      .clk        (clk),
      .rst_n      (rst_n_reg),
      .load_valid (sample_accept),
      .load_start (1'b0),
      .load_header(sample_header),
      .load_data  (sample_data),
      .start      (smp_start),
      .drop       (smp_drop),
      .empty      (smp_empty),
      .holding    (smp_holding),
      .m_tvalid   (m_sampler_req_tvalid),
      .m_tready   (m_sampler_req_tready),
      .m_tdata    (m_sampler_req_tdata),
      .m_tlast    (m_sampler_req_tlast)
  );

  // Send every RTWRITE at once
  // Every RTWRITE that reaches the unit was granted before its context
  // stopped issuing, so it completes like any older instruction and writes
  // memory also after a fault or kill. It starts as it is loaded, so its
  // sender never holds.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rt_holding;
  /* verilator lint_on UNUSEDSIGNAL */

  ceu_msg_send #(
      .DATA_BEATS(RT_BEATS)
  ) u_rt_send (
      .clk        (clk),
      .rst_n      (rst_n_reg),
      .load_valid (rt_accept),
      .load_start (1'b1),
      .load_header(rt_header),
      .load_data  (rt_data),
      .start      (1'b0),
      .drop       (1'b0),
      .empty      (rt_empty),
      .holding    (rt_holding),
      .m_tvalid   (m_rt_tvalid),
      .m_tready   (m_rt_tready),
      .m_tdata    (m_rt_tdata),
      .m_tlast    (m_rt_tlast)
  );

  // Tag table
  wire [TAG_W-1:0] look_tag;
  wire look_valid;
  wire look_sent;
  wire look_orphan;
  wire [CTX_W-1:0] look_ctx;
  wire [`CEU_SB_ID_W-1:0] look_sb_id;
  wire [`CEU_SEQ_W-1:0] look_seq;
  wire [`CEU_PC_W-1:0] look_pc;
  wire [`CEU_REG_W-1:0] look_dst;
  wire [CHANNELS-1:0] look_exec;
  wire [4*PHYS_W-1:0] look_phys;
  wire rsp_done;
  wire [`CEU_CONTEXTS-1:0] tags_busy;

  // Waiting SAMPLE fields, read back from the table for a drop
  wire drop_orphan;
  wire [`CEU_SB_ID_W-1:0] drop_sb_id;
  wire [`CEU_SEQ_W-1:0] drop_seq;
  wire [`CEU_PC_W-1:0] drop_pc;
  wire [`CEU_REG_W-1:0] drop_dst;
  wire [CHANNELS-1:0] drop_exec;

  ceu_msg_tags #(
      .TAG_W(TAG_W)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n_reg),
      .alloc_valid(sample_accept),
      .alloc_tag(alloc_tag),
      .alloc_ctx(ctx),
      .alloc_sb_id(stage_bus_reg[`CEU_ISS_SB_ID]),
      .alloc_seq(stage_bus_reg[`CEU_ISS_SEQ]),
      .alloc_pc(stage_bus_reg[`CEU_ISS_PC]),
      .alloc_dst(instr[`CEU_I_DST]),
      .alloc_exec(exec),
      .alloc_phys({
        stage_bus_reg[`CEU_ISS_SRC2_PB],
        stage_bus_reg[`CEU_ISS_SRC2_PA],
        stage_bus_reg[`CEU_ISS_DST_PB],
        stage_bus_reg[`CEU_ISS_DST_PA]
      }),
      .sent_valid(smp_start),
      .sent_tag(smp_tag_reg),
      .drop_valid(smp_drop),
      .drop_tag(smp_tag_reg),
      .done_valid(rsp_done),
      .done_tag(look_tag),
      .free_valid(free_valid),
      .free_slot(free_slot),
      .look_tag(look_tag),
      .look_valid(look_valid),
      .look_sent(look_sent),
      .look_orphan(look_orphan),
      .look_ctx(look_ctx),
      .look_sb_id(look_sb_id),
      .look_seq(look_seq),
      .look_pc(look_pc),
      .look_dst(look_dst),
      .look_exec(look_exec),
      .look_phys(look_phys),
      .drop_look_tag(smp_tag_reg),
      .drop_orphan(drop_orphan),
      .drop_sb_id(drop_sb_id),
      .drop_seq(drop_seq),
      .drop_pc(drop_pc),
      .drop_dst(drop_dst),
      .drop_exec(drop_exec),
      .entry_valid(tag_valid),
      .ctx_busy(tags_busy)
  );

  // Responses
  wire rsp_rel_valid;
  wire [SLOT_W-1:0] rsp_rel_slot;
  wire [`CEU_SB_ID_W-1:0] rsp_rel_id;
  wire rsp_ret_valid;
  wire [`CEU_RET_W-1:0] rsp_ret_bus;
  wire rsp_fault_valid;
  wire [`CEU_FREP_W-1:0] rsp_fault_report;
  wire rsp_error_pulse;

  ceu_msg_rsp #(
      .TAG_W(TAG_W)
  ) u_rsp (
      .clk         (clk),
      .rst_n       (rst_n_reg),
      .ctx_state   (ctx_state),
      .free_valid  (free_valid),
      .free_slot   (free_slot),
      .s_tvalid    (s_sampler_rsp_tvalid),
      .s_tready    (s_sampler_rsp_tready),
      .s_tdata     (s_sampler_rsp_tdata),
      .s_tlast     (s_sampler_rsp_tlast),
      .look_tag    (look_tag),
      .look_valid  (look_valid),
      .look_sent   (look_sent),
      .look_orphan (look_orphan),
      .look_ctx    (look_ctx),
      .look_sb_id  (look_sb_id),
      .look_seq    (look_seq),
      .look_pc     (look_pc),
      .look_dst    (look_dst),
      .look_exec   (look_exec),
      .look_phys   (look_phys),
      .done_valid  (rsp_done),
      .claim       (rsp_claim),
      .rf_wr_valid (rf_wr_valid),
      .rf_wr_ready (rf_wr_ready),
      .rf_wr_bank  (rf_wr_bank),
      .rf_wr_row   (rf_wr_row),
      .rf_wr_data  (rf_wr_data),
      .rf_wr_mask  (rf_wr_mask),
      .rel_valid   (rsp_rel_valid),
      .rel_slot    (rsp_rel_slot),
      .rel_id      (rsp_rel_id),
      .ret_valid   (rsp_ret_valid),
      .ret_bus     (rsp_ret_bus),
      .fault_valid (rsp_fault_valid),
      .fault_report(rsp_fault_report),
      .error_pulse (rsp_error_pulse)
  );

  // Retire an RTWRITE as it is taken
  reg [`CEU_RET_W-1:0] rt_ret_bus;

  always @* begin
    rt_ret_bus = {`CEU_RET_W{1'b0}};
    rt_ret_bus[`CEU_RET_SLOT] = slot;
    rt_ret_bus[`CEU_RET_CTX] = ctx;
    rt_ret_bus[`CEU_RET_SEQ] = stage_bus_reg[`CEU_ISS_SEQ];
    rt_ret_bus[`CEU_RET_PC] = stage_bus_reg[`CEU_ISS_PC];
    rt_ret_bus[`CEU_RET_OP] = instr[`CEU_I_OP];
    rt_ret_bus[`CEU_RET_EXEC] = exec;
    rt_ret_bus[`CEU_RET_DST] = instr[`CEU_I_DST];
    rt_ret_bus[`CEU_RET_CODE] = `CEU_FAULT_NONE;
  end

  // Retire a dropped SAMPLE
  reg [`CEU_RET_W-1:0] drop_ret_bus;

  always @* begin
    drop_ret_bus = {`CEU_RET_W{1'b0}};
    drop_ret_bus[`CEU_RET_SLOT] = smp_tag_reg[TAG_W-1:1];
    drop_ret_bus[`CEU_RET_CTX] = smp_ctx_reg;
    drop_ret_bus[`CEU_RET_SEQ] = drop_seq;
    drop_ret_bus[`CEU_RET_PC] = drop_pc;
    drop_ret_bus[`CEU_RET_OP] = `CEU_OP_SAMPLE;
    drop_ret_bus[`CEU_RET_EXEC] = drop_exec;
    drop_ret_bus[`CEU_RET_DST] = drop_dst;
    drop_ret_bus[`CEU_RET_FAULT] = 1'b1;
    drop_ret_bus[`CEU_RET_CODE] = `CEU_FAULT_KILL;
  end

  // Share the retire and release ports, responses first
  // A SAMPLE whose slot was freed while it waited is dropped without a trace.
  wire drop_report = smp_drop && !drop_orphan;

  // Register every report, a cycle after its event
  reg src_done_valid_reg;
  reg [SLOT_W-1:0] src_done_slot_reg;
  reg ret_valid_reg;
  reg [`CEU_RET_W-1:0] ret_bus_reg;
  reg rel_valid_reg;
  reg [SLOT_W-1:0] rel_slot_reg;
  reg [`CEU_SB_ID_W-1:0] rel_id_reg;
  reg fault_valid_reg;
  reg [`CEU_FREP_W-1:0] fault_report_reg;
  reg error_pulse_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      src_done_valid_reg <= 1'b0;
      ret_valid_reg <= 1'b0;
      rel_valid_reg <= 1'b0;
      fault_valid_reg <= 1'b0;
      error_pulse_reg <= 1'b0;
    end else begin
      src_done_valid_reg <= take;
      ret_valid_reg <= rsp_ret_valid || rt_accept || drop_report;
      rel_valid_reg <= rsp_rel_valid || drop_report;
      fault_valid_reg <= rsp_fault_valid;
      error_pulse_reg <= rsp_error_pulse;
    end
  end

  always @(posedge clk) begin
    src_done_slot_reg <= slot;
    ret_bus_reg <= rsp_ret_valid ? rsp_ret_bus : rt_accept ? rt_ret_bus : drop_ret_bus;
    rel_slot_reg <= rsp_rel_valid ? rsp_rel_slot : smp_tag_reg[TAG_W-1:1];
    rel_id_reg <= rsp_rel_valid ? rsp_rel_id : drop_sb_id;
    fault_report_reg <= rsp_fault_report;
  end

  assign src_done_valid = src_done_valid_reg;
  assign src_done_slot = src_done_slot_reg;
  assign ret_valid = ret_valid_reg;
  assign ret_bus = ret_bus_reg;
  assign rel_valid = rel_valid_reg;
  assign rel_slot = rel_slot_reg;
  assign rel_id = rel_id_reg;
  assign fault_valid = fault_valid_reg;
  assign fault_report = fault_report_reg;
  assign error_pulse = error_pulse_reg;

  // Report slots whose two tags are in use, so issue can hold their SAMPLEs
  genvar full_slot;

  generate
    for (full_slot = 0; full_slot < `CEU_WARPS; full_slot = full_slot + 1) begin : g_full
      assign slot_full[full_slot] = &tag_valid[2*full_slot+:2];
    end
  endgenerate

  // Report an empty packet buffer per stream, so issue can hold a message that would wait here
  assign sample_room = smp_empty;
  assign rt_room = rt_empty;

  // Count the staged instruction, the render-target packet and the registered
  // retirement as work of their contexts
  wire [`CEU_CONTEXTS-1:0] one_ctx = {{`CEU_CONTEXTS - 1{1'b0}}, 1'b1};

  assign ctx_busy = tags_busy | ({`CEU_CONTEXTS{!rt_empty}} & (one_ctx << rt_ctx_reg)) |
      ({`CEU_CONTEXTS{stage_valid_reg}} & (one_ctx << ctx)) |
      ({`CEU_CONTEXTS{ret_valid_reg}} & (one_ctx << ret_bus_reg[`CEU_RET_CTX]));

endmodule
