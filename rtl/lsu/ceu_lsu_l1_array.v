// L1 tag, data and valid arrays

`include "ceu_defs.vh"

module ceu_lsu_l1_array #(
    parameter SETS  = `CEU_L1_SETS,
    parameter SET_W = $clog2(SETS)
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // Tag stage read, compared in the lookup stage
    input  wire                        read_valid,
    input  wire [`CEU_LINE_ADDR_W-1:0] read_line,
    input  wire [      `CEU_CTX_W-1:0] read_ctx,
    output wire                        look_hit,
    output wire [                 1:0] look_way,
    output wire                        look_data_ok,
    output wire [     `CEU_LINE_W-1:0] look_data,
    output wire                        look_other_hit,
    // Replacement touch on a hit
    input  wire                        touch_valid,
    input  wire [           SET_W-1:0] touch_set,
    input  wire [                 1:0] touch_way,
    // Store update in the lookup stage
    input  wire                        store_valid,
    input  wire [           SET_W-1:0] store_set,
    input  wire [                 1:0] store_way,
    input  wire [     `CEU_LINE_W-1:0] store_data,
    input  wire [                 7:0] store_slices,
    // Atomic update after its write response
    input  wire                        update_valid,
    input  wire [           SET_W-1:0] update_set,
    input  wire [                 1:0] update_way,
    input  wire [     `CEU_LINE_W-1:0] update_data,
    input  wire [                 7:0] update_slices,
    input  wire [      `CEU_CTX_W-1:0] update_ctx,
    // Fill line, loaded a cycle ahead of its install
    input  wire                        install_load,
    input  wire [`CEU_LINE_ADDR_W-1:0] install_load_line,
    input  wire                        install_valid,
    input  wire [      `CEU_CTX_W-1:0] install_ctx,
    input  wire [     `CEU_LINE_W-1:0] install_data,
    output wire [                 1:0] install_way,
    // Invalidation of whole contexts
    input  wire [   `CEU_CONTEXTS-1:0] inval_now
);

  localparam WAYS = `CEU_L1_WAYS;
  localparam PAIR_W = SET_W - 1;
  localparam TAG_W = `CEU_LINE_ADDR_W - SET_W;
  localparam CTX_W = `CEU_CTX_W;
  localparam LINE_W = `CEU_LINE_W;
  localparam SLICES = 8;

  // Valid, context and replacement state
  reg  [            SETS-1:0] valid_reg                       [0:WAYS-1];
  reg  [           CTX_W-1:0] ctx_reg                         [0:WAYS-1] [0:SETS-1];
  reg  [                 2:0] plru_reg                        [0:SETS-1];

  // Tag stage outputs seen by the lookup stage
  wire [           TAG_W-1:0] tag_q                           [0:WAYS-1] [     0:1];
  wire [          LINE_W-1:0] data_q                          [0:WAYS-1];
  reg  [            WAYS-1:0] data_ok_reg;

  // Keep the lookup stage's own copy of the line and context, and the fill's
  // line loaded a cycle ahead of its install, so that no input port reaches
  // the hit outputs or the victim pick in one cycle
  reg  [`CEU_LINE_ADDR_W-1:0] look_line_reg;
  reg  [           CTX_W-1:0] look_ctx_reg;
  reg  [`CEU_LINE_ADDR_W-1:0] install_line_reg;
  wire                        update_line_valid;
  wire                        update_now;
  wire [           SET_W-1:0] read_set = read_line[SET_W-1:0];

  always @(posedge clk) begin
    look_line_reg <= read_line;
    look_ctx_reg  <= read_ctx;
    if (install_load) begin
      install_line_reg <= install_load_line;
    end
  end

  wire [ SET_W-1:0] look_set = look_line_reg[SET_W-1:0];
  wire [ SET_W-1:0] other_set = {look_line_reg[SET_W-1:1], ~look_line_reg[0]};
  wire [ TAG_W-1:0] look_tag = look_line_reg[`CEU_LINE_ADDR_W-1:SET_W];
  wire [ SET_W-1:0] install_set = install_line_reg[SET_W-1:0];

  wire [  WAYS-1:0] hit_vec;
  wire [  WAYS-1:0] other_vec;
  wire [  WAYS-1:0] way_write;
  wire [  WAYS-1:0] late_write;
  reg  [       1:0] victim;

  // Write data held for the next cycle
  reg  [ SET_W-1:0] late_first_set_reg;
  reg  [LINE_W-1:0] late_first_data_reg;
  reg  [ SET_W-1:0] late_store_set_reg;
  reg  [LINE_W-1:0] late_store_data_reg;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire install_here = install_valid && (install_way == way);
      wire update_here = update_now && (update_way == way);
      wire store_here = store_valid && (store_way == way);
      wire [SLICES-1:0] write_slices;
      wire [SET_W-1:0] late_set;
      wire [LINE_W-1:0] late_data;

      // Tag RAM halves, one per line of a region, read together
      ceu_ram_1r1w #(
          .DEPTH (SETS / 2),
          .WIDTH (TAG_W),
          .ADDR_W(PAIR_W)
      ) u_tag_low (
          .clk    (clk),
          .wr_en  (install_here && !install_line_reg[0]),
          .wr_addr(install_line_reg[SET_W-1:1]),
          .wr_data(install_line_reg[`CEU_LINE_ADDR_W-1:SET_W]),
          .rd_en  (read_valid),
          .rd_addr(read_set[SET_W-1:1]),
          .rd_data(tag_q[way][0])
      );

      ceu_ram_1r1w #(
          .DEPTH (SETS / 2),
          .WIDTH (TAG_W),
          .ADDR_W(PAIR_W)
      ) u_tag_high (
          .clk    (clk),
          .wr_en  (install_here && install_line_reg[0]),
          .wr_addr(install_line_reg[SET_W-1:1]),
          .wr_data(install_line_reg[`CEU_LINE_ADDR_W-1:SET_W]),
          .rd_en  (read_valid),
          .rd_addr(read_set[SET_W-1:1]),
          .rd_data(tag_q[way][1])
      );

      // Pick the writer of the data RAM: install, then update, then store
      assign write_slices = install_here ? {SLICES{1'b1}} :
                            update_here ? update_slices :
                            store_here ? store_slices : {SLICES{1'b0}};
      assign way_write[way] = |write_slices;

      // Register the write and apply it in the next cycle, so that the
      // victim pick reaches no RAM pin. A read of the way in either cycle
      // is refused, because it would miss the write.
      reg [SLICES-1:0] late_slices_reg;
      reg late_store_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          late_slices_reg <= {SLICES{1'b0}};
        end else begin
          late_slices_reg <= write_slices;
        end
        late_store_reg <= !install_valid && !update_here;
      end

      assign late_write[way] = |late_slices_reg;
      assign late_set = late_store_reg ? late_store_set_reg : late_first_set_reg;
      assign late_data = late_store_reg ? late_store_data_reg : late_first_data_reg;

      ceu_ram_sp #(
          .DEPTH  (SETS),
          .WIDTH  (LINE_W),
          .SLICE_W(LINE_W / SLICES),
          .ADDR_W (SET_W)
      ) u_data (
          .clk  (clk),
          .en   (read_valid || late_write[way]),
          .we   (late_slices_reg),
          .addr (late_write[way] ? late_set : read_set),
          .wdata(late_data),
          .rdata(data_q[way])
      );

      // Compare this line and the other line of the region
      assign hit_vec[way] = valid_reg[way][look_set] && (ctx_reg[way][look_set] == look_ctx_reg) &&
                            (tag_q[way][look_line_reg[0]] == look_tag);
      assign other_vec[way] = valid_reg[way][other_set] &&
                              (ctx_reg[way][other_set] == look_ctx_reg) &&
                              (tag_q[way][~look_line_reg[0]] == look_tag);
    end
  endgenerate

  // Hold the data of the writes for the next cycle. An install excludes
  // the other writers, and an update and a store go to different ways. An
  // update is held even when its line is gone, which writes nothing, so
  // that the line check drives no enable of the held data.
  always @(posedge clk) begin
    if (install_valid || update_valid) begin
      late_first_set_reg  <= install_valid ? install_set : update_set;
      late_first_data_reg <= install_valid ? install_data : update_data;
    end
    if (store_valid) begin
      late_store_set_reg  <= store_set;
      late_store_data_reg <= store_data;
    end
  end

  // Record which ways were read for the lookup stage
  always @(posedge clk) begin
    if (!rst_n) begin
      data_ok_reg <= {WAYS{1'b0}};
    end else begin
      data_ok_reg <= {WAYS{read_valid}} & ~way_write & ~late_write;
    end
  end

  assign look_hit = |hit_vec;
  assign look_way = hit_vec[3] ? 2'd3 : hit_vec[2] ? 2'd2 : hit_vec[1] ? 2'd1 : 2'd0;
  assign look_data_ok = data_ok_reg[look_way];
  assign look_data = data_q[look_way];
  assign look_other_hit = |other_vec;

  // Apply an atomic's update only while its line is still cached
  assign update_line_valid = valid_reg[update_way][update_set] &&
                             (ctx_reg[update_way][update_set] == update_ctx);
  assign update_now = update_valid && update_line_valid;

  // Choose the victim: an invalid way first, else the pseudo-LRU way
  always @(*) begin
    if (!valid_reg[0][install_set]) begin
      victim = 2'd0;
    end else if (!valid_reg[1][install_set]) begin
      victim = 2'd1;
    end else if (!valid_reg[2][install_set]) begin
      victim = 2'd2;
    end else if (!valid_reg[3][install_set]) begin
      victim = 2'd3;
    end else if (!plru_reg[install_set][0]) begin
      victim = {1'b0, plru_reg[install_set][1]};
    end else begin
      victim = {1'b1, plru_reg[install_set][2]};
    end
  end

  assign install_way = victim;

  // Update valid and context bits; an invalidation wins over an install
  integer set_index;
  integer way_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
        valid_reg[way_index] <= {SETS{1'b0}};
      end
    end else begin
      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
        for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
          if (install_valid && (install_way == way_index[1:0]) && (install_set == set_index[SET_W-1:0])) begin
            valid_reg[way_index][set_index] <= !inval_now[install_ctx];
          end else if (inval_now[ctx_reg[way_index][set_index]]) begin
            valid_reg[way_index][set_index] <= 1'b0;
          end
        end
      end
    end
  end

  // Context bits of each line
  always @(posedge clk) begin
    if (!rst_n) begin
      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
        for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
          ctx_reg[way_index][set_index] <= {CTX_W{1'b0}};
        end
      end
    end else if (install_valid) begin
      ctx_reg[install_way][install_set] <= install_ctx;
    end
  end

  // Point the tree away from the way used: touch first, then install
  always @(posedge clk) begin
    if (!rst_n) begin
      for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
        plru_reg[set_index] <= 3'b000;
      end
    end else begin
      for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
        if (install_valid && (install_set == set_index[SET_W-1:0])) begin
          plru_reg[set_index] <= plru_after(plru_reg[set_index], install_way);
        end else if (touch_valid && (touch_set == set_index[SET_W-1:0])) begin
          plru_reg[set_index] <= plru_after(plru_reg[set_index], touch_way);
        end
      end
    end
  end

  function [2:0] plru_after;
    input [2:0] bits;
    input [1:0] used;
    begin
      plru_after = bits;
      plru_after[0] = ~used[1];
      if (used[1]) begin
        plru_after[2] = ~used[0];
      end else begin
        plru_after[1] = ~used[0];
      end
    end
  endfunction

endmodule
