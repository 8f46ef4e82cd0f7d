// Decode and instruction buffer checker

`include "ceu_defs.vh"

module ceu_decode_chk (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               fetch_valid,
    input logic [            `CEU_SLOT_W-1:0] fetch_slot,
    input logic                               fetch_second,
    input logic                               fetch_error,
    input logic                               launch_valid,
    input logic [            `CEU_SLOT_W-1:0] launch_slot,
    input logic                               free_valid,
    input logic [            `CEU_SLOT_W-1:0] free_slot,
    input logic [           `CEU_WARPS*2-1:0] ibuf_count,
    input logic [             `CEU_WARPS-1:0] head_valid,
    input logic [`CEU_WARPS*`CEU_INSTR_W-1:0] head_instr,
    input logic [   `CEU_WARPS*`CEU_PC_W-1:0] head_pc,
    input logic [ `CEU_WARPS*`CEU_INFO_W-1:0] head_info,
    input logic [  `CEU_WARPS*`CEU_SEQ_W-1:0] head_seq,
    input logic [             `CEU_WARPS-1:0] pop
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int WARPS = `CEU_WARPS;
  localparam int INSTR_W = `CEU_INSTR_W;
  localparam int PC_W = `CEU_PC_W;
  localparam int INFO_W = `CEU_INFO_W;
  localparam int SEQ_W = `CEU_SEQ_W;

  // Fetched pairs arrive only into an empty buffer
  a_fetch_into_empty :
  assert property (@(posedge clk) disable iff (in_reset)
      fetch_valid |-> (ibuf_count[2*fetch_slot+:2] == 2'd0));

  a_second_not_error :
  assert property (@(posedge clk) disable iff (in_reset)
      fetch_valid && fetch_error |-> !fetch_second);

  logic [WARPS-1:0] flush;
  logic [WARPS-1:0] written;
  logic [WARPS-1:0] ctrl_head;
  logic [WARPS-1:0] faulting;
  logic [WARPS-1:0] claims;

  // Summarize each warp in flat vectors, which every assertion below indexes
  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      flush[w] = (launch_valid && (launch_slot == w[`CEU_SLOT_W-1:0])) ||
          (free_valid && (free_slot == w[`CEU_SLOT_W-1:0]));
      written[w] = fetch_valid && (fetch_slot == w[`CEU_SLOT_W-1:0]) && !flush[w];
      ctrl_head[w] = head_info[INFO_W*w+:`CEU_PORT_W] == `CEU_PORT_CTRL;
      faulting[w] = head_info[INFO_W*w+`CEU_INFO_ILLEGAL] ||
          head_info[INFO_W*w+`CEU_INFO_FETCH_ERR];
      claims[w] = head_info[INFO_W*w+`CEU_INFO_DST_WR] || head_info[INFO_W*w+`CEU_INFO_PRED_WR];
    end
  end

  generate
    for (genvar w = 0; w < WARPS; w++) begin : g_warp
      a_count_range :
      assert property (@(posedge clk) disable iff (in_reset) ibuf_count[2*w+:2] != 2'd3);

      a_head_valid :
      assert property (@(posedge clk) disable iff (in_reset)
          head_valid[w] == (ibuf_count[2*w+:2] != 2'd0));

      a_pop_head :
      assert property (@(posedge clk) disable iff (in_reset) pop[w] |-> head_valid[w]);

      // The head holds still until popped
      property p_head_stable;
        @(posedge clk) disable iff (in_reset)
        rst_n && head_valid[w] && !pop[w] && !flush[w] |=> head_valid[w] &&
            $stable(
            head_instr[INSTR_W*w+:INSTR_W]
        ) && $stable(
            head_pc[PC_W*w+:PC_W]
        ) && $stable(
            head_info[INFO_W*w+:INFO_W]
        ) && $stable(
            head_seq[SEQ_W*w+:SEQ_W]
        );
      endproperty
      a_head_stable :
      assert property (p_head_stable);

      // Nothing is buffered behind a control-port instruction
      a_ctrl_last :
      assert property (@(posedge clk) disable iff (in_reset)
          head_valid[w] && ctrl_head[w] |->
          (ibuf_count[2*w+:2] == 2'd1));

      a_ctrl_drained :
      assert property (@(posedge clk) disable iff (in_reset)
          head_valid[w] && ctrl_head[w] && pop[w] && !written[w]
          |=> !head_valid[w]);

      // Faulting instructions go to the control port and claim nothing
      a_fault_port :
      assert property (@(posedge clk) disable iff (in_reset)
          head_valid[w] && faulting[w] |-> ctrl_head[w] && !claims[w]);

      a_fetch_err_head :
      assert property (@(posedge clk) disable iff (in_reset)
          written[w] && fetch_error && (ibuf_count[2*w+:2] == 2'd0) |=>
          head_valid[w] && head_info[INFO_W*w+`CEU_INFO_FETCH_ERR] &&
          (ibuf_count[2*w+:2] == 2'd1));

      // Sequence numbers restart at launch and step once per pop
      a_seq_launch :
      assert property (@(posedge clk) disable iff (in_reset)
          flush[w] |=> (head_seq[SEQ_W*w+:SEQ_W] == '0) && !head_valid[w]);

      a_seq_step :
      assert property (@(posedge clk) disable iff (in_reset)
          rst_n && pop[w] && !flush[w] |=>
          (head_seq[SEQ_W*w+:SEQ_W] == $past(
          head_seq[SEQ_W*w+:SEQ_W]
      ) + 1'b1));

      // Memory and message instructions go to the load-store port, quads aligned to four
      logic [INSTR_W-1:0] instr;
      logic [ INFO_W-1:0] info;
      logic [        7:0] dst;
      logic [        7:0] src0;
      assign instr = head_instr[INSTR_W*w+:INSTR_W];
      assign info  = head_info[INFO_W*w+:INFO_W];
      assign dst   = instr[`CEU_I_DST];
      assign src0  = instr[`CEU_I_SRC0];

      a_lsu_port :
      assert property (@(posedge clk) disable iff (in_reset)
          head_valid[w] && !faulting[w] |->
          ((info[`CEU_INFO_PORT] == `CEU_PORT_LSU) == (info[`CEU_INFO_MEM] || info[`CEU_INFO_MSG])));

      a_quad_msg :
      assert property (@(posedge clk) disable iff (in_reset)
          head_valid[w] && info[`CEU_INFO_QUAD] |-> info[`CEU_INFO_MSG] && !info[`CEU_INFO_MEM]);

      a_quad_aligned :
      assert property (@(posedge clk) disable iff (in_reset)
          head_valid[w] && info[`CEU_INFO_QUAD] |->
          (info[`CEU_INFO_DST_WR] ? (dst[1:0] == 2'b00) : (src0[1:0] == 2'b00)));

      c_two_deep :
      cover property (@(posedge clk) disable iff (in_reset) ibuf_count[2*w+:2] == 2'd2);
    end
  endgenerate

endmodule

bind ceu_decode ceu_decode_chk u_decode_chk (
    .clk         (clk),
    .rst_n       (rst_n_reg),
    .fetch_valid (fetch_valid),
    .fetch_slot  (fetch_slot),
    .fetch_second(fetch_second),
    .fetch_error (fetch_error),
    .launch_valid(launch_valid),
    .launch_slot (launch_slot),
    .free_valid  (free_valid),
    .free_slot   (free_slot),
    .ibuf_count  (ibuf_count),
    .head_valid  (head_valid),
    .head_instr  (head_instr),
    .head_pc     (head_pc),
    .head_info   (head_info),
    .head_seq    (head_seq),
    .pop         (pop)
);
