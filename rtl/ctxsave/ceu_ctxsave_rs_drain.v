// Restore record drain

`include "ceu_defs.vh"

module ceu_ctxsave_rs_drain #(
    parameter WARPS = `CEU_WARPS,
    parameter LAUNCH = 4,
    parameter LAUNCH_W = 2,
    parameter LINES_W = 12
) (
    input wire clk,
    input wire rst_n,

    // Job
    input wire                         start,
    input wire                         stop,
    input wire [                  4:0] job_warps,
    input wire [WARPS*`CEU_NBLK_W-1:0] job_dir,

    // Placement results
    input wire [                  4:0] slot_count,
    input wire [WARPS*`CEU_SLOT_W-1:0] slot_table,
    input wire [          WARPS*5-1:0] wg_table,

    // Head of the landing buffer
    input  wire                   head_valid,
    input  wire                   head_error,
    output wire                   pop,
    input  wire [`CEU_LINE_W-1:0] pop_data,

    // A line that failed, counted from the first record
    output wire               fault,
    output wire [LINES_W-1:0] fault_line,

    // Register writes
    output wire                   rs_reg_valid,
    input  wire                   rs_reg_ready,
    output wire [`CEU_SLOT_W-1:0] rs_reg_slot,
    output wire [ `CEU_REG_W-1:0] rs_reg_index,
    output wire [`CEU_LINE_W-1:0] rs_reg_data,

    // SIMT state loads
    output wire                   st_ld_valid,
    input  wire                   st_ld_ready,
    output wire [`CEU_SLOT_W-1:0] st_ld_slot,
    output wire [           63:0] st_ld_preds,
    output wire [            4:0] st_ld_depth,
    output wire [           15:0] st_ld_loop,
    output wire [           15:0] st_ld_else,
    output wire [          255:0] st_ld_entry,
    output wire [          255:0] st_ld_other,

    // Launches
    output wire                   rs_launch_valid,
    input  wire                   rs_launch_ready,
    output wire [`CEU_SLOT_W-1:0] rs_launch_slot,
    output wire [  `CEU_PC_W-1:0] rs_launch_pc,
    output wire [           15:0] rs_launch_mask,
    output wire [           15:0] rs_launch_tag,
    output wire                   launched_all
);

  localparam NBLK_W = `CEU_NBLK_W;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam REC_W = (WARPS > 1) ? $clog2(WARPS) : 1;
  localparam LINE_IN_W = 9;
  localparam [7:0] MAX_DEPTH = `CEU_STACK_DEPTH;
  localparam [4:0] LAST_REC = WARPS[4:0] - 1'b1;

  // -----------------------------------------------------------------------
  // Walk the lines in image order
  // -----------------------------------------------------------------------

  reg [4:0] rec_reg;
  reg [LINE_IN_W-1:0] line_reg;
  reg [LINE_IN_W-1:0] last_reg;
  reg [NBLK_W-1:0] dir_reg;
  reg [LINES_W-1:0] line_no_reg;

  reg d1_valid_reg;
  reg d1_state0_reg;
  reg d1_state1_reg;
  reg d1_register_reg;
  reg d1_error_reg;
  reg d1_last_reg;
  reg [LAUNCH_W-1:0] d1_launch_reg;
  reg [SLOT_W-1:0] d1_slot_reg;
  reg [`CEU_REG_W-1:0] d1_index_reg;
  reg [NBLK_W-1:0] d1_dir_reg;
  reg [4:0] d1_wg_reg;
  reg [LINES_W-1:0] d1_line_no_reg;

  reg [1:0] reg_count_reg;
  reg st_valid_reg;
  reg [4:0] launch_pop_reg;

  wire [REC_W-1:0] rec_index = rec_reg[REC_W-1:0];
  wire [4:0] next_rec = rec_reg + 1'b1;
  wire [REC_W-1:0] next_index = (rec_reg == LAST_REC) ? {REC_W{1'b0}} : next_rec[REC_W-1:0];
  wire [NBLK_W-1:0] next_dir = job_dir[NBLK_W*next_index+:NBLK_W];
  wire [NBLK_W-1:0] first_dir = job_dir[NBLK_W-1:0];

  wire head_state0 = (line_reg == 0);
  wire head_state1 = (line_reg == 1);
  wire head_register = !head_state0 && !head_state1;
  wire head_last = (line_reg == last_reg);
  wire in_image = (rec_reg != job_warps);
  wire slot_known = (slot_count > rec_reg);

  // Find room for the head line. The register credit also counts a line in
  // the read stage, because the RAM gives its data for one cycle only.
  wire [4:0] launch_held = rec_reg - launch_pop_reg;
  wire launch_room = (launch_held < LAUNCH);
  wire [1:0] reg_credit_used = reg_count_reg + {1'b0, d1_valid_reg && d1_register_reg};
  wire reg_room = (reg_credit_used <= 2'd1);
  wire room = head_state0 ? launch_room : (head_state1 ? !st_valid_reg : reg_room);

  // A failed read leaves at once to report its address
  assign pop = !stop && in_image && head_valid && (head_error || (slot_known && room));

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_reg <= 5'd0;
      line_reg <= {LINE_IN_W{1'b0}};
      last_reg <= {LINE_IN_W{1'b0}};
      dir_reg <= {NBLK_W{1'b0}};
      line_no_reg <= {LINES_W{1'b0}};
    end else if (start) begin
      rec_reg <= 5'd0;
      line_reg <= {LINE_IN_W{1'b0}};
      last_reg <= {first_dir, 3'b001};
      dir_reg <= first_dir;
      line_no_reg <= {LINES_W{1'b0}};
    end else if (pop) begin
      line_no_reg <= line_no_reg + 1'b1;
      if (head_last) begin
        rec_reg  <= next_rec;
        line_reg <= {LINE_IN_W{1'b0}};
        last_reg <= {next_dir, 3'b001};
        dir_reg  <= next_dir;
      end else begin
        line_reg <= line_reg + 1'b1;
      end
    end
  end

  // -----------------------------------------------------------------------
  // Read stage
  // -----------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n || start || stop) begin
      d1_valid_reg <= 1'b0;
    end else begin
      d1_valid_reg <= pop;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      d1_state0_reg <= head_state0;
      d1_state1_reg <= head_state1;
      d1_register_reg <= head_register;
      d1_error_reg <= head_error;
      d1_last_reg <= head_last;
      d1_launch_reg <= rec_reg[LAUNCH_W-1:0];
      d1_slot_reg <= slot_table[SLOT_W*rec_index+:SLOT_W];
      d1_index_reg <= line_reg[`CEU_REG_W-1:0] - 8'd2;
      d1_dir_reg <= dir_reg;
      d1_wg_reg <= wg_table[5*rec_index+:5];
      d1_line_no_reg <= line_no_reg;
    end
  end

  // First state line fields
  // A restore ignores bits 3:0 of the resume PC
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] line_pc = pop_data[`CEU_SS_PC];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] line_active = pop_data[`CEU_SS_ACTIVE];
  wire [15:0] line_tag = pop_data[`CEU_SS_TAG];
  wire [63:0] line_preds = pop_data[`CEU_SS_PREDS];
  wire [7:0] line_depth = pop_data[`CEU_SS_DEPTH];
  wire [7:0] line_blocks = pop_data[`CEU_SS_BLOCKS];
  wire [7:0] line_wg = pop_data[`CEU_SS_WG_WARPS];
  wire [15:0] line_loop = pop_data[`CEU_SS_LOOP];
  wire [15:0] line_else = pop_data[`CEU_SS_ELSE];

  // Check the record against the header
  wire record_bad = (line_depth > MAX_DEPTH) || (line_blocks != {2'b00, d1_dir_reg}) ||
      (line_wg != {3'b000, d1_wg_reg});
  wire d1_active = d1_valid_reg && !stop;
  wire d1_fault = d1_active && (d1_error_reg || (d1_state0_reg && record_bad));
  wire d1_good = d1_active && !d1_fault;
  wire open_record = d1_good && d1_state0_reg;
  wire load_state = d1_good && d1_state1_reg;
  wire push_register = d1_good && d1_register_reg;

  assign fault = d1_fault;
  assign fault_line = d1_line_no_reg;

  // -----------------------------------------------------------------------
  // Register writes, two entries, the head in entry 0
  // -----------------------------------------------------------------------

  reg [SLOT_W-1:0] reg_slot_reg[0:1];
  reg [`CEU_REG_W-1:0] reg_index_reg[0:1];
  reg [`CEU_LINE_W-1:0] reg_data_reg[0:1];
  reg [1:0] reg_last_reg;
  reg [LAUNCH_W-1:0] reg_launch_reg[0:1];

  wire reg_take = rs_reg_valid && rs_reg_ready;
  wire [1:0] reg_left = reg_count_reg - {1'b0, reg_take};
  wire push_first = push_register && (reg_left == 2'd0);
  wire push_second = push_register && (reg_left == 2'd1);

  always @(posedge clk) begin
    if (!rst_n || start || stop) begin
      reg_count_reg <= 2'd0;
    end else begin
      reg_count_reg <= reg_left + {1'b0, push_register};
    end
  end

  always @(posedge clk) begin
    if (push_first) begin
      reg_slot_reg[0]   <= d1_slot_reg;
      reg_index_reg[0]  <= d1_index_reg;
      reg_data_reg[0]   <= pop_data;
      reg_last_reg[0]   <= d1_last_reg;
      reg_launch_reg[0] <= d1_launch_reg;
    end else if (reg_take) begin
      reg_slot_reg[0]   <= reg_slot_reg[1];
      reg_index_reg[0]  <= reg_index_reg[1];
      reg_data_reg[0]   <= reg_data_reg[1];
      reg_last_reg[0]   <= reg_last_reg[1];
      reg_launch_reg[0] <= reg_launch_reg[1];
    end
    if (push_second) begin
      reg_slot_reg[1]   <= d1_slot_reg;
      reg_index_reg[1]  <= d1_index_reg;
      reg_data_reg[1]   <= pop_data;
      reg_last_reg[1]   <= d1_last_reg;
      reg_launch_reg[1] <= d1_launch_reg;
    end
  end

  // Withdraw every request when the job stops, because dispatch then
  // releases the context's placed warps and takes no more of them
  assign rs_reg_valid = (reg_count_reg != 2'd0) && !stop;
  assign rs_reg_slot  = reg_slot_reg[0];
  assign rs_reg_index = reg_index_reg[0];
  assign rs_reg_data  = reg_data_reg[0];

  // -----------------------------------------------------------------------
  // SIMT state load
  // -----------------------------------------------------------------------

  reg [63:0] hold_preds_reg;
  reg [4:0] hold_depth_reg;
  reg [15:0] hold_loop_reg;
  reg [15:0] hold_else_reg;
  reg [SLOT_W-1:0] st_slot_reg;
  reg [63:0] st_preds_reg;
  reg [4:0] st_depth_reg;
  reg [15:0] st_loop_reg;
  reg [15:0] st_else_reg;
  reg [255:0] st_entry_reg;
  reg [255:0] st_other_reg;
  reg [LAUNCH_W-1:0] st_launch_reg;

  wire st_take = st_ld_valid && st_ld_ready;

  // Keep the first line's part until the second line arrives
  always @(posedge clk) begin
    if (open_record) begin
      hold_preds_reg <= line_preds;
      hold_depth_reg <= line_depth[4:0];
      hold_loop_reg  <= line_loop;
      hold_else_reg  <= line_else;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start || stop) begin
      st_valid_reg <= 1'b0;
    end else if (load_state) begin
      st_valid_reg <= 1'b1;
    end else if (st_take) begin
      st_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_state) begin
      st_slot_reg   <= d1_slot_reg;
      st_preds_reg  <= hold_preds_reg;
      st_depth_reg  <= hold_depth_reg;
      st_loop_reg   <= hold_loop_reg;
      st_else_reg   <= hold_else_reg;
      st_entry_reg  <= pop_data[`CEU_SS_ENTRY];
      st_other_reg  <= pop_data[`CEU_SS_OTHER];
      st_launch_reg <= d1_launch_reg;
    end
  end

  assign st_ld_valid = st_valid_reg && !stop;
  assign st_ld_slot  = st_slot_reg;
  assign st_ld_preds = st_preds_reg;
  assign st_ld_depth = st_depth_reg;
  assign st_ld_loop  = st_loop_reg;
  assign st_ld_else  = st_else_reg;
  assign st_ld_entry = st_entry_reg;
  assign st_ld_other = st_other_reg;

  // -----------------------------------------------------------------------
  // Launch entries, one per record between its first line and its launch
  // -----------------------------------------------------------------------

  reg [LAUNCH-1:0] entry_valid_reg;
  reg [LAUNCH-1:0] entry_regs_reg;
  reg [LAUNCH-1:0] entry_state_reg;
  reg [SLOT_W-1:0] entry_slot_reg[0:LAUNCH-1];
  reg [`CEU_PC_W-1:0] entry_pc_reg[0:LAUNCH-1];
  reg [15:0] entry_mask_reg[0:LAUNCH-1];
  reg [15:0] entry_tag_reg[0:LAUNCH-1];

  reg launch_valid_reg;
  reg [SLOT_W-1:0] launch_slot_reg;
  reg [`CEU_PC_W-1:0] launch_pc_reg;
  reg [15:0] launch_mask_reg;
  reg [15:0] launch_tag_reg;
  reg [4:0] launched_reg;

  wire [LAUNCH_W-1:0] launch_head = launch_pop_reg[LAUNCH_W-1:0];
  wire head_complete = entry_valid_reg[launch_head] && entry_regs_reg[launch_head] &&
      entry_state_reg[launch_head];
  wire launch_take = rs_launch_valid && rs_launch_ready;
  wire launch_load = !stop && head_complete && (!launch_valid_reg || launch_take);
  wire regs_done = reg_take && reg_last_reg[0];

  // Flags of each entry
  genvar entry;
  generate
    for (entry = 0; entry < LAUNCH; entry = entry + 1) begin : g_entry
      always @(posedge clk) begin
        if (!rst_n || start || stop) begin
          entry_valid_reg[entry] <= 1'b0;
          entry_regs_reg[entry]  <= 1'b0;
          entry_state_reg[entry] <= 1'b0;
        end else if (open_record && (d1_launch_reg == entry)) begin
          entry_valid_reg[entry] <= 1'b1;
          entry_regs_reg[entry]  <= (d1_dir_reg == {NBLK_W{1'b0}});
          entry_state_reg[entry] <= 1'b0;
        end else begin
          if (launch_load && (launch_head == entry)) begin
            entry_valid_reg[entry] <= 1'b0;
          end
          if (regs_done && (reg_launch_reg[0] == entry)) begin
            entry_regs_reg[entry] <= 1'b1;
          end
          if (st_take && (st_launch_reg == entry)) begin
            entry_state_reg[entry] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (open_record && (d1_launch_reg == entry)) begin
          entry_slot_reg[entry] <= d1_slot_reg;
          entry_pc_reg[entry]   <= {line_pc[`CEU_PC_W-1:4], 4'b0000};
          entry_mask_reg[entry] <= line_active;
          entry_tag_reg[entry]  <= line_tag;
        end
      end
    end
  endgenerate

  // Present the oldest complete record
  always @(posedge clk) begin
    if (!rst_n || start) begin
      launch_valid_reg <= 1'b0;
      launch_pop_reg <= 5'd0;
      launched_reg <= 5'd0;
    end else if (stop) begin
      launch_valid_reg <= 1'b0;
    end else begin
      if (launch_load) begin
        launch_valid_reg <= 1'b1;
        launch_pop_reg   <= launch_pop_reg + 1'b1;
      end else if (launch_take) begin
        launch_valid_reg <= 1'b0;
      end
      if (launch_take) begin
        launched_reg <= launched_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (launch_load) begin
      launch_slot_reg <= entry_slot_reg[launch_head];
      launch_pc_reg   <= entry_pc_reg[launch_head];
      launch_mask_reg <= entry_mask_reg[launch_head];
      launch_tag_reg  <= entry_tag_reg[launch_head];
    end
  end

  assign rs_launch_valid = launch_valid_reg && !stop;
  assign rs_launch_slot = launch_slot_reg;
  assign rs_launch_pc = launch_pc_reg;
  assign rs_launch_mask = launch_mask_reg;
  assign rs_launch_tag = launch_tag_reg;
  assign launched_all = (launched_reg == job_warps);

endmodule
