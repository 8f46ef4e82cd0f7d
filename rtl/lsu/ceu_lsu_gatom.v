// Global atomic sequence data

`include "ceu_defs.vh"

module ceu_lsu_gatom (
    input  wire                     clk,
    input  wire                     rst_n,
    // Line returned by an exclusive read
    input  wire                     excl_rsp_valid,
    input  wire [              1:0] excl_rsp_seq,
    input  wire [  `CEU_LINE_W-1:0] excl_rsp_data,
    // Operands of the sequence to compute
    input  wire                     load_valid,
    input  wire [              1:0] load_seq,
    input  wire [`CEU_CHANNELS-1:0] load_mask,
    input  wire [  `CEU_LINE_W-1:0] load_src1,
    input  wire [  `CEU_LINE_W-1:0] load_src2,
    input  wire [             95:0] load_offs,
    input  wire [              3:0] load_func,
    output wire                     idle,
    output wire                     done_valid,
    output wire [              1:0] done_seq,
    // Exclusive write data
    input  wire [              1:0] write_seq,
    output wire [  `CEU_LINE_W-1:0] write_data,
    output wire [             63:0] write_strb,
    // L1 update data
    input  wire [              1:0] update_seq,
    output wire [  `CEU_LINE_W-1:0] update_data,
    output wire [              7:0] update_slices,
    // Old values for the completion piece
    input  wire [              1:0] piece_seq,
    output wire [  `CEU_LINE_W-1:0] piece_old
);

  localparam SEQS = `CEU_XSEQS;
  localparam LINE_W = `CEU_LINE_W;
  localparam CHANS = `CEU_CHANNELS;
  localparam WORDS = 16;

  reg     [LINE_W-1:0] line_reg    [0:SEQS-1];
  reg     [LINE_W-1:0] old_reg     [0:SEQS-1];
  reg     [ WORDS-1:0] words_reg   [0:SEQS-1];

  // Operation in progress, one channel every two cycles, or four for an
  // FP32 add
  reg                  busy_reg;
  reg     [       1:0] phase_reg;
  reg     [       1:0] seq_reg;
  reg     [ CHANS-1:0] left_reg;
  reg     [LINE_W-1:0] src1_reg;
  reg     [LINE_W-1:0] src2_reg;
  reg     [      95:0] offs_reg;
  reg     [       3:0] func_reg;
  reg     [       3:0] op_word_reg;
  reg     [       3:0] op_chan_reg;
  reg     [      31:0] op_old_reg;
  reg     [      31:0] op_src1_reg;
  reg     [      31:0] op_src2_reg;
  reg                  done_reg;

  // Result of the last channel, written into its line in the next cycle
  reg                  result_pending_reg;
  reg     [       3:0] result_word_reg;
  reg     [      31:0] result_reg;

  wire    [      31:0] new_value;

  // Pick the lowest channel still to apply
  reg     [       3:0] chan;
  integer              index;
  always @(*) begin
    chan = 4'd0;
    for (index = CHANS - 1; index >= 0; index = index - 1) begin
      if (left_reg[index]) begin
        chan = index[3:0];
      end
    end
  end

  wire [3:0] word = offs_reg[6*chan+2+:4];
  wire [LINE_W-1:0] current_line = line_reg[seq_reg];
  wire [31:0] current_word = (result_pending_reg && (result_word_reg == word)) ? result_reg :
      current_line[32*word+:32];
  wire float_add = (func_reg == `CEU_ATOM_FADD);
  wire write_back = busy_reg && ((phase_reg == 2'd3) || ((phase_reg == 2'd1) && !float_add));

  ceu_lsu_atom_alu u_alu (
      .clk      (clk),
      .func     (func_reg),
      .old_value(op_old_reg),
      .src1     (op_src1_reg),
      .src2     (op_src2_reg),
      .new_value(new_value)
  );

  // Sequence state
  integer s;
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg    <= 1'b0;
      phase_reg   <= 2'd0;
      seq_reg     <= 2'd0;
      left_reg    <= {CHANS{1'b0}};
      func_reg    <= 4'd0;
      op_word_reg <= 4'd0;
      op_chan_reg <= 4'd0;
      done_reg    <= 1'b0;
      for (s = 0; s < SEQS; s = s + 1) begin
        words_reg[s] <= {WORDS{1'b0}};
      end
    end else begin
      done_reg <= 1'b0;

      // Start a sequence's operation
      if (load_valid) begin
        busy_reg            <= 1'b1;
        phase_reg           <= 2'd0;
        seq_reg             <= load_seq;
        left_reg            <= load_mask;
        func_reg            <= load_func;
        words_reg[load_seq] <= {WORDS{1'b0}};
      end else if (busy_reg && (phase_reg == 2'd0)) begin
        // Read the word the next channel names
        if (left_reg == 0) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end else begin
          phase_reg   <= 2'd1;
          op_word_reg <= word;
          op_chan_reg <= chan;
        end
      end else if (busy_reg && !write_back) begin
        // Wait for the FP32 add
        phase_reg <= phase_reg + 2'd1;
      end else if (busy_reg) begin
        // Write back so that the next channel on the word chains
        phase_reg                       <= 2'd0;
        left_reg[op_chan_reg]           <= 1'b0;
        words_reg[seq_reg][op_word_reg] <= 1'b1;
      end
    end
  end

  // Register each result and merge it into the line in the next cycle, which
  // is always a read step. The read takes the result directly when it names
  // the same word, so a chain on one word still advances every two cycles.
  always @(posedge clk) begin
    if (!rst_n) begin
      result_pending_reg <= 1'b0;
    end else begin
      result_pending_reg <= write_back;
    end
  end

  // Data of the sequences
  always @(posedge clk) begin
    if (load_valid) begin
      src1_reg <= load_src1;
      src2_reg <= load_src2;
      offs_reg <= load_offs;
      old_reg[load_seq] <= {LINE_W{1'b0}};
    end
    if (busy_reg && (phase_reg == 2'd0) && (left_reg != 0)) begin
      op_old_reg  <= current_word;
      op_src1_reg <= src1_reg[32*chan+:32];
      op_src2_reg <= src2_reg[32*chan+:32];
    end
    if (write_back) begin
      result_reg <= new_value;
      result_word_reg <= op_word_reg;
      old_reg[seq_reg][32*op_chan_reg+:32] <= op_old_reg;
    end
    if (result_pending_reg) begin
      line_reg[seq_reg][32*result_word_reg+:32] <= result_reg;
    end
    if (excl_rsp_valid) begin
      line_reg[excl_rsp_seq] <= excl_rsp_data;
    end
  end

  assign idle = !busy_reg && !load_valid;
  assign done_valid = done_reg;
  assign done_seq = seq_reg;

  // Strobes cover every word a channel names
  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_strb
      assign write_strb[4*w+:4] = {4{words_reg[write_seq][w]}};
    end
    for (w = 0; w < 8; w = w + 1) begin : g_slice
      assign update_slices[w] = words_reg[update_seq][2*w] || words_reg[update_seq][2*w+1];
    end
  endgenerate

  assign write_data  = line_reg[write_seq];
  assign update_data = line_reg[update_seq];
  assign piece_old   = old_reg[piece_seq];

endmodule
