// Operand collector checker

`include "ceu_defs.vh"

module ceu_opcoll_chk #(
    parameter int PORTS = 2,
    parameter int PORT_UNITS = `CEU_ALU_COLLECTORS,
    parameter int LSU_UNITS = `CEU_LSU_COLLECTORS
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic [                                  PORTS-1:0] iss_valid,
    input logic [                                  PORTS-1:0] iss_ready,
    input logic [             PORTS*PORT_UNITS+LSU_UNITS-1:0] unit_valid,
    input logic [             PORTS*PORT_UNITS+LSU_UNITS-1:0] unit_alloc,
    input logic [             PORTS*PORT_UNITS+LSU_UNITS-1:0] unit_release,
    input logic [                       PORTS*PORT_UNITS-1:0] unit_collected,
    input logic [                       PORTS*PORT_UNITS-1:0] unit_sd_ack,
    input logic [(PORTS*PORT_UNITS+LSU_UNITS)*`CEU_BANKS-1:0] unit_req,
    input logic [(PORTS*PORT_UNITS+LSU_UNITS)*`CEU_BANKS-1:0] unit_grant,
    input logic [        (PORTS*PORT_UNITS+LSU_UNITS)**2-1:0] unit_older,
    input logic [`CEU_BANKS*(PORTS*PORT_UNITS+LSU_UNITS)-1:0] land_unit,
    input logic [                             `CEU_BANKS-1:0] rd_req,
    input logic [                             `CEU_BANKS-1:0] rd_gnt,
    input logic [                             `CEU_BANKS-1:0] save_bank,
    input logic [                                  PORTS-1:0] feed_valid,
    input logic [                                  PORTS-1:0] feed_ready,
    input logic [                       PORTS*`CEU_POP_W-1:0] feed_op,
    input logic [                                PORTS*4-1:0] feed_lane_en,
    input logic [                    PORTS*3*`CEU_QUAD_W-1:0] feed_data,
    input logic [                      PORTS*`CEU_PTAG_W-1:0] feed_tag,
    input logic [                                PORTS*2-1:0] feed_unit,
    input logic [                                PORTS*8-1:0] feed_sel,
    input logic [                                PORTS*8-1:0] feed_cycle_sel,
    input logic [                                  PORTS-1:0] feed_narrow,
    input logic [                       PORTS*PORT_UNITS-1:0] feed_hot,
    input logic [                      PORTS*`CEU_INFO_W-1:0] feed_info,
    input logic [                                  PORTS-1:0] alloc_valid,
    input logic [                    PORTS*`CEU_WQ_ID_W-1:0] alloc_buf,
    input logic [                    PORTS*`CEU_WQ_DEPTH-1:0] buf_free,
    input logic [                                  PORTS-1:0] src_done_valid,
    input logic                                               lsu_iss_valid,
    input logic                                               lsu_iss_ready,
    input logic                                               lsu_coll_valid,
    input logic                                               lsu_coll_ready,
    input logic [                             `CEU_ISS_W-1:0] lsu_coll_bus,
    input logic [                 `CEU_LSRC_N*`CEU_VEC_W-1:0] lsu_coll_src
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int UNITS = PORTS * PORT_UNITS;
  localparam int ALL = UNITS + LSU_UNITS;
  localparam int BANKS = `CEU_BANKS;

  // Per-unit history since allocation
  logic [UNITS-1:0] sd_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sd_seen <= '0;
    end else begin
      for (int unit = 0; unit < UNITS; unit++) begin
        if (unit_alloc[unit]) sd_seen[unit] <= 1'b0;
        else if (unit_sd_ack[unit]) sd_seen[unit] <= 1'b1;
      end
    end
  end

  // Buffers allocated and not yet matched by a released unit, per port
  logic [2:0] open_allocs[PORTS];
  logic [PORTS-1:0] port_release;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      port_release[port] = |unit_release[PORT_UNITS*port+:PORT_UNITS];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) open_allocs[port] <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        open_allocs[port] <= open_allocs[port] + 3'(alloc_valid[port]) - 3'(port_release[port]);
      end
    end
  end

  genvar g_unit;
  generate
    for (g_unit = 0; g_unit < UNITS; g_unit = g_unit + 1) begin : g_units
      localparam int PORT = g_unit / PORT_UNITS;
      localparam int LOCAL = g_unit % PORT_UNITS;

      // A unit is taken only when free
      a_alloc_free :
      assert property (@(posedge clk) disable iff (in_reset) unit_alloc[g_unit] |-> !unit_valid[g_unit]);

      // A unit is freed only by the last cycle of its own instruction entering the pipe
      a_release_last :
      assert property (@(posedge clk) disable iff (in_reset)
          unit_release[g_unit] |-> (feed_valid[PORT] && feed_ready[PORT] &&
                                    feed_tag[`CEU_PTAG_W*PORT+`CEU_PTAG_LAST] &&
                                    (feed_unit[2*PORT+:2] == 2'(LOCAL))));

      a_fall_on_release :
      assert property (@(posedge clk) disable iff (in_reset) $past(rst_n) && $fell(
          unit_valid[g_unit]
      ) |-> $past(
          unit_release[g_unit]
      ));

      // The feed takes only a unit that holds its sources
      a_feed_collected :
      assert property (@(posedge clk) disable iff (in_reset)
          (feed_valid[PORT] && (feed_unit[2*PORT+:2] == 2'(LOCAL))) |->
          (unit_valid[g_unit] && unit_collected[g_unit]));

      // Source-done exactly once per instruction, before the unit is freed
      a_sd_once :
      assert property (@(posedge clk) disable iff (in_reset) unit_sd_ack[g_unit] |-> !sd_seen[g_unit]);

      a_sd_before_release :
      assert property (@(posedge clk) disable iff (in_reset)
          unit_release[g_unit] |-> (sd_seen[g_unit] || unit_sd_ack[g_unit]));

      // Source-done only once every read of the unit is promised
      a_sd_promised :
      assert property (@(posedge clk) disable iff (in_reset)
          unit_sd_ack[g_unit] |-> (unit_valid[g_unit] && !(|unit_req[BANKS*g_unit+:BANKS])));

      // Reads are requested only while the unit is live
      a_req_valid :
      assert property (@(posedge clk) disable iff (in_reset)
          (|unit_req[BANKS*g_unit+:BANKS]) |-> unit_valid[g_unit]);

      c_unit_reused :
      cover property (@(posedge clk) disable iff (in_reset) unit_release[g_unit] ##1 unit_alloc[g_unit]);
    end
  endgenerate

  // Bank grants: one unit each, the oldest requester, only when the file grants it
  genvar g_bank;
  generate
    for (g_bank = 0; g_bank < BANKS; g_bank = g_bank + 1) begin : g_banks
      logic [ALL-1:0] wants;
      logic [ALL-1:0] gets;
      logic [ALL-1:0] older_wants;
      logic [ALL-1:0] gets_reg;
      logic [ALL-1:0] access_reg;
      always_comb begin
        for (int unit = 0; unit < ALL; unit++) begin
          wants[unit] = unit_req[BANKS*unit+g_bank];
          gets[unit]  = unit_grant[BANKS*unit+g_bank];
        end
        older_wants = '0;
        for (int unit = 0; unit < ALL; unit++) begin
          if (gets[unit]) older_wants = wants & unit_older[ALL*unit+:ALL];
        end
      end

      a_one_grant :
      assert property (@(posedge clk) disable iff (in_reset) $onehot0(gets));

      a_grant_oldest :
      assert property (@(posedge clk) disable iff (in_reset) older_wants == '0);

      // The save read takes its bank ahead of every unit, so no unit is
      // granted it and none latches its data
      a_grant_with_file :
      assert property (@(posedge clk) disable iff (in_reset)
          (|gets) == (rd_gnt[g_bank] && rd_req[g_bank] && !save_bank[g_bank]));

      c_save_over_unit :
      cover property (@(posedge clk) disable iff (in_reset)
          save_bank[g_bank] && rd_gnt[g_bank] && rd_req[g_bank]);

      a_req_matches :
      assert property (@(posedge clk) disable iff (in_reset) (|wants) == rd_req[g_bank]);

      a_one_landing :
      assert property (@(posedge clk) disable iff (in_reset) $onehot0(land_unit[ALL*g_bank+:ALL]));

      // Read data returns two cycles after the grant, to the granted unit
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          access_reg <= '0;
          gets_reg   <= '0;
        end else begin
          access_reg <= gets;
          gets_reg   <= access_reg;
        end
      end

      a_landing_follows_grant :
      assert property (@(posedge clk) disable iff (in_reset) land_unit[ALL*g_bank+:ALL] == gets_reg);
    end
  endgenerate

  genvar g_port;
  generate
    for (g_port = 0; g_port < PORTS; g_port = g_port + 1) begin : g_ports
      // A presented compressed cycle is held until the pipe takes it. The sampled rst_n is
      // repeated because disable iff sees the value after the edge, which misses a one-cycle
      // reset.
      a_feed_hold :
      assert property (@(posedge clk) disable iff (in_reset)
          (rst_n && feed_valid[g_port] && !feed_ready[g_port]) |=>
          (feed_valid[g_port] &&
           $stable(
          feed_op[`CEU_POP_W*g_port+:`CEU_POP_W]
      ) && $stable(
          feed_lane_en[4*g_port+:4]
      ) && $stable(
          feed_data[3*`CEU_QUAD_W*g_port+:3*`CEU_QUAD_W]
      ) && $stable(
          feed_tag[`CEU_PTAG_W*g_port+2+:`CEU_PTAG_W-2]
      )));

      // The feed's registered quad selects and width match its unit's schedule
      a_feed_sel :
      assert property (@(posedge clk) disable iff (in_reset)
          feed_valid[g_port] |-> (feed_sel[8*g_port+:8] == feed_cycle_sel[8*g_port+:8]));

      a_feed_hot :
      assert property (@(posedge clk) disable iff (in_reset)
          feed_valid[g_port] |-> (feed_hot[PORT_UNITS*g_port+:PORT_UNITS] ==
                                  (PORT_UNITS'(1) << feed_unit[2*g_port+:2])));

      a_feed_narrow :
      assert property (@(posedge clk) disable iff (in_reset)
          feed_valid[g_port] |-> (feed_narrow[g_port] ==
                                  (feed_info[`CEU_INFO_W*g_port+`CEU_INFO_ONE_LANE] |
                                   feed_info[`CEU_INFO_W*g_port+`CEU_INFO_QUARTER])));

      // Every instruction allocates exactly one free result buffer, while its
      // first cycle is offered and no later than the pipe takes it
      a_alloc_first :
      assert property (@(posedge clk) disable iff (in_reset)
          alloc_valid[g_port] |-> (feed_valid[g_port] &&
                                   feed_tag[`CEU_PTAG_W*g_port+`CEU_PTAG_FIRST]));

      a_first_allocated :
      assert property (@(posedge clk) disable iff (in_reset)
          (feed_valid[g_port] && feed_ready[g_port] && feed_tag[`CEU_PTAG_W*g_port+`CEU_PTAG_FIRST])
          |-> ((open_allocs[g_port] + 3'(alloc_valid[g_port])) == 3'd1));

      a_alloc_free_buffer :
      assert property (@(posedge clk) disable iff (in_reset)
          alloc_valid[g_port] |-> buf_free[`CEU_WQ_DEPTH*g_port+alloc_buf[`CEU_WQ_ID_W*g_port+:`CEU_WQ_ID_W]]);

      a_alloc_matched :
      assert property (@(posedge clk) disable iff (in_reset)
          (open_allocs[g_port] + 3'(alloc_valid[g_port])) <= 3'd1);

      a_release_matched :
      assert property (@(posedge clk) disable iff (in_reset)
          port_release[g_port] |-> ((open_allocs[g_port] + 3'(alloc_valid[g_port])) == 3'd1));

      // Every compressed cycle carries the buffer its instruction allocated
      logic [`CEU_WQ_ID_W-1:0] alloc_buf_reg;
      always_ff @(posedge clk) begin
        if (alloc_valid[g_port]) alloc_buf_reg <= alloc_buf[`CEU_WQ_ID_W*g_port+:`CEU_WQ_ID_W];
      end

      a_tag_buffer :
      assert property (@(posedge clk) disable iff (in_reset)
          (feed_valid[g_port] && (open_allocs[g_port] + 3'(alloc_valid[g_port])) == 3'd1) |->
          (feed_tag[`CEU_PTAG_W*g_port+:`CEU_WQ_ID_W] ==
           (alloc_valid[g_port] ? alloc_buf[`CEU_WQ_ID_W*g_port+:`CEU_WQ_ID_W] : alloc_buf_reg)));

      // One source-done per port and cycle
      a_sd_port :
      assert property (@(posedge clk) disable iff (in_reset) $onehot0(
          unit_sd_ack[PORT_UNITS*g_port+:PORT_UNITS]
      ) && (src_done_valid[g_port] == (|unit_sd_ack[PORT_UNITS*g_port+:PORT_UNITS])));

      // An accepted instruction takes exactly one unit of its port
      a_iss_one_unit :
      assert property (@(posedge clk) disable iff (in_reset)
          (iss_valid[g_port] && iss_ready[g_port]) ==
          $onehot(
          unit_alloc[PORT_UNITS*g_port+:PORT_UNITS]
      ));

      a_iss_no_unit :
      assert property (@(posedge clk) disable iff (in_reset)
          !(iss_valid[g_port] && iss_ready[g_port]) |->
          (unit_alloc[PORT_UNITS*g_port+:PORT_UNITS] == '0));

      // The port accepts an instruction while a unit is free
      a_iss_ready :
      assert property (@(posedge clk) disable iff (in_reset)
          iss_ready[g_port] == !(&unit_valid[PORT_UNITS*g_port+:PORT_UNITS]));

      c_back_to_back :
      cover property (@(posedge clk) disable iff (in_reset)
          (feed_valid[g_port] && feed_ready[g_port] && feed_tag[`CEU_PTAG_W*g_port+`CEU_PTAG_LAST])
          ##1 (feed_valid[g_port] && feed_ready[g_port]));

      c_pipe_stall :
      cover property (@(posedge clk) disable iff (in_reset) feed_valid[g_port] && !feed_ready[g_port]);
    end
  endgenerate

  // Load-store units: taken when free, offered until taken, freed by the take
  logic [LSU_UNITS-1:0] lsu_alloc;
  logic [LSU_UNITS-1:0] lsu_release;
  logic [LSU_UNITS-1:0] lsu_valid;
  assign lsu_alloc   = unit_alloc[UNITS+:LSU_UNITS];
  assign lsu_release = unit_release[UNITS+:LSU_UNITS];
  assign lsu_valid   = unit_valid[UNITS+:LSU_UNITS];

  a_lsu_iss_ready :
  assert property (@(posedge clk) disable iff (in_reset) lsu_iss_ready == !(&lsu_valid));

  a_lsu_iss_one_unit :
  assert property (@(posedge clk) disable iff (in_reset) (lsu_iss_valid && lsu_iss_ready) ? $onehot(
      lsu_alloc
  ) : (lsu_alloc == '0));

  a_lsu_alloc_free :
  assert property (@(posedge clk) disable iff (in_reset) (lsu_alloc & lsu_valid) == '0);

  a_lsu_coll_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      lsu_coll_valid && !lsu_coll_ready |=>
      lsu_coll_valid && $stable(
      lsu_coll_bus
  ) && $stable(
      lsu_coll_src
  ));

  a_lsu_release_take :
  assert property (@(posedge clk) disable iff (in_reset) (lsu_coll_valid && lsu_coll_ready) ? $onehot(
      lsu_release
  ) : (lsu_release == '0));

  a_lsu_release_valid :
  assert property (@(posedge clk) disable iff (in_reset) (lsu_release & ~lsu_valid) == '0);

  a_lsu_offer_valid :
  assert property (@(posedge clk) disable iff (in_reset) lsu_coll_valid |-> (|lsu_valid));

  c_lsu_both_units :
  cover property (@(posedge clk) disable iff (in_reset) &lsu_valid);

  c_lsu_stall :
  cover property (@(posedge clk) disable iff (in_reset) lsu_coll_valid && !lsu_coll_ready);

endmodule

bind ceu_opcoll ceu_opcoll_chk u_opcoll_chk (
    .clk           (clk),
    .rst_n         (rst_n_reg),
    .iss_valid     ({int_iss_valid, fpu_iss_valid}),
    .iss_ready     ({int_iss_ready, fpu_iss_ready}),
    .unit_valid    (unit_valid),
    .unit_alloc    (unit_alloc),
    .unit_release  (unit_release),
    .unit_collected(unit_collected),
    .unit_sd_ack   (unit_sd_ack),
    .unit_req      (unit_req),
    .unit_grant    (unit_grant),
    .unit_older    (unit_older),
    .land_unit     (land_unit),
    .rd_req        (rd_req),
    .rd_gnt        (rd_gnt),
    .save_bank     (save_bank),
    .feed_valid    ({int_feed_valid, fpu_feed_valid}),
    .feed_ready    ({int_feed_ready, fpu_feed_ready}),
    .feed_op       ({int_feed_op, fpu_feed_op}),
    .feed_lane_en  ({int_feed_lane_en, fpu_feed_lane_en}),
    .feed_data     ({int_feed_c, int_feed_b, int_feed_a, fpu_feed_c, fpu_feed_b, fpu_feed_a}),
    .feed_tag      ({int_feed_tag, fpu_feed_tag}),
    .feed_unit     ({u_feed_int.unit_reg, u_feed_fpu.unit_reg}),
    .feed_sel      ({u_feed_int.sel_reg, u_feed_fpu.sel_reg}),
    .feed_cycle_sel({u_feed_int.quad_sel[8*u_feed_int.cycle+:8], u_feed_fpu.quad_sel[8*u_feed_fpu.cycle+:8]}),
    .feed_narrow   ({u_feed_int.narrow_reg, u_feed_fpu.narrow_reg}),
    .feed_hot      ({u_feed_int.unit_hot_reg, u_feed_fpu.unit_hot_reg}),
    .feed_info     ({u_feed_int.word[`CEU_ISS_INFO], u_feed_fpu.word[`CEU_ISS_INFO]}),
    .alloc_valid   ({int_alloc_valid, fpu_alloc_valid}),
    .alloc_buf     ({int_alloc_buf, fpu_alloc_buf}),
    .buf_free      ({int_buf_free, fpu_buf_free}),
    .src_done_valid({int_src_done_valid, fpu_src_done_valid}),
    .lsu_iss_valid (lsu_iss_valid),
    .lsu_iss_ready (lsu_iss_ready),
    .lsu_coll_valid(lsu_offer),
    .lsu_coll_ready(lsu_to_msg ? msg_coll_ready : lsu_coll_ready),
    .lsu_coll_bus  (lsu_coll_bus),
    .lsu_coll_src  (lsu_coll_src)
);
