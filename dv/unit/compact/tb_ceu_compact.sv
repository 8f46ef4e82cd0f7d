// Compaction unit test

`include "ceu_defs.vh"

module tb_ceu_compact;

  localparam int Word = `CEU_DATA_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [15:0] exec_mask;
  logic [1:0] mode;
  logic one_lane;
  logic quarter;
  logic [2:0] cycles;
  logic [4:0] feed_cycles;
  logic [4:0] charge;
  logic [31:0] swz_sel;
  logic [15:0] swz_en;
  logic [31:0] quad_sel;
  logic [15:0] lane_en;
  logic [63:0] chan;
  logic [1:0] step;
  logic [`CEU_VEC_W-1:0] vector;
  logic [`CEU_VEC_W-1:0] swizzled;
  logic [`CEU_QUAD_W-1:0] lanes;
  logic [`CEU_VEC_W-1:0] placed;
  logic [15:0] wen;

  int passed = 0;
  int failed = 0;

  always #5 clk = ~clk;

  ceu_compact_sched u_sched (
      .exec_mask(exec_mask),
      .mode(mode),
      .one_lane(one_lane),
      .quarter(quarter),
      .cycles(cycles),
      .feed_cycles(feed_cycles),
      .charge(charge),
      .swz_sel(swz_sel),
      .swz_en(swz_en),
      .quad_sel(quad_sel),
      .lane_en(lane_en),
      .chan(chan)
  );

  ceu_compact_swz u_swz (
      .in_data (vector),
      .swz_sel (swz_sel),
      .swz_en  (swz_en),
      .out_data(swizzled)
  );

  ceu_compact_sel u_sel (
      .in_data (swizzled),
      .quad_sel(quad_sel[8*step+:8]),
      .out_data(lanes)
  );

  ceu_compact_inv u_inv (
      .in_data(lanes),
      .lane_en(lane_en[4*step+:4]),
      .chan(chan[16*step+:16]),
      .out_data(placed),
      .out_wen(wen)
  );

  // Model of one schedule, written from the mode rules
  typedef struct {
    int cycles;
    int feed;
    int charge;
    bit enable[16];
    int channel[16];
    bit channel_known[16];
  } plan_t;

  function automatic plan_t model(input logic [15:0] bits, input logic [1:0] how, input bit single,
                                  input bit slow);
    plan_t plan;
    int active[$];
    int quads[$];
    for (int c = 0; c < 16; c++) if (bits[c]) active.push_back(c);
    for (int q = 0; q < 4; q++) if (bits[4*q+:4] != 4'd0) quads.push_back(q);
    for (int s = 0; s < 16; s++) begin
      plan.enable[s] = 1'b0;
      plan.channel[s] = 0;
      plan.channel_known[s] = 1'b0;
    end
    case (how)
      `CEU_MODE_SCC: begin
        plan.cycles = (active.size() + 3) / 4;
        foreach (active[r]) begin
          plan.enable[r] = 1'b1;
          plan.channel[r] = active[r];
          plan.channel_known[r] = 1'b1;
        end
      end
      `CEU_MODE_BCC: begin
        plan.cycles = quads.size();
        foreach (quads[k]) begin
          for (int l = 0; l < 4; l++) begin
            plan.channel[4*k+l] = 4 * quads[k] + l;
            plan.channel_known[4*k+l] = 1'b1;
            plan.enable[4*k+l] = bits[4*quads[k]+l];
          end
        end
      end
      default: begin
        plan.cycles = (active.size() == 0) ? 0 : 4;
        for (int s = 0; s < 16; s++) begin
          plan.channel[s] = s;
          plan.channel_known[s] = 1'b1;
          plan.enable[s] = bits[s];
        end
      end
    endcase
    if (single && how == `CEU_MODE_SCC) plan.feed = active.size();
    else if (single || slow) plan.feed = 4 * plan.cycles;
    else plan.feed = plan.cycles;
    if (active.size() == 0) plan.charge = (how == `CEU_MODE_BCC) ? 0 : 1;
    else plan.charge = plan.feed;
    return plan;
  endfunction

  task automatic record(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $error("mask %04h mode %0d one_lane %0b quarter %0b: %s", exec_mask, mode, one_lane,
               quarter, what);
      end
    end
  endtask

  // Compare the schedule outputs with the model
  task automatic check_schedule(input plan_t plan);
    bit ok = 1'b1;
    string why = "";
    if (int'(cycles) != plan.cycles) begin
      ok  = 1'b0;
      why = $sformatf("cycles %0d, expected %0d", cycles, plan.cycles);
    end
    if (int'(feed_cycles) != plan.feed) begin
      ok  = 1'b0;
      why = $sformatf("%s feed_cycles %0d, expected %0d", why, feed_cycles, plan.feed);
    end
    if (int'(charge) != plan.charge) begin
      ok  = 1'b0;
      why = $sformatf("%s charge %0d, expected %0d", why, charge, plan.charge);
    end
    for (int s = 0; s < 16; s++) begin
      if (lane_en[s] != plan.enable[s]) begin
        ok  = 1'b0;
        why = $sformatf("%s lane_en[%0d]=%0b", why, s, lane_en[s]);
      end
      if (plan.channel_known[s] && (plan.enable[s] || mode != `CEU_MODE_SCC) &&
          int'(chan[4*s+:4]) != plan.channel[s]) begin
        ok  = 1'b0;
        why = $sformatf("%s chan[%0d]=%0d, expected %0d", why, s, chan[4*s+:4], plan.channel[s]);
      end
    end
    record(ok, why);
  endtask

  // Expected swizzle, from where each channel lands
  task automatic check_swizzle(input plan_t plan);
    bit ok = 1'b1;
    string why = "";
    logic [15:0] want_en = 16'd0;
    for (int s = 0; s < 16; s++) begin
      if (plan.enable[s]) begin
        int quad = plan.channel[s] / 4;
        int lane = s % 4;
        want_en[4*quad+lane] = 1'b1;
        if (int'(swz_sel[8*quad+2*lane+:2]) != plan.channel[s] % 4) begin
          ok  = 1'b0;
          why = $sformatf("%s swz_sel quad %0d lane %0d", why, quad, lane);
        end
        if (int'(quad_sel[2*s+:2]) != quad) begin
          ok  = 1'b0;
          why = $sformatf("%s quad_sel slot %0d", why, s);
        end
      end
    end
    if (swz_en != want_en) begin
      ok  = 1'b0;
      why = $sformatf("%s swz_en %04h, expected %04h", why, swz_en, want_en);
    end
    for (int s = 0; s < 16; s++) begin
      if (!want_en[s] && swizzled[Word*s+:Word] !== '0) begin
        ok  = 1'b0;
        why = $sformatf("%s swizzled position %0d not zero", why, s);
      end
    end
    record(ok, why);
  endtask

  // Run each compressed cycle through select and inverse
  task automatic check_round_trip(input plan_t plan);
    logic [`CEU_VEC_W-1:0] result;
    logic [`CEU_VEC_W-1:0] background;
    logic [15:0] written = 16'd0;
    bit ok = 1'b1;
    string why = "";
    for (int i = 0; i < `CEU_VEC_W / 32; i++) background[32*i+:32] = $urandom();
    result = background;
    for (int k = 0; k < plan.cycles; k++) begin
      @(negedge clk);
      step = k[1:0];
      #1;
      for (int l = 0; l < 4; l++) begin
        if (plan.enable[4*k+l] && lanes[Word*l+:Word] != vector[Word*plan.channel[4*k+l]+:Word]) begin
          ok  = 1'b0;
          why = $sformatf("%s cycle %0d lane %0d data", why, k, l);
        end
      end
      if ((written & wen) != 16'd0) begin
        ok  = 1'b0;
        why = $sformatf("%s channel written twice in cycle %0d", why, k);
      end
      written |= wen;
      for (int c = 0; c < 16; c++) if (wen[c]) result[Word*c+:Word] = placed[Word*c+:Word];
    end
    if (written != exec_mask) begin
      ok  = 1'b0;
      why = $sformatf("%s written %04h", why, written);
    end
    for (int c = 0; c < 16; c++) begin
      if (result[Word*c+:Word] != (exec_mask[c] ? vector[Word*c+:Word] : background[Word*c+:Word])) begin
        ok  = 1'b0;
        why = $sformatf("%s channel %0d result", why, c);
      end
    end
    record(ok, why);
  endtask

  // Bind the checkers
  bind ceu_compact_sched ceu_compact_chk u_compact_chk (
      .clk(tb_ceu_compact.clk),
      .rst_n(tb_ceu_compact.rst_n),
      .exec_mask(exec_mask),
      .mode(mode),
      .one_lane(one_lane),
      .quarter(quarter),
      .cycles(cycles),
      .feed_cycles(feed_cycles),
      .charge(charge),
      .swz_sel(swz_sel),
      .swz_en(swz_en),
      .quad_sel(quad_sel),
      .lane_en(lane_en),
      .chan(chan)
  );

  bind ceu_compact_inv ceu_compact_inv_chk u_compact_inv_chk (
      .clk(tb_ceu_compact.clk),
      .rst_n(tb_ceu_compact.rst_n),
      .in_data(in_data),
      .lane_en(lane_en),
      .chan(chan),
      .out_data(out_data),
      .out_wen(out_wen)
  );

  initial begin
    static string mode_name[3] = '{"OFF", "BCC", "SCC"};
    static string kind_name[3] = '{"four-lane", "one-lane", "quarter"};
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    exec_mask = 16'd0;
    mode = `CEU_MODE_OFF;
    one_lane = 1'b0;
    quarter = 1'b0;
    step = 2'd0;
    vector = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int m = 0; m < 3; m++) begin
      for (int kind = 0; kind < 3; kind++) begin
        automatic int failed_before = failed;
        for (int bits = 0; bits < 65536; bits++) begin
          plan_t plan;
          @(negedge clk);
          exec_mask = bits[15:0];
          mode = m[1:0];
          one_lane = (kind == 1);
          quarter = (kind == 2);
          step = 2'd0;
          plan = model(exec_mask, mode, one_lane, quarter);
          if (kind == 0) begin
            for (int i = 0; i < `CEU_VEC_W / 32; i++) vector[32*i+:32] = $urandom();
          end
          #1;
          check_schedule(plan);
          if (kind == 0) begin
            check_swizzle(plan);
            check_round_trip(plan);
          end
        end
        $display("mode %s, %s: 65536 masks, %0d failures", mode_name[m], kind_name[kind],
                 failed - failed_before);
      end
    end

    @(negedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "compaction test failed");
    $finish;
  end

endmodule
