// Sampler response receiver and register writer

`include "ceu_defs.vh"

module ceu_msg_rsp #(
    parameter TAG_W = 5
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [`CEU_CONTEXTS*2-1:0] ctx_state,
    input  wire                       s_tvalid,
    output wire                       s_tready,
    input  wire [`CEU_MSG_DATA_W-1:0] s_tdata,
    input  wire                       s_tlast,
    output wire [          TAG_W-1:0] look_tag,
    input  wire                       look_valid,
    input  wire                       look_sent,
    input  wire                       look_orphan,
    input  wire [     `CEU_CTX_W-1:0] look_ctx,
    input  wire [   `CEU_SB_ID_W-1:0] look_sb_id,
    input  wire [     `CEU_SEQ_W-1:0] look_seq,
    input  wire [      `CEU_PC_W-1:0] look_pc,
    input  wire [     `CEU_REG_W-1:0] look_dst,
    input  wire [  `CEU_CHANNELS-1:0] look_exec,
    input  wire [  4*`CEU_PHYS_W-1:0] look_phys,
    output wire                       done_valid,
    output wire                       claim,
    output wire                       rf_wr_valid,
    input  wire                       rf_wr_ready,
    output wire [                1:0] rf_wr_bank,
    output wire [     `CEU_ROW_W-1:0] rf_wr_row,
    output wire [     `CEU_VEC_W-1:0] rf_wr_data,
    output wire [  `CEU_CHANNELS-1:0] rf_wr_mask,
    output wire                       rel_valid,
    output wire [    `CEU_SLOT_W-1:0] rel_slot,
    output wire [   `CEU_SB_ID_W-1:0] rel_id,
    output wire                       ret_valid,
    output reg  [     `CEU_RET_W-1:0] ret_bus,
    output wire                       fault_valid,
    output wire [    `CEU_FREP_W-1:0] fault_report,
    output wire                       error_pulse
);

  localparam BEAT_W = `CEU_MSG_DATA_W;
  localparam VEC_W = `CEU_VEC_W;
  localparam PHYS_W = `CEU_PHYS_W;
  localparam ROW_W = `CEU_ROW_W;
  localparam COMPONENTS = 4;
  localparam [1:0] LAST_COMPONENT = 2'd3;
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] LAST_BEAT = 2 * COMPONENTS;
  localparam [COUNT_W-1:0] PAST_LAST = LAST_BEAT + 1'b1;

  // Response header fields
  localparam HDR_TAG_LSB = 0;
  localparam HDR_TAG_W = 8;
  localparam HDR_ERR = 8;
  localparam HDR_STATUS_LSB = 16;
  localparam HDR_STATUS_W = 16;

  // Fault address causes
  localparam [1:0] CAUSE_ERR = 2'd1;
  localparam [1:0] CAUSE_SHORT = 2'd2;
  localparam [1:0] CAUSE_LONG = 2'd3;
  localparam [`CEU_FAULT_W-1:0] FAULT_CODE = `CEU_FAULT_MSG;

  localparam [2:0] S_HEAD = 3'd0;
  localparam [2:0] S_BODY = 3'd1;
  localparam [2:0] S_FINISH = 3'd2;
  localparam [2:0] S_WRITE = 3'd3;

  reg [2:0] state_reg;
  reg [COUNT_W-1:0] beat_reg;
  reg [HDR_TAG_W-1:0] tag_reg;
  reg err_reg;
  reg short_reg;
  reg long_reg;
  reg [HDR_STATUS_W-1:0] status_reg;
  reg [1:0] write_reg;
  reg [COMPONENTS*VEC_W-1:0] data_reg;

  wire taking = (state_reg == S_HEAD || state_reg == S_BODY) && s_tvalid;
  wire header_taken = (state_reg == S_HEAD) && s_tvalid;

  // Judge the packet as it ends
  wire tag_in_table = (tag_reg[HDR_TAG_W-1:TAG_W] == {HDR_TAG_W - TAG_W{1'b0}});
  wire known = tag_in_table && look_valid && look_sent;
  wire malformed = err_reg || short_reg || long_reg;
  wire ctx_enabled = (ctx_state[look_ctx*2+:2] == `CEU_CTX_ENABLED);
  wire finishing = (state_reg == S_FINISH);
  wire finish_unknown = finishing && !known;
  wire finish_orphan = finishing && known && look_orphan;
  wire finish_killed = finishing && known && !look_orphan && !ctx_enabled;
  wire finish_fault = finishing && known && !look_orphan && ctx_enabled && malformed;
  wire finish_good = finishing && known && !look_orphan && ctx_enabled && !malformed;

  // Give up the writes, even one already offered, once the slot is freed
  // Dispatch may launch a new warp into the slot in the next cycle, so a
  // held write must not land after its zero fill.
  wire entry_live = look_valid && !look_orphan;
  wire writing = (state_reg == S_WRITE) && entry_live;
  wire write_abort = (state_reg == S_WRITE) && !writing;
  wire write_taken = writing && rf_wr_ready;
  wire last_write = write_taken && (write_reg == LAST_COMPONENT);

  // Step through the packet
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_HEAD;
      beat_reg  <= {COUNT_W{1'b0}};
      write_reg <= 2'd0;
      short_reg <= 1'b0;
      long_reg  <= 1'b0;
      err_reg   <= 1'b0;
    end else begin
      case (state_reg)
        S_HEAD: begin
          if (s_tvalid) begin
            err_reg   <= s_tdata[HDR_ERR];
            short_reg <= s_tlast && !s_tdata[HDR_ERR];
            long_reg  <= 1'b0;
            beat_reg  <= {{COUNT_W - 1{1'b0}}, 1'b1};
            state_reg <= s_tlast ? S_FINISH : S_BODY;
          end
        end
        S_BODY: begin
          if (s_tvalid) begin
            if (beat_reg != PAST_LAST) begin
              beat_reg <= beat_reg + {{COUNT_W - 1{1'b0}}, 1'b1};
            end
            if (!err_reg && s_tlast && beat_reg < LAST_BEAT) begin
              short_reg <= 1'b1;
            end
            if (!err_reg && !s_tlast && beat_reg == LAST_BEAT) begin
              long_reg <= 1'b1;
            end
            if (s_tlast) begin
              state_reg <= S_FINISH;
            end
          end
        end
        S_FINISH: begin
          write_reg <= 2'd0;
          state_reg <= finish_good ? S_WRITE : S_HEAD;
        end
        S_WRITE: begin
          if (write_abort || last_write) begin
            state_reg <= S_HEAD;
          end else if (write_taken) begin
            write_reg <= write_reg + 2'd1;
          end
        end
        default: state_reg <= S_HEAD;
      endcase
    end
  end

  // Capture the header fields and the four components
  integer component;

  always @(posedge clk) begin
    if (header_taken) begin
      tag_reg    <= s_tdata[HDR_TAG_LSB+:HDR_TAG_W];
      status_reg <= s_tdata[HDR_STATUS_LSB+:HDR_STATUS_W];
    end
    if (taking && state_reg == S_BODY) begin
      for (component = 0; component < 2 * COMPONENTS; component = component + 1) begin
        if (beat_reg == component[COUNT_W-1:0] + 1'b1) begin
          data_reg[component*BEAT_W+:BEAT_W] <= s_tdata;
        end
      end
    end
  end

  assign s_tready = rst_n && (state_reg == S_HEAD || state_reg == S_BODY);

  // Write one destination register per step
  // The request is registered ahead of the register file's write arbitration,
  // because the tag lookup and component select do not fit in the same cycle
  // as the bank steering. It is loaded with the component that write_reg will
  // name, so it offers exactly what the unregistered request did.
  wire load_request = finishing || write_taken;
  wire [1:0] write_next = finishing ? 2'd0 : write_reg + 2'd1;
  wire [PHYS_W-1:0] write_phys = look_phys[write_next*PHYS_W+:PHYS_W];

  reg [1:0] wr_bank_reg;
  reg [ROW_W-1:0] wr_row_reg;
  reg [VEC_W-1:0] wr_data_reg;
  reg [`CEU_CHANNELS-1:0] wr_mask_reg;

  always @(posedge clk) begin
    if (load_request) begin
      wr_bank_reg <= write_phys[PHYS_W-1:ROW_W];
      wr_row_reg  <= write_phys[ROW_W-1:0];
      wr_data_reg <= data_reg[write_next*VEC_W+:VEC_W];
      wr_mask_reg <= look_exec;
    end
  end

  assign look_tag    = tag_reg[TAG_W-1:0];
  assign rf_wr_valid = writing;
  assign rf_wr_bank  = wr_bank_reg;
  assign rf_wr_row   = wr_row_reg;
  assign rf_wr_data  = wr_data_reg;
  assign rf_wr_mask  = wr_mask_reg;

  // Retire, release and report
  wire finish_error = finish_orphan || finish_killed || finish_fault;
  wire [1:0] cause = err_reg ? CAUSE_ERR : short_reg ? CAUSE_SHORT : CAUSE_LONG;
  wire [`CEU_SLOT_W-1:0] slot = tag_reg[TAG_W-1:TAG_W-`CEU_SLOT_W];

  always @* begin
    ret_bus = {`CEU_RET_W{1'b0}};
    ret_bus[`CEU_RET_SLOT] = slot;
    ret_bus[`CEU_RET_CTX] = look_ctx;
    ret_bus[`CEU_RET_SEQ] = look_seq;
    ret_bus[`CEU_RET_PC] = look_pc;
    ret_bus[`CEU_RET_OP] = `CEU_OP_SAMPLE;
    ret_bus[`CEU_RET_EXEC] = look_exec;
    if (state_reg == S_WRITE) begin
      ret_bus[`CEU_RET_DST] = look_dst + {6'd0, write_reg};
      ret_bus[`CEU_RET_DST_WR] = 1'b1;
      ret_bus[`CEU_RET_WMASK] = look_exec;
      ret_bus[`CEU_RET_PART] = (write_reg != LAST_COMPONENT);
      ret_bus[`CEU_RET_DATA] = data_reg[write_reg*VEC_W+:VEC_W];
    end else begin
      ret_bus[`CEU_RET_DST]   = look_dst;
      ret_bus[`CEU_RET_FAULT] = 1'b1;
      ret_bus[`CEU_RET_CODE]  = finish_killed ? `CEU_FAULT_KILL : `CEU_FAULT_MSG;
    end
  end

  assign ret_valid = write_taken || finish_killed || finish_fault;
  assign rel_valid = last_write || finish_killed || finish_fault;
  assign rel_slot = slot;
  assign rel_id = look_sb_id;
  assign done_valid = last_write || write_abort || finish_error;
  assign claim = (state_reg == S_FINISH) || (state_reg == S_WRITE);

  assign fault_valid = finish_fault;
  assign fault_report = {status_reg, 6'd0, cause, tag_reg, look_pc, slot, look_ctx, FAULT_CODE};

  // Count what no running context can be charged with
  assign error_pulse = finish_unknown || ((finish_orphan || finish_killed) && malformed);

endmodule
