// Data AXI master checker

`include "ceu_defs.vh"

module ceu_lsu_axi_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         rd_cmd_valid,
    input logic                         rd_cmd_ready,
    input logic [   `CEU_AXI_TAG_W-1:0] rd_cmd_tag,
    input logic [  `CEU_AXI_ADDR_W-1:0] rd_cmd_addr,
    input logic                         rd_cmd_pair,
    input logic                         rd_cmd_excl,
    input logic [       `CEU_CTX_W-1:0] rd_cmd_ctx,
    input logic                         rd_rsp_valid,
    input logic                         rd_rsp_ready,
    input logic [   `CEU_AXI_TAG_W-1:0] rd_rsp_tag,
    input logic                         rd_rsp_half,
    input logic [                  1:0] rd_rsp_resp,
    input logic                         wr_cmd_valid,
    input logic                         wr_cmd_ready,
    input logic [   `CEU_AXI_TAG_W-1:0] wr_cmd_tag,
    input logic [  `CEU_AXI_ADDR_W-1:0] wr_cmd_addr,
    input logic [      `CEU_LINE_W-1:0] wr_cmd_data,
    input logic [  `CEU_LINE_BYTES-1:0] wr_cmd_strb,
    input logic                         wr_cmd_excl,
    input logic [       `CEU_CTX_W-1:0] wr_cmd_ctx,
    input logic                         wr_rsp_valid,
    input logic [                  1:0] wr_rsp_resp,
    input logic [    `CEU_CONTEXTS-1:0] ctx_busy,
    input logic                         cs_rd_cmd_valid,
    input logic                         cs_rd_cmd_ready,
    input logic [   `CEU_AXI_TAG_W-1:0] cs_rd_cmd_tag,
    input logic [  `CEU_AXI_ADDR_W-1:0] cs_rd_cmd_addr,
    input logic                         cs_rd_cmd_pair,
    input logic [       `CEU_CTX_W-1:0] cs_rd_cmd_ctx,
    input logic                         cs_rd_rsp_valid,
    input logic [   `CEU_AXI_TAG_W-1:0] cs_rd_rsp_tag,
    input logic                         cs_rd_rsp_half,
    input logic [                  1:0] cs_rd_rsp_resp,
    input logic                         cs_wr_cmd_valid,
    input logic                         cs_wr_cmd_ready,
    input logic [   `CEU_AXI_TAG_W-1:0] cs_wr_cmd_tag,
    input logic [  `CEU_AXI_ADDR_W-1:0] cs_wr_cmd_addr,
    input logic [      `CEU_LINE_W-1:0] cs_wr_cmd_data,
    input logic [       `CEU_CTX_W-1:0] cs_wr_cmd_ctx,
    input logic                         cs_wr_rsp_valid,
    input logic [   `CEU_AXI_TAG_W-1:0] cs_wr_rsp_tag,
    input logic [                  1:0] cs_wr_rsp_resp,
    input logic [   `CEU_AXI_TAG_W-1:0] wr_rsp_tag,
    input logic                         m_axi_mem_awvalid,
    input logic                         m_axi_mem_awready,
    input logic [    `CEU_MEM_ID_W-1:0] m_axi_mem_awid,
    input logic [  `CEU_AXI_ADDR_W-1:0] m_axi_mem_awaddr,
    input logic [                  7:0] m_axi_mem_awlen,
    input logic [                  2:0] m_axi_mem_awsize,
    input logic                         m_axi_mem_awlock,
    input logic [  `CEU_AXI_USER_W-1:0] m_axi_mem_awuser,
    input logic                         m_axi_mem_wvalid,
    input logic                         m_axi_mem_wready,
    input logic [  `CEU_MEM_DATA_W-1:0] m_axi_mem_wdata,
    input logic [`CEU_MEM_DATA_W/8-1:0] m_axi_mem_wstrb,
    input logic                         m_axi_mem_wlast,
    input logic                         m_axi_mem_bvalid,
    input logic                         m_axi_mem_bready,
    input logic [    `CEU_MEM_ID_W-1:0] m_axi_mem_bid,
    input logic [                  1:0] m_axi_mem_bresp,
    input logic                         m_axi_mem_arvalid,
    input logic                         m_axi_mem_arready,
    input logic [    `CEU_MEM_ID_W-1:0] m_axi_mem_arid,
    input logic [  `CEU_AXI_ADDR_W-1:0] m_axi_mem_araddr,
    input logic [                  7:0] m_axi_mem_arlen,
    input logic [                  2:0] m_axi_mem_arsize,
    input logic                         m_axi_mem_arlock,
    input logic [  `CEU_AXI_USER_W-1:0] m_axi_mem_aruser,
    input logic                         m_axi_mem_rvalid,
    input logic                         m_axi_mem_rready,
    input logic [    `CEU_MEM_ID_W-1:0] m_axi_mem_rid,
    input logic [  `CEU_MEM_DATA_W-1:0] m_axi_mem_rdata,
    input logic [                  1:0] m_axi_mem_rresp,
    input logic                         m_axi_mem_rlast,
    // Tag queue flags of the unit
    input logic [                 15:0] rd_full,
    input logic [                 15:0] wr_full,
    input logic [    `CEU_MEM_ID_W-1:0] rd_id,
    input logic [    `CEU_MEM_ID_W-1:0] wr_id,
    input logic                         rd_issue,
    input logic                         rd_front_excl,
    input logic [   `CEU_AXI_TAG_W-1:0] rd_front_tag,
    input logic [       `CEU_CTX_W-1:0] rd_front_ctx,
    input logic                         wr_issue,
    input logic                         wr_front_excl,
    input logic [   `CEU_AXI_TAG_W-1:0] wr_front_tag,
    input logic [       `CEU_CTX_W-1:0] wr_front_ctx,
    // Issues of each source
    input logic                         rd_l1_issue,
    input logic                         rd_cs_issue,
    input logic [   `CEU_AXI_TAG_W-1:0] cs_rd_front_tag,
    input logic [       `CEU_CTX_W-1:0] cs_rd_front_ctx,
    input logic                         wr_l1_issue,
    input logic                         wr_cs_issue,
    input logic [   `CEU_AXI_TAG_W-1:0] cs_wr_front_tag,
    input logic [       `CEU_CTX_W-1:0] cs_wr_front_ctx
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int IDS = 16;
  localparam int CTXS = `CEU_CONTEXTS;
  localparam int PLAIN_IDS = 12;

  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic r_fire;
  logic b_fire;
  logic rd_accept;
  logic wr_accept;
  int unsigned r_open[IDS];
  int unsigned b_open[IDS];
  int unsigned r_beats[IDS];
  logic [7:0] r_len[IDS][$];
  logic [1:0] r_ctx[IDS][$];
  logic [1:0] b_ctx[IDS][$];
  bit r_src[IDS][$];
  bit b_src[IDS][$];
  logic [7:0] head_len[IDS];
  logic [CTXS-1:0] axi_ctx_open;
  int w_owed;
  int w_len_q[$];
  int aw_len_q[$];
  int l1_len_q[$];
  int w_beat;
  logic wr_single;
  int w_head_len;
  int aw_head_len;

  assign ar_fire = m_axi_mem_arvalid && m_axi_mem_arready;
  assign aw_fire = m_axi_mem_awvalid && m_axi_mem_awready;
  assign w_fire = m_axi_mem_wvalid && m_axi_mem_wready;
  assign r_fire = m_axi_mem_rvalid && m_axi_mem_rready;
  assign b_fire = m_axi_mem_bvalid && m_axi_mem_bready;
  assign rd_accept = rd_cmd_valid && rd_cmd_ready;
  assign wr_accept = wr_cmd_valid && wr_cmd_ready;

  // Issued commands in address channel order, with their source, tag and
  // context, up to the address handshake
  typedef struct {
    bit src;
    logic [`CEU_AXI_TAG_W-1:0] tag;
    logic [`CEU_CTX_W-1:0] ctx;
  } issued_t;

  issued_t ar_issued_q[$];
  issued_t aw_issued_q[$];
  issued_t r_cmd[IDS][$];
  issued_t b_cmd[IDS][$];
  bit w_src_q[$];
  bit ar_src_head;
  bit aw_src_head;
  bit w_src_head;

  always_comb begin
    ar_src_head = (ar_issued_q.size() != 0) ? ar_issued_q[0].src : 1'b0;
    aw_src_head = (aw_issued_q.size() != 0) ? aw_issued_q[0].src : 1'b0;
    w_src_head  = (w_src_q.size() != 0) ? w_src_q[0] : 1'b0;
  end

  // Track bursts per ID, in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        r_open[id]  <= 0;
        b_open[id]  <= 0;
        r_beats[id] <= 0;
        r_len[id].delete();
        r_ctx[id].delete();
        b_ctx[id].delete();
        r_src[id].delete();
        b_src[id].delete();
      end
    end else begin
      if (ar_fire) begin
        r_len[m_axi_mem_arid].push_back(m_axi_mem_arlen);
        r_ctx[m_axi_mem_arid].push_back(m_axi_mem_aruser);
        r_src[m_axi_mem_arid].push_back(ar_src_head);
      end
      if (aw_fire) begin
        b_ctx[m_axi_mem_awid].push_back(m_axi_mem_awuser);
        b_src[m_axi_mem_awid].push_back(aw_src_head);
      end
      if (r_fire && r_open[m_axi_mem_rid] != 0) begin
        r_beats[m_axi_mem_rid] <= m_axi_mem_rlast ? 0 : r_beats[m_axi_mem_rid] + 1;
        if (m_axi_mem_rlast) begin
          void'(r_len[m_axi_mem_rid].pop_front());
          void'(r_ctx[m_axi_mem_rid].pop_front());
          void'(r_src[m_axi_mem_rid].pop_front());
        end
      end
      if (b_fire && b_open[m_axi_mem_bid] != 0) begin
        void'(b_ctx[m_axi_mem_bid].pop_front());
        void'(b_src[m_axi_mem_bid].pop_front());
      end
      for (int id = 0; id < IDS; id++) begin
        r_open[id] <= r_open[id] + ((ar_fire && m_axi_mem_arid == id) ? 1 : 0) -
            ((r_fire && m_axi_mem_rlast && m_axi_mem_rid == id && r_open[id] != 0) ? 1 : 0);
        b_open[id] <= b_open[id] + ((aw_fire && m_axi_mem_awid == id) ? 1 : 0) -
            ((b_fire && m_axi_mem_bid == id && b_open[id] != 0) ? 1 : 0);
      end
    end
  end

  always_comb begin
    axi_ctx_open = '0;
    for (int id = 0; id < IDS; id++) begin
      head_len[id] = (r_len[id].size() != 0) ? r_len[id][0] : 8'd0;
      for (int n = 0; n < r_ctx[id].size(); n++) if (!r_src[id][n]) axi_ctx_open[r_ctx[id][n]] = 1'b1;
      for (int n = 0; n < b_ctx[id].size(); n++) if (!b_src[id][n]) axi_ctx_open[b_ctx[id][n]] = 1'b1;
    end
  end

  // Issue commands in the order they were taken, with at most one held. The
  // check starts at the first reset, because a random start state may hold a
  // command that was never taken.
  logic [`CEU_AXI_TAG_W-1:0] rd_taken_q[$];
  logic [`CEU_AXI_TAG_W-1:0] wr_taken_q[$];
  logic [`CEU_AXI_TAG_W-1:0] cs_rd_taken_q[$];
  logic [`CEU_AXI_TAG_W-1:0] cs_wr_taken_q[$];
  bit reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_taken_q.delete();
      wr_taken_q.delete();
      cs_rd_taken_q.delete();
      cs_wr_taken_q.delete();
      reset_seen <= 1'b1;
    end else if (reset_seen) begin
      if (rd_accept) rd_taken_q.push_back(rd_cmd_tag);
      if (wr_accept) wr_taken_q.push_back(wr_cmd_tag);
      if (cs_rd_cmd_valid && cs_rd_cmd_ready) cs_rd_taken_q.push_back(cs_rd_cmd_tag);
      if (cs_wr_cmd_valid && cs_wr_cmd_ready) cs_wr_taken_q.push_back(cs_wr_cmd_tag);
      if (rd_cs_issue) begin
        a_cs_rd_issue_order :
        assert (cs_rd_taken_q.size() != 0 && cs_rd_taken_q[0] == cs_rd_front_tag)
        else $error("engine read issued out of the order it was taken");
        if (cs_rd_taken_q.size() != 0) void'(cs_rd_taken_q.pop_front());
      end
      if (wr_cs_issue) begin
        a_cs_wr_issue_order :
        assert (cs_wr_taken_q.size() != 0 && cs_wr_taken_q[0] == cs_wr_front_tag)
        else $error("engine write issued out of the order it was taken");
        if (cs_wr_taken_q.size() != 0) void'(cs_wr_taken_q.pop_front());
      end
      a_cs_rd_held_one :
      assert (cs_rd_taken_q.size() <= 1)
      else $error("more than one engine read held");
      a_cs_wr_held_one :
      assert (cs_wr_taken_q.size() <= 1)
      else $error("more than one engine write held");
      if (rd_l1_issue) begin
        a_rd_issue_order :
        assert (rd_taken_q.size() != 0 && rd_taken_q[0] == rd_front_tag)
        else $error("read command issued out of the order it was taken");
        if (rd_taken_q.size() != 0) void'(rd_taken_q.pop_front());
      end
      if (wr_l1_issue) begin
        a_wr_issue_order :
        assert (wr_taken_q.size() != 0 && wr_taken_q[0] == wr_front_tag)
        else $error("write command issued out of the order it was taken");
        if (wr_taken_q.size() != 0) void'(wr_taken_q.pop_front());
      end
      a_rd_held_one :
      assert (rd_taken_q.size() <= 1)
      else $error("more than one read command held");
      a_wr_held_one :
      assert (wr_taken_q.size() <= 1)
      else $error("more than one write command held");
    end
  end

  // ---------------------------------------------------------------------
  // Sources: every command is answered once, on the port of its source
  // ---------------------------------------------------------------------

  // Lines owed to each port: the L1's in completion order, the engine's in
  // the cycle after the beat that completes them
  typedef struct {
    logic [`CEU_AXI_TAG_W-1:0] tag;
    bit half;
  } line_t;

  line_t l1_line_q[$];
  bit cs_line_due;
  line_t cs_line;
  issued_t wr_due[2];
  bit wr_due_valid[2];
  int unsigned l1_lines_waiting;
  bit l1_half_any;

  always_comb begin
    l1_half_any = 1'b0;
    for (int id = 0; id < IDS; id++) begin
      if (r_cmd[id].size() != 0 && !r_cmd[id][0].src && r_beats[id][0]) l1_half_any = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_issued_q.delete();
      aw_issued_q.delete();
      w_src_q.delete();
      l1_line_q.delete();
      for (int id = 0; id < IDS; id++) begin
        r_cmd[id].delete();
        b_cmd[id].delete();
      end
      cs_line_due <= 1'b0;
      wr_due_valid[0] <= 1'b0;
      wr_due_valid[1] <= 1'b0;
    end else begin
      if (rd_issue) begin
        ar_issued_q.push_back('{src: rd_cs_issue, tag: rd_cs_issue ? cs_rd_front_tag : rd_front_tag,
                                ctx: rd_cs_issue ? cs_rd_front_ctx : rd_front_ctx});
      end
      if (wr_issue) begin
        aw_issued_q.push_back('{src: wr_cs_issue, tag: wr_cs_issue ? cs_wr_front_tag : wr_front_tag,
                                ctx: wr_cs_issue ? cs_wr_front_ctx : wr_front_ctx});
        w_src_q.push_back(wr_cs_issue);
      end
      if (ar_fire && ar_issued_q.size() != 0) begin
        a_aruser_ctx :
        assert (m_axi_mem_aruser == ar_issued_q[0].ctx)
        else $error("aruser %0d is not the context of the command", m_axi_mem_aruser);
        a_ar_cs_plain :
        assert (!ar_issued_q[0].src || (m_axi_mem_arid < PLAIN_IDS && !m_axi_mem_arlock))
        else $error("engine read on ID %0d", m_axi_mem_arid);
        r_cmd[m_axi_mem_arid].push_back(ar_issued_q.pop_front());
      end
      if (aw_fire && aw_issued_q.size() != 0) begin
        a_awuser_ctx :
        assert (m_axi_mem_awuser == aw_issued_q[0].ctx)
        else $error("awuser %0d is not the context of the command", m_axi_mem_awuser);
        a_aw_cs_plain :
        assert (!aw_issued_q[0].src ||
                (m_axi_mem_awid < PLAIN_IDS && !m_axi_mem_awlock && m_axi_mem_awlen == 8'd1))
        else $error("engine write on ID %0d length %0d", m_axi_mem_awid, m_axi_mem_awlen);
        b_cmd[m_axi_mem_awid].push_back(aw_issued_q.pop_front());
      end
      if (w_fire && w_src_q.size() != 0) begin
        a_w_cs_strobes :
        assert (!w_src_head || m_axi_mem_wstrb == '1)
        else $error("engine write beat without every strobe");
        if (m_axi_mem_wlast) void'(w_src_q.pop_front());
      end

      // Lines of read data
      cs_line_due <= 1'b0;
      if (r_fire && r_open[m_axi_mem_rid] != 0 && r_cmd[m_axi_mem_rid].size() != 0 &&
          r_beats[m_axi_mem_rid][0]) begin
        automatic issued_t cmd = r_cmd[m_axi_mem_rid][0];
        automatic line_t line = '{tag: cmd.tag, half: r_beats[m_axi_mem_rid][1]};
        if (cmd.src) begin
          cs_line_due <= 1'b1;
          cs_line <= line;
        end else begin
          l1_line_q.push_back(line);
        end
      end
      if (r_fire && m_axi_mem_rlast && r_open[m_axi_mem_rid] != 0 &&
          r_cmd[m_axi_mem_rid].size() != 0) begin
        void'(r_cmd[m_axi_mem_rid].pop_front());
      end
      if (!in_reset) begin
        a_cs_rd_rsp_due :
        assert (cs_rd_rsp_valid == cs_line_due)
        else $error("engine read line %0s", cs_line_due ? "not passed on" : "with no line owed");
      end
      if (cs_rd_rsp_valid && cs_line_due) begin
        a_cs_rd_rsp_line :
        assert (cs_rd_rsp_tag == cs_line.tag && cs_rd_rsp_half == cs_line.half)
        else $error("engine read line tag %0d half %0d, owed tag %0d half %0d", cs_rd_rsp_tag,
                    cs_rd_rsp_half, cs_line.tag, cs_line.half);
      end
      if (rd_rsp_valid && rd_rsp_ready) begin
        a_l1_rd_rsp_owed :
        assert (l1_line_q.size() != 0 && l1_line_q[0].tag == rd_rsp_tag &&
                l1_line_q[0].half == rd_rsp_half)
        else $error("L1 read line tag %0d half %0d is not the next L1 line owed", rd_rsp_tag,
                    rd_rsp_half);
        if (l1_line_q.size() != 0) void'(l1_line_q.pop_front());
      end

      // Write responses, two cycles after their B transfer
      wr_due_valid[0] <= 1'b0;
      if (b_fire && b_open[m_axi_mem_bid] != 0 && b_cmd[m_axi_mem_bid].size() != 0) begin
        wr_due_valid[0] <= 1'b1;
        wr_due[0] <= b_cmd[m_axi_mem_bid].pop_front();
      end
      wr_due_valid[1] <= wr_due_valid[0];
      wr_due[1] <= wr_due[0];
      if (wr_due_valid[1]) begin
        a_wr_rsp_port :
        assert (wr_due[1].src ? (cs_wr_rsp_valid && !wr_rsp_valid && cs_wr_rsp_tag == wr_due[1].tag) :
                (wr_rsp_valid && !cs_wr_rsp_valid && wr_rsp_tag == wr_due[1].tag))
        else $error("write response of %0s tag %0d not on its own port",
                    wr_due[1].src ? "engine" : "L1", wr_due[1].tag);
      end
    end
  end

  // The R channel stops only for an L1 line: two L1 lines wait, and an L1
  // line has had its first beat and not its second
  always_comb begin
    l1_lines_waiting = l1_line_q.size();
  end

  a_rready_for_l1_only :
  assert property (@(posedge clk) disable iff (in_reset)
      !m_axi_mem_rready |-> l1_lines_waiting >= 2 && l1_half_any);

  c_cs_line_past_l1 :
  cover property (@(posedge clk) disable iff (in_reset)
      cs_rd_rsp_valid && rd_rsp_valid && !rd_rsp_ready && l1_lines_waiting >= 2);
  c_both_read_issue :
  cover property (@(posedge clk) disable iff (in_reset)
      rd_l1_issue ##1 rd_cs_issue ##1 rd_l1_issue);
  c_both_write_issue :
  cover property (@(posedge clk) disable iff (in_reset)
      wr_l1_issue ##[1:2] wr_cs_issue ##[1:2] wr_l1_issue);

  // Count W beats owed to accepted AW bursts, which may also run ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_owed <= 0;
    end else begin
      w_owed <= w_owed + (aw_fire ? int'(m_axi_mem_awlen) + 1 : 0) - (w_fire ? 1 : 0);
    end
  end

  // Beats of each write command, one when the strobes of a plain write touch
  // one half only
  assign wr_single = !wr_cmd_excl &&
      ((wr_cmd_strb[63:32] == 32'd0) || (wr_cmd_strb[31:0] == 32'd0));
  always_comb begin
    w_head_len  = (w_len_q.size() != 0) ? w_len_q[0] : 0;
    aw_head_len = (aw_len_q.size() != 0) ? aw_len_q[0] : 0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_len_q.delete();
      aw_len_q.delete();
      l1_len_q.delete();
      w_beat <= 0;
    end else begin
      // Lengths are known at the take and join the channel order at the
      // issue, where the two sources meet
      if (wr_accept) l1_len_q.push_back(wr_single ? 1 : 2);
      if (wr_l1_issue && l1_len_q.size() != 0) begin
        w_len_q.push_back(l1_len_q[0]);
        aw_len_q.push_back(l1_len_q[0]);
        void'(l1_len_q.pop_front());
      end
      if (wr_cs_issue) begin
        w_len_q.push_back(2);
        aw_len_q.push_back(2);
      end
      if (w_fire) begin
        w_beat <= m_axi_mem_wlast ? 0 : w_beat + 1;
        if (m_axi_mem_wlast && w_len_q.size() != 0) void'(w_len_q.pop_front());
      end
      if (aw_fire && aw_len_q.size() != 0) void'(aw_len_q.pop_front());
    end
  end

  // Nothing is taken in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_mem_rready && !m_axi_mem_bready);

  // The fabric is reset with the block, so no response follows a reset edge
  a_fabric_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axi_mem_rvalid && !m_axi_mem_bvalid);

  // Master channels hold while waiting. A hold starts only in a cycle out of
  // reset, because after a reset of one cycle the attempt begun in the reset
  // cycle is not disabled and would see the reset values.
  a_ar_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && m_axi_mem_arvalid && !m_axi_mem_arready |=> m_axi_mem_arvalid && $stable(
      m_axi_mem_arid
  ) && $stable(
      m_axi_mem_araddr
  ) && $stable(
      m_axi_mem_arlen
  ) && $stable(
      m_axi_mem_arlock
  ) && $stable(
      m_axi_mem_aruser
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && m_axi_mem_awvalid && !m_axi_mem_awready |=> m_axi_mem_awvalid && $stable(
      m_axi_mem_awid
  ) && $stable(
      m_axi_mem_awaddr
  ) && $stable(
      m_axi_mem_awlen
  ) && $stable(
      m_axi_mem_awlock
  ) && $stable(
      m_axi_mem_awuser
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && m_axi_mem_wvalid && !m_axi_mem_wready |=> m_axi_mem_wvalid && $stable(
      m_axi_mem_wdata
  ) && $stable(
      m_axi_mem_wstrb
  ) && $stable(
      m_axi_mem_wlast
  ));
  a_rd_rsp_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && rd_rsp_valid && !rd_rsp_ready |=> rd_rsp_valid && $stable(
      rd_rsp_tag
  ) && $stable(
      rd_rsp_half
  ) && $stable(
      rd_rsp_resp
  ));

  // Slave and command channels hold while waiting, as the other side must
  a_r_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && m_axi_mem_rvalid && !m_axi_mem_rready |=> m_axi_mem_rvalid && $stable(
      m_axi_mem_rid
  ) && $stable(
      m_axi_mem_rdata
  ) && $stable(
      m_axi_mem_rresp
  ) && $stable(
      m_axi_mem_rlast
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && m_axi_mem_bvalid && !m_axi_mem_bready |=> m_axi_mem_bvalid && $stable(
      m_axi_mem_bid
  ) && $stable(
      m_axi_mem_bresp
  ));
  a_rd_cmd_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && rd_cmd_valid && !rd_cmd_ready |=> rd_cmd_valid && $stable(
      rd_cmd_tag
  ) && $stable(
      rd_cmd_addr
  ) && $stable(
      rd_cmd_pair
  ) && $stable(
      rd_cmd_excl
  ) && $stable(
      rd_cmd_ctx
  ));
  a_wr_cmd_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && wr_cmd_valid && !wr_cmd_ready |=> wr_cmd_valid && $stable(
      wr_cmd_tag
  ) && $stable(
      wr_cmd_addr
  ) && $stable(
      wr_cmd_data
  ) && $stable(
      wr_cmd_strb
  ) && $stable(
      wr_cmd_excl
  ) && $stable(
      wr_cmd_ctx
  ));

  // Burst shapes and IDs
  a_ar_shape :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_mem_arvalid |-> (m_axi_mem_arlen == 8'd1 && m_axi_mem_araddr[5:0] == 6'd0) ||
      (m_axi_mem_arlen == 8'd3 && m_axi_mem_araddr[6:0] == 7'd0));
  a_aw_shape :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_mem_awvalid |-> (m_axi_mem_awlen == 8'd1 && m_axi_mem_awaddr[5:0] == 6'd0) ||
      (m_axi_mem_awlen == 8'd0 && m_axi_mem_awaddr[4:0] == 5'd0));
  a_ar_id :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_mem_arvalid |-> (m_axi_mem_arlock == (m_axi_mem_arid >= PLAIN_IDS)));
  a_aw_id :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_mem_awvalid |-> (m_axi_mem_awlock == (m_axi_mem_awid >= PLAIN_IDS)));
  a_rd_excl_id :
  assert property (@(posedge clk) disable iff (in_reset)
      rd_l1_issue && rd_front_excl |-> rd_id == {2'b11, rd_front_tag[1:0]});
  a_wr_excl_id :
  assert property (@(posedge clk) disable iff (in_reset)
      wr_l1_issue && wr_front_excl |-> wr_id == {2'b11, wr_front_tag[1:0]});

  // Record the last exclusive read of each ID
  logic excl_rd_known[IDS];
  logic [`CEU_AXI_ADDR_W-1:0] excl_rd_addr[IDS];
  logic [2:0] excl_rd_size[IDS];
  logic [7:0] excl_rd_len[IDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) excl_rd_known[id] <= 1'b0;
    end else if (ar_fire && m_axi_mem_arlock) begin
      excl_rd_known[m_axi_mem_arid] <= 1'b1;
      excl_rd_addr[m_axi_mem_arid]  <= m_axi_mem_araddr;
      excl_rd_size[m_axi_mem_arid]  <= m_axi_mem_arsize;
      excl_rd_len[m_axi_mem_arid]   <= m_axi_mem_arlen;
    end
  end

  // An exclusive write must repeat the address, size and length of the last
  // exclusive read of its ID, or the slave's monitor fails it (AMBA AXI4,
  // section A7.2.4)
  a_excl_write_matches_read :
  assert property (@(posedge clk) disable iff (in_reset)
      aw_fire && m_axi_mem_awlock |-> excl_rd_known[m_axi_mem_awid] &&
      m_axi_mem_awaddr == excl_rd_addr[m_axi_mem_awid] &&
      m_axi_mem_awsize == excl_rd_size[m_axi_mem_awid] &&
      m_axi_mem_awlen == excl_rd_len[m_axi_mem_awid])
  else
    $error("exclusive write on ID %0d at %08h size %0d len %0d does not match its read",
           $sampled(m_axi_mem_awid), $sampled(m_axi_mem_awaddr), $sampled(m_axi_mem_awsize),
           $sampled(m_axi_mem_awlen));

  // Tag queues: a command is taken only into a queue with room
  a_rd_queue_room :
  assert property (@(posedge clk) disable iff (in_reset) rd_issue |-> !rd_full[rd_id]);
  a_wr_queue_room :
  assert property (@(posedge clk) disable iff (in_reset) wr_issue |-> !wr_full[wr_id]);

  // Responses only for IDs with a burst outstanding, rlast on the last beat
  a_r_open :
  assert property (@(posedge clk) disable iff (in_reset) r_fire |-> r_open[m_axi_mem_rid] != 0);
  a_b_open :
  assert property (@(posedge clk) disable iff (in_reset) b_fire |-> b_open[m_axi_mem_bid] != 0);
  a_r_last :
  assert property (@(posedge clk) disable iff (in_reset)
      r_fire && r_open[m_axi_mem_rid] != 0 |->
      (m_axi_mem_rlast == (r_beats[m_axi_mem_rid] == head_len[m_axi_mem_rid])));
  a_w_last :
  assert property (@(posedge clk) disable iff (in_reset)
      w_fire |-> (w_head_len != 0) && (m_axi_mem_wlast == (w_beat == w_head_len - 1)));
  a_aw_len :
  assert property (@(posedge clk) disable iff (in_reset)
      aw_fire |-> (aw_head_len == int'(m_axi_mem_awlen) + 1));

  // A write response taken for an open burst is passed on two cycles later,
  // through the B channel's register slice, and nothing else is
  a_b_passed :
  assert property (@(posedge clk) disable iff (in_reset)
      b_fire && b_open[m_axi_mem_bid] != 0 |-> ##2 (wr_rsp_valid || cs_wr_rsp_valid) &&
      wr_rsp_resp == $past(
      m_axi_mem_bresp, 2
  ));
  a_wr_rsp_from_b :
  assert property (@(posedge clk) disable iff (in_reset)
      wr_rsp_valid || cs_wr_rsp_valid |-> $past(b_fire, 2));
  a_wr_rsp_one_port :
  assert property (@(posedge clk) disable iff (in_reset) !(wr_rsp_valid && cs_wr_rsp_valid));
  a_cs_wr_rsp_resp :
  assert property (@(posedge clk) disable iff (in_reset)
      cs_wr_rsp_valid |-> cs_wr_rsp_resp == wr_rsp_resp && cs_wr_rsp_tag == wr_rsp_tag);

  // Bursts outstanding per ID stay within the tag queues
  generate
    for (genvar id = 0; id < IDS; id++) begin : g_id
      a_rd_id_bound :
      assert property (@(posedge clk) disable iff (in_reset) r_open[id] <= 16);
      a_wr_id_bound :
      assert property (@(posedge clk) disable iff (in_reset) b_open[id] <= 8);
    end
  endgenerate

  // A context with a transaction on the bus is busy
  generate
    for (genvar c = 0; c < CTXS; c++) begin : g_ctx
      a_ctx_busy :
      assert property (@(posedge clk) disable iff (in_reset) axi_ctx_open[c] |-> ctx_busy[c]);
    end
  endgenerate

  // Cases the tests must reach
  c_interleave :
  cover property (@(posedge clk) disable iff (in_reset)
      r_fire && !m_axi_mem_rlast ##1 r_fire && $changed(
      m_axi_mem_rid
  ));
  c_pair :
  cover property (@(posedge clk) disable iff (in_reset) ar_fire && m_axi_mem_arlen == 8'd3);
  c_single_beat :
  cover property (@(posedge clk) disable iff (in_reset) aw_fire && m_axi_mem_awlen == 8'd0);
  c_w_before_aw :
  cover property (@(posedge clk) disable iff (in_reset) w_fire && w_owed <= 0 && !aw_fire);
  c_excl :
  cover property (@(posedge clk) disable iff (in_reset) ar_fire && m_axi_mem_arlock);
  c_excl_half_strobes :
  cover property (@(posedge clk) disable iff (in_reset)
      wr_accept && wr_cmd_excl && (wr_cmd_strb[63:32] == 32'd0 || wr_cmd_strb[31:0] == 32'd0));

endmodule

bind ceu_lsu_axi ceu_lsu_axi_chk u_lsu_axi_chk (
    .clk              (clk),
    .rst_n            (rst_n_reg),
    .rd_cmd_valid     (rd_cmd_valid),
    .rd_cmd_ready     (rd_cmd_ready),
    .rd_cmd_tag       (rd_cmd_tag),
    .rd_cmd_addr      (rd_cmd_addr),
    .rd_cmd_pair      (rd_cmd_pair),
    .rd_cmd_excl      (rd_cmd_excl),
    .rd_cmd_ctx       (rd_cmd_ctx),
    .rd_rsp_valid     (rd_rsp_valid),
    .rd_rsp_ready     (rd_rsp_ready),
    .rd_rsp_tag       (rd_rsp_tag),
    .rd_rsp_half      (rd_rsp_half),
    .rd_rsp_resp      (rd_rsp_resp),
    .wr_cmd_valid     (wr_cmd_valid),
    .wr_cmd_ready     (wr_cmd_ready),
    .wr_cmd_tag       (wr_cmd_tag),
    .wr_cmd_addr      (wr_cmd_addr),
    .wr_cmd_data      (wr_cmd_data),
    .wr_cmd_strb      (wr_cmd_strb),
    .wr_cmd_excl      (wr_cmd_excl),
    .wr_cmd_ctx       (wr_cmd_ctx),
    .wr_rsp_valid     (wr_rsp_valid),
    .wr_rsp_resp      (wr_rsp_resp),
    .ctx_busy         (ctx_busy),
    .cs_rd_cmd_valid  (cs_rd_cmd_valid),
    .cs_rd_cmd_ready  (cs_rd_cmd_ready),
    .cs_rd_cmd_tag    (cs_rd_cmd_tag),
    .cs_rd_cmd_addr   (cs_rd_cmd_addr),
    .cs_rd_cmd_pair   (cs_rd_cmd_pair),
    .cs_rd_cmd_ctx    (cs_rd_cmd_ctx),
    .cs_rd_rsp_valid  (cs_rd_rsp_valid),
    .cs_rd_rsp_tag    (cs_rd_rsp_tag),
    .cs_rd_rsp_half   (cs_rd_rsp_half),
    .cs_rd_rsp_resp   (cs_rd_rsp_resp),
    .cs_wr_cmd_valid  (cs_wr_cmd_valid),
    .cs_wr_cmd_ready  (cs_wr_cmd_ready),
    .cs_wr_cmd_tag    (cs_wr_cmd_tag),
    .cs_wr_cmd_addr   (cs_wr_cmd_addr),
    .cs_wr_cmd_data   (cs_wr_cmd_data),
    .cs_wr_cmd_ctx    (cs_wr_cmd_ctx),
    .cs_wr_rsp_valid  (cs_wr_rsp_valid),
    .cs_wr_rsp_tag    (cs_wr_rsp_tag),
    .cs_wr_rsp_resp   (cs_wr_rsp_resp),
    .wr_rsp_tag       (wr_rsp_tag),
    .m_axi_mem_awvalid(m_axi_mem_awvalid),
    .m_axi_mem_awready(m_axi_mem_awready),
    .m_axi_mem_awid   (m_axi_mem_awid),
    .m_axi_mem_awaddr (m_axi_mem_awaddr),
    .m_axi_mem_awlen  (m_axi_mem_awlen),
    .m_axi_mem_awsize (m_axi_mem_awsize),
    .m_axi_mem_awlock (m_axi_mem_awlock),
    .m_axi_mem_awuser (m_axi_mem_awuser),
    .m_axi_mem_wvalid (m_axi_mem_wvalid),
    .m_axi_mem_wready (m_axi_mem_wready),
    .m_axi_mem_wdata  (m_axi_mem_wdata),
    .m_axi_mem_wstrb  (m_axi_mem_wstrb),
    .m_axi_mem_wlast  (m_axi_mem_wlast),
    .m_axi_mem_bvalid (m_axi_mem_bvalid),
    .m_axi_mem_bready (m_axi_mem_bready),
    .m_axi_mem_bid    (m_axi_mem_bid),
    .m_axi_mem_bresp  (m_axi_mem_bresp),
    .m_axi_mem_arvalid(m_axi_mem_arvalid),
    .m_axi_mem_arready(m_axi_mem_arready),
    .m_axi_mem_arid   (m_axi_mem_arid),
    .m_axi_mem_araddr (m_axi_mem_araddr),
    .m_axi_mem_arlen  (m_axi_mem_arlen),
    .m_axi_mem_arsize (m_axi_mem_arsize),
    .m_axi_mem_arlock (m_axi_mem_arlock),
    .m_axi_mem_aruser (m_axi_mem_aruser),
    .m_axi_mem_rvalid (m_axi_mem_rvalid),
    .m_axi_mem_rready (m_axi_mem_rready),
    .m_axi_mem_rid    (m_axi_mem_rid),
    .m_axi_mem_rdata  (m_axi_mem_rdata),
    .m_axi_mem_rresp  (m_axi_mem_rresp),
    .m_axi_mem_rlast  (m_axi_mem_rlast),
    .rd_full          (rd_full),
    .wr_full          (wr_full),
    .rd_id            (rd_id),
    .wr_id            (wr_id),
    .rd_issue         (rd_issue),
    .rd_front_excl    (rd_front_excl),
    .rd_front_tag     (rd_front_tag),
    .rd_front_ctx     (rd_front_ctx),
    .wr_issue         (wr_issue),
    .wr_front_excl    (wr_front_excl),
    .wr_front_tag     (wr_front_tag),
    .wr_front_ctx     (wr_front_ctx),
    .rd_l1_issue      (rd_l1_issue),
    .rd_cs_issue      (rd_cs_issue),
    .cs_rd_front_tag  (cs_rd_front_tag),
    .cs_rd_front_ctx  (cs_rd_front_ctx),
    .wr_l1_issue      (wr_l1_issue),
    .wr_cs_issue      (wr_cs_issue),
    .cs_wr_front_tag  (cs_wr_front_tag),
    .cs_wr_front_ctx  (cs_wr_front_ctx)
);
