// Sampler tag table

`include "ceu_defs.vh"

module ceu_msg_tags #(
    parameter TAG_W = 5
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     alloc_valid,
    input  wire [        TAG_W-1:0] alloc_tag,
    input  wire [   `CEU_CTX_W-1:0] alloc_ctx,
    input  wire [ `CEU_SB_ID_W-1:0] alloc_sb_id,
    input  wire [   `CEU_SEQ_W-1:0] alloc_seq,
    input  wire [    `CEU_PC_W-1:0] alloc_pc,
    input  wire [   `CEU_REG_W-1:0] alloc_dst,
    input  wire [`CEU_CHANNELS-1:0] alloc_exec,
    input  wire [4*`CEU_PHYS_W-1:0] alloc_phys,
    input  wire                     sent_valid,
    input  wire [        TAG_W-1:0] sent_tag,
    input  wire                     drop_valid,
    input  wire [        TAG_W-1:0] drop_tag,
    input  wire                     done_valid,
    input  wire [        TAG_W-1:0] done_tag,
    input  wire                     free_valid,
    input  wire [  `CEU_SLOT_W-1:0] free_slot,
    input  wire [        TAG_W-1:0] look_tag,
    output wire                     look_valid,
    output wire                     look_sent,
    output wire                     look_orphan,
    output wire [   `CEU_CTX_W-1:0] look_ctx,
    output wire [ `CEU_SB_ID_W-1:0] look_sb_id,
    output wire [   `CEU_SEQ_W-1:0] look_seq,
    output wire [    `CEU_PC_W-1:0] look_pc,
    output wire [   `CEU_REG_W-1:0] look_dst,
    output wire [`CEU_CHANNELS-1:0] look_exec,
    output wire [4*`CEU_PHYS_W-1:0] look_phys,
    input  wire [        TAG_W-1:0] drop_look_tag,
    output wire                     drop_orphan,
    output wire [ `CEU_SB_ID_W-1:0] drop_sb_id,
    output wire [   `CEU_SEQ_W-1:0] drop_seq,
    output wire [    `CEU_PC_W-1:0] drop_pc,
    output wire [   `CEU_REG_W-1:0] drop_dst,
    output wire [`CEU_CHANNELS-1:0] drop_exec,
    output wire [   (1<<TAG_W)-1:0] entry_valid,
    output wire [`CEU_CONTEXTS-1:0] ctx_busy
);

  localparam TAGS = 1 << TAG_W;
  localparam CTX_W = `CEU_CTX_W;
  localparam PHYS4_W = 4 * `CEU_PHYS_W;
  localparam WAYS_W = TAG_W - `CEU_SLOT_W;

  reg [         TAGS-1:0] valid_reg;
  reg [         TAGS-1:0] sent_reg;
  reg [         TAGS-1:0] orphan_reg;
  reg [        CTX_W-1:0] ctx_reg    [0:TAGS-1];
  reg [ `CEU_SB_ID_W-1:0] sb_id_reg  [0:TAGS-1];
  reg [   `CEU_SEQ_W-1:0] seq_reg    [0:TAGS-1];
  reg [    `CEU_PC_W-1:0] pc_reg     [0:TAGS-1];
  reg [   `CEU_REG_W-1:0] dst_reg    [0:TAGS-1];
  reg [`CEU_CHANNELS-1:0] exec_reg   [0:TAGS-1];
  reg [      PHYS4_W-1:0] phys_reg   [0:TAGS-1];

  genvar tag;

  // Track the state of every entry
  generate
    for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_entry
      wire [`CEU_SLOT_W-1:0] entry_slot = tag[TAG_W-1:WAYS_W];
      wire allocate = alloc_valid && (alloc_tag == tag);
      wire release_entry = (drop_valid && (drop_tag == tag)) || (done_valid && (done_tag == tag));

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[tag]  <= 1'b0;
          sent_reg[tag]   <= 1'b0;
          orphan_reg[tag] <= 1'b0;
        end else if (allocate) begin
          valid_reg[tag]  <= 1'b1;
          sent_reg[tag]   <= 1'b0;
          orphan_reg[tag] <= 1'b0;
        end else if (release_entry) begin
          valid_reg[tag]  <= 1'b0;
          sent_reg[tag]   <= 1'b0;
          orphan_reg[tag] <= 1'b0;
        end else begin
          if (sent_valid && (sent_tag == tag)) begin
            sent_reg[tag] <= 1'b1;
          end
          if (free_valid && (free_slot == entry_slot) && valid_reg[tag]) begin
            orphan_reg[tag] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (allocate) begin
          ctx_reg[tag]   <= alloc_ctx;
          sb_id_reg[tag] <= alloc_sb_id;
          seq_reg[tag]   <= alloc_seq;
          pc_reg[tag]    <= alloc_pc;
          dst_reg[tag]   <= alloc_dst;
          exec_reg[tag]  <= alloc_exec;
          phys_reg[tag]  <= alloc_phys;
        end
      end
    end
  endgenerate

  // Mark contexts with requests in the table
  reg [`CEU_CONTEXTS-1:0] busy;
  integer entry;

  always @* begin
    busy = {`CEU_CONTEXTS{1'b0}};
    for (entry = 0; entry < TAGS; entry = entry + 1) begin
      if (valid_reg[entry]) begin
        busy[ctx_reg[entry]] = 1'b1;
      end
    end
  end

  assign look_valid  = valid_reg[look_tag];
  assign look_sent   = sent_reg[look_tag];
  assign look_orphan = orphan_reg[look_tag];
  assign look_ctx    = ctx_reg[look_tag];
  assign look_sb_id  = sb_id_reg[look_tag];
  assign look_seq    = seq_reg[look_tag];
  assign look_pc     = pc_reg[look_tag];
  assign look_dst    = dst_reg[look_tag];
  assign look_exec   = exec_reg[look_tag];
  assign look_phys   = phys_reg[look_tag];
  assign drop_orphan = orphan_reg[drop_look_tag];
  assign drop_sb_id  = sb_id_reg[drop_look_tag];
  assign drop_seq    = seq_reg[drop_look_tag];
  assign drop_pc     = pc_reg[drop_look_tag];
  assign drop_dst    = dst_reg[drop_look_tag];
  assign drop_exec   = exec_reg[drop_look_tag];
  assign entry_valid = valid_reg;
  assign ctx_busy    = busy;

endmodule
