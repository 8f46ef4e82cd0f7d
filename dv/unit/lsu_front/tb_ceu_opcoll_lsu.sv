// Load-store collector testbench

`include "ceu_defs.vh"

module tb_ceu_opcoll_lsu;

  localparam int Count = 3000;
  localparam int Banks = `CEU_BANKS;
  localparam int VecW = `CEU_VEC_W;
  localparam int Lsrc = `CEU_LSRC_N;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [Banks-1:0] rd_req;
  logic [Banks*`CEU_ROW_W-1:0] rd_row;
  logic [Banks-1:0] rd_gnt;
  logic sv_rd_req = 1'b0;
  logic [1:0] sv_rd_bank = '0;
  logic [`CEU_ROW_W-1:0] sv_rd_row = '0;
  logic [Banks*VecW-1:0] rd_data;
  logic lsu_iss_valid;
  logic lsu_iss_ready;
  logic [`CEU_ISS_W-1:0] lsu_iss_bus;
  logic lsu_coll_valid;
  logic lsu_coll_ready;
  logic msg_coll_valid;
  logic msg_coll_ready;
  logic [`CEU_ISS_W-1:0] lsu_coll_bus;
  logic [Lsrc*VecW-1:0] lsu_coll_src;

  // The ALU ports stay idle here, and the top-level tests cover them
  /* verilator lint_off UNUSEDSIGNAL */
  logic fpu_iss_ready;
  logic int_iss_ready;
  logic fpu_feed_valid;
  logic int_feed_valid;
  logic [`CEU_POP_W-1:0] fpu_feed_op;
  logic [`CEU_POP_W-1:0] int_feed_op;
  logic [3:0] fpu_feed_lane_en;
  logic [3:0] int_feed_lane_en;
  logic [`CEU_QUAD_W-1:0] fpu_feed_a, fpu_feed_b, fpu_feed_c;
  logic [`CEU_QUAD_W-1:0] int_feed_a, int_feed_b, int_feed_c;
  logic [3:0] int_feed_pred;
  logic [`CEU_PTAG_W-1:0] fpu_feed_tag;
  logic [`CEU_PTAG_W-1:0] int_feed_tag;
  logic fpu_alloc_valid;
  logic int_alloc_valid;
  logic [`CEU_WQ_ID_W-1:0] fpu_alloc_buf;
  logic [`CEU_WQ_ID_W-1:0] int_alloc_buf;
  logic [`CEU_ISS_W-1:0] fpu_alloc_bus;
  logic [`CEU_ISS_W-1:0] int_alloc_bus;
  logic fpu_src_done_valid;
  logic int_src_done_valid;
  logic [`CEU_SLOT_W-1:0] fpu_src_done_slot;
  logic [`CEU_SLOT_W-1:0] int_src_done_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  ceu_opcoll u_opcoll (
      .clk               (clk),
      .rst_n             (rst_n),
      .fpu_iss_valid     (1'b0),
      .fpu_iss_ready     (fpu_iss_ready),
      .fpu_iss_bus       ('0),
      .int_iss_valid     (1'b0),
      .int_iss_ready     (int_iss_ready),
      .int_iss_bus       ('0),
      .rd_req            (rd_req),
      .rd_row            (rd_row),
      .rd_gnt            (rd_gnt),
      .rd_data           (rd_data),
      .sv_rd_req         (sv_rd_req),
      .sv_rd_bank        (sv_rd_bank),
      .fpu_feed_valid    (fpu_feed_valid),
      .fpu_feed_ready    (1'b1),
      .fpu_feed_op       (fpu_feed_op),
      .fpu_feed_lane_en  (fpu_feed_lane_en),
      .fpu_feed_a        (fpu_feed_a),
      .fpu_feed_b        (fpu_feed_b),
      .fpu_feed_c        (fpu_feed_c),
      .fpu_feed_tag      (fpu_feed_tag),
      .int_feed_valid    (int_feed_valid),
      .int_feed_ready    (1'b1),
      .int_feed_op       (int_feed_op),
      .int_feed_lane_en  (int_feed_lane_en),
      .int_feed_a        (int_feed_a),
      .int_feed_b        (int_feed_b),
      .int_feed_c        (int_feed_c),
      .int_feed_pred     (int_feed_pred),
      .int_feed_tag      (int_feed_tag),
      .fpu_alloc_valid   (fpu_alloc_valid),
      .fpu_alloc_buf     (fpu_alloc_buf),
      .fpu_alloc_bus     (fpu_alloc_bus),
      .fpu_buf_free      ('1),
      .int_alloc_valid   (int_alloc_valid),
      .int_alloc_buf     (int_alloc_buf),
      .int_alloc_bus     (int_alloc_bus),
      .int_buf_free      ('1),
      .fpu_src_done_valid(fpu_src_done_valid),
      .fpu_src_done_slot (fpu_src_done_slot),
      .int_src_done_valid(int_src_done_valid),
      .int_src_done_slot (int_src_done_slot),
      .lsu_iss_valid     (lsu_iss_valid),
      .lsu_iss_ready     (lsu_iss_ready),
      .lsu_iss_bus       (lsu_iss_bus),
      .lsu_coll_valid    (lsu_coll_valid),
      .lsu_coll_ready    (lsu_coll_ready),
      .msg_coll_valid    (msg_coll_valid),
      .msg_coll_ready    (msg_coll_ready),
      .lsu_coll_bus      (lsu_coll_bus),
      .lsu_coll_src      (lsu_coll_src)
  );

  // Register banks whose rows hold a fixed pattern of bank, row and channel
  function automatic logic [VecW-1:0] row_data(int bank, int row);
    logic [VecW-1:0] data;
    for (int c = 0; c < 16; c++) data[32*c+:32] = {8'(bank), 8'(c), 16'(row * 40503 + bank * 7)};
    return data;
  endfunction

  logic [Banks-1:0] access_reg;
  logic [Banks-1:0] access_save_reg;
  logic [Banks*`CEU_ROW_W-1:0] access_row_reg;
  logic [Banks-1:0] grant_reg;
  logic [Banks-1:0] grant_save_reg;
  logic [Banks*`CEU_ROW_W-1:0] row_reg;
  int reads;
  int save_reads;

  // A save read takes its bank ahead of the collectors, and its data are the
  // inverse of the row pattern, so that a collector that latched them would
  // hold the wrong row
  wire [Banks-1:0] save_on = sv_rd_req ? (Banks'(1) << sv_rd_bank) : '0;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      rd_data[VecW*b+:VecW] = !grant_reg[b] ? 'x :
          grant_save_reg[b] ? ~row_data(b, row_reg[`CEU_ROW_W*b+:`CEU_ROW_W]) :
          row_data(b, row_reg[`CEU_ROW_W*b+:`CEU_ROW_W]);
    end
  end

  always @(posedge clk) begin
    // The register file makes a promised read in the next cycle, and its
    // data return in the cycle after that
    access_reg      <= rd_gnt & (rd_req | save_on);
    access_save_reg <= rd_gnt & save_on;
    for (int b = 0; b < Banks; b++) begin
      access_row_reg[`CEU_ROW_W*b+:`CEU_ROW_W] <= save_on[b] ? sv_rd_row :
          rd_row[`CEU_ROW_W*b+:`CEU_ROW_W];
    end
    grant_reg      <= access_reg;
    grant_save_reg <= access_save_reg;
    row_reg        <= access_row_reg;
    if (rst_n) reads += $countones(rd_gnt & rd_req & ~save_on);
    if (rst_n) save_reads += $countones(rd_gnt & save_on);
  end

  // Model save engine, one read held until promised
  bit save_run;
  bit save_taken;
  always @(posedge clk) save_taken = sv_rd_req && rd_gnt[sv_rd_bank];

  // Instructions with the latches each needs, in CEU_LSRC order
  typedef struct {
    logic [`CEU_ISS_W-1:0] iss;
    logic [Lsrc-1:0] need;
  } item_t;

  item_t waiting[$];
  item_t issued[$];
  int expected_reads;
  int errors;
  int taken;

  function automatic item_t make(int serial);
    item_t t;
    logic [`CEU_INFO_W-1:0] info;
    logic [127:0] instr;
    int kind;
    t.iss = '0;
    info  = '0;
    instr = '0;
    kind  = $urandom_range(0, 5);
    case (kind)
      0: begin
        instr[`CEU_I_OP] = `CEU_OP_LD;
        info[`CEU_INFO_SRC_RD] = 3'b001;
        info[`CEU_INFO_MEM] = 1'b1;
        t.need = 6'b000001;
      end
      1: begin
        instr[`CEU_I_OP] = `CEU_OP_ST;
        info[`CEU_INFO_SRC_RD] = 3'b011;
        info[`CEU_INFO_MEM] = 1'b1;
        t.need = 6'b000101;
      end
      2: begin
        instr[`CEU_I_OP] = `CEU_OP_ST;
        info[`CEU_INFO_SRC_RD] = 3'b011;
        info[`CEU_INFO_SRC_PAIR] = 3'b010;
        info[`CEU_INFO_MEM] = 1'b1;
        t.need = 6'b001101;
      end
      3: begin
        instr[`CEU_I_OP] = `CEU_OP_ATOM;
        info[`CEU_INFO_SRC_RD] = 3'b111;
        info[`CEU_INFO_MEM] = 1'b1;
        t.need = 6'b010101;
      end
      4: begin
        instr[`CEU_I_OP] = `CEU_OP_SAMPLE;
        info[`CEU_INFO_SRC_RD] = 3'b011;
        info[`CEU_INFO_DST_WR] = 1'b1;
        info[`CEU_INFO_DST_PAIR] = 1'b1;
        info[`CEU_INFO_MSG] = 1'b1;
        info[`CEU_INFO_QUAD] = 1'b1;
        t.need = 6'b000101;
      end
      default: begin
        instr[`CEU_I_OP] = `CEU_OP_RTWRITE;
        info[`CEU_INFO_SRC_RD] = 3'b001;
        info[`CEU_INFO_SRC_PAIR] = 3'b001;
        info[`CEU_INFO_MSG] = 1'b1;
        info[`CEU_INFO_QUAD] = 1'b1;
        t.need = 6'b001111;
      end
    endcase
    info[`CEU_INFO_PORT] = `CEU_PORT_LSU;
    t.iss[`CEU_ISS_INSTR] = instr;
    t.iss[`CEU_ISS_INFO] = info;
    t.iss[`CEU_ISS_PC] = 32'(serial);
    t.iss[`CEU_ISS_EXEC] = 16'($urandom()) | 16'h1;
    t.iss[`CEU_ISS_SRC0_PA] = 11'($urandom());
    t.iss[`CEU_ISS_SRC0_PB] = 11'($urandom());
    t.iss[`CEU_ISS_SRC1_PA] = 11'($urandom());
    t.iss[`CEU_ISS_SRC1_PB] = 11'($urandom());
    t.iss[`CEU_ISS_SRC2_PA] = 11'($urandom());
    t.iss[`CEU_ISS_SRC2_PB] = 11'($urandom());
    t.iss[`CEU_ISS_DST_PA] = 11'($urandom());
    return t;
  endfunction

  function automatic logic [`CEU_PHYS_W-1:0] phys(logic [`CEU_ISS_W-1:0] iss, int latch);
    case (latch)
      0: return iss[`CEU_ISS_SRC0_PA];
      1: return iss[`CEU_ISS_SRC0_PB];
      2: return iss[`CEU_ISS_SRC1_PA];
      3: return iss[`CEU_ISS_SRC1_PB];
      4: return iss[`CEU_ISS_SRC2_PA];
      default: return iss[`CEU_ISS_SRC2_PB];
    endcase
  endfunction

  // Check every instruction taken against the rows its latches name
  bit iss_taken;
  bit coll_taken;
  always @(posedge clk) begin
    iss_taken  = lsu_iss_valid && lsu_iss_ready;
    coll_taken = (lsu_coll_valid && lsu_coll_ready) || (msg_coll_valid && msg_coll_ready);
    if (rst_n && (lsu_coll_valid || msg_coll_valid)) begin
      logic [`CEU_INFO_W-1:0] offer_info;
      offer_info = lsu_coll_bus[`CEU_ISS_INFO];
      if (lsu_coll_valid == msg_coll_valid || msg_coll_valid != offer_info[`CEU_INFO_MSG]) begin
        errors++;
        $display("tb_ceu_opcoll_lsu: ERROR: word %h offered to the wrong unit",
                 lsu_coll_bus[`CEU_ISS_PC]);
      end
    end
    if (rst_n && coll_taken) begin
      int found;
      found = -1;
      foreach (issued[i]) if (issued[i].iss == lsu_coll_bus) found = i;
      if (found < 0) begin
        errors++;
        $display("tb_ceu_opcoll_lsu: ERROR: offered word %h was not issued or was taken twice",
                 lsu_coll_bus[`CEU_ISS_PC]);
      end else begin
        for (int l = 0; l < Lsrc; l++) begin
          logic [`CEU_PHYS_W-1:0] pa;
          pa = phys(issued[found].iss, l);
          if (issued[found].need[l] && lsu_coll_src[VecW*l+:VecW] !== row_data(
                  pa[`CEU_PHYS_W-1-:2], pa[`CEU_ROW_W-1:0]
              )) begin
            errors++;
            if (errors < 20)
              $display(
                  "tb_ceu_opcoll_lsu: ERROR: pc %0d latch %0d holds the wrong row",
                  lsu_coll_bus[`CEU_ISS_PC],
                  l
              );
          end
        end
        issued.delete(found);
        taken++;
      end
    end
  end

  // Drive the issue port and the consumer's ready at the falling edge
  item_t current;
  bit current_valid;
  initial begin
    string seed_name;
    int unsigned seed_value;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "opcoll_lsu_mixed";
    seed_value = 32'h811C9DC5;
    foreach (seed_name[i]) seed_value = (seed_value ^ seed_name[i]) * 32'h0100_0193;
    void'($urandom(seed_value));
    $display("tb_ceu_opcoll_lsu: seed %s (%0d), %0d instructions", seed_name, seed_value, Count);
    for (int i = 0; i < Count; i++) waiting.push_back(make(i));
    foreach (waiting[i]) expected_reads += $countones(waiting[i].need);
    save_run = $test$plusargs("save");
    lsu_iss_valid = 1'b0;
    lsu_iss_bus = '0;
    lsu_coll_ready = 1'b0;
    msg_coll_ready = 1'b0;
    rd_gnt = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int t = 0; t < 100000 && taken < Count; t++) begin
      @(negedge clk);
      if (iss_taken) current_valid = 1'b0;
      if (!current_valid && waiting.size() > 0 && $urandom_range(0, 2) != 0) begin
        current = waiting.pop_front();
        current_valid = 1'b1;
        issued.push_back(current);
      end
      lsu_iss_valid  = current_valid;
      lsu_iss_bus    = current.iss;
      lsu_coll_ready = ($urandom_range(0, 2) != 0);
      msg_coll_ready = ($urandom_range(0, 2) != 0);
      if (save_taken) sv_rd_req = 1'b0;
      if (save_run && !sv_rd_req && $urandom_range(0, 1) == 0) begin
        sv_rd_req  = 1'b1;
        sv_rd_bank = 2'($urandom_range(0, Banks - 1));
        sv_rd_row  = `CEU_ROW_W'($urandom());
      end
      for (int b = 0; b < Banks; b++) begin
        rd_gnt[b] = (rd_req[b] || (sv_rd_req && sv_rd_bank == b)) && ($urandom_range(0, 4) != 0);
      end
      if (t % 10000 == 0) $display("tb_ceu_opcoll_lsu: cycle %0d, %0d taken", t, taken);
    end
    @(negedge clk);
    if (taken != Count) begin
      errors++;
      $display("tb_ceu_opcoll_lsu: ERROR: %0d of %0d instructions taken", taken, Count);
    end
    if (reads != expected_reads) begin
      errors++;
      $display("tb_ceu_opcoll_lsu: ERROR: %0d bank reads, %0d needed", reads, expected_reads);
    end
    if (save_run && save_reads < Count / 2) begin
      errors++;
      $display("tb_ceu_opcoll_lsu: ERROR: only %0d save reads", save_reads);
    end
    $display("tb_ceu_opcoll_lsu: %0d instructions, %0d reads, %0d save reads", taken, reads,
             save_reads);
    $display("tb_ceu_opcoll_lsu: %0d passed, %0d failed", taken, errors);
    if (errors == 0) $display("tb_ceu_opcoll_lsu: PASS");
    else $fatal(1, "load-store collector testbench failed with %0d errors", errors);
    $finish;
  end

endmodule
