// Data AXI master

`include "ceu_defs.vh"

module ceu_lsu_axi (
    input wire clk,
    input wire rst_n,

    // Read commands and responses
    input  wire                       rd_cmd_valid,
    output wire                       rd_cmd_ready,
    input  wire [ `CEU_AXI_TAG_W-1:0] rd_cmd_tag,
    input  wire [`CEU_AXI_ADDR_W-1:0] rd_cmd_addr,
    input  wire                       rd_cmd_pair,
    input  wire                       rd_cmd_excl,
    input  wire [     `CEU_CTX_W-1:0] rd_cmd_ctx,
    output wire                       rd_rsp_valid,
    input  wire                       rd_rsp_ready,
    output wire [ `CEU_AXI_TAG_W-1:0] rd_rsp_tag,
    output wire                       rd_rsp_half,
    output wire [    `CEU_LINE_W-1:0] rd_rsp_data,
    output wire [                1:0] rd_rsp_resp,

    // Write commands and responses
    input  wire                       wr_cmd_valid,
    output wire                       wr_cmd_ready,
    input  wire [ `CEU_AXI_TAG_W-1:0] wr_cmd_tag,
    input  wire [`CEU_AXI_ADDR_W-1:0] wr_cmd_addr,
    input  wire [    `CEU_LINE_W-1:0] wr_cmd_data,
    input  wire [`CEU_LINE_BYTES-1:0] wr_cmd_strb,
    input  wire                       wr_cmd_excl,
    input  wire [     `CEU_CTX_W-1:0] wr_cmd_ctx,
    output wire                       wr_rsp_valid,
    output wire [ `CEU_AXI_TAG_W-1:0] wr_rsp_tag,
    output wire [                1:0] wr_rsp_resp,

    output wire [`CEU_CONTEXTS-1:0] ctx_busy,

    // Save engine reads and writes
    input  wire                       cs_rd_cmd_valid,
    output wire                       cs_rd_cmd_ready,
    input  wire [ `CEU_AXI_TAG_W-1:0] cs_rd_cmd_tag,
    input  wire [`CEU_AXI_ADDR_W-1:0] cs_rd_cmd_addr,
    input  wire                       cs_rd_cmd_pair,
    input  wire [     `CEU_CTX_W-1:0] cs_rd_cmd_ctx,
    output wire                       cs_rd_rsp_valid,
    output wire [ `CEU_AXI_TAG_W-1:0] cs_rd_rsp_tag,
    output wire                       cs_rd_rsp_half,
    output wire [    `CEU_LINE_W-1:0] cs_rd_rsp_data,
    output wire [                1:0] cs_rd_rsp_resp,
    input  wire                       cs_wr_cmd_valid,
    output wire                       cs_wr_cmd_ready,
    input  wire [ `CEU_AXI_TAG_W-1:0] cs_wr_cmd_tag,
    input  wire [`CEU_AXI_ADDR_W-1:0] cs_wr_cmd_addr,
    input  wire [    `CEU_LINE_W-1:0] cs_wr_cmd_data,
    input  wire [     `CEU_CTX_W-1:0] cs_wr_cmd_ctx,
    output wire                       cs_wr_rsp_valid,
    output wire [ `CEU_AXI_TAG_W-1:0] cs_wr_rsp_tag,
    output wire [                1:0] cs_wr_rsp_resp,

    // AXI4 data master
    output wire                         m_axi_mem_awvalid,
    input  wire                         m_axi_mem_awready,
    output wire [    `CEU_MEM_ID_W-1:0] m_axi_mem_awid,
    output wire [  `CEU_AXI_ADDR_W-1:0] m_axi_mem_awaddr,
    output wire [                  7:0] m_axi_mem_awlen,
    output wire [                  2:0] m_axi_mem_awsize,
    output wire [                  1:0] m_axi_mem_awburst,
    output wire                         m_axi_mem_awlock,
    output wire [                  3:0] m_axi_mem_awcache,
    output wire [                  2:0] m_axi_mem_awprot,
    output wire [                  3:0] m_axi_mem_awqos,
    output wire [  `CEU_AXI_USER_W-1:0] m_axi_mem_awuser,
    output wire                         m_axi_mem_wvalid,
    input  wire                         m_axi_mem_wready,
    output wire [  `CEU_MEM_DATA_W-1:0] m_axi_mem_wdata,
    output wire [`CEU_MEM_DATA_W/8-1:0] m_axi_mem_wstrb,
    output wire                         m_axi_mem_wlast,
    input  wire                         m_axi_mem_bvalid,
    output wire                         m_axi_mem_bready,
    input  wire [    `CEU_MEM_ID_W-1:0] m_axi_mem_bid,
    input  wire [                  1:0] m_axi_mem_bresp,
    output wire                         m_axi_mem_arvalid,
    input  wire                         m_axi_mem_arready,
    output wire [    `CEU_MEM_ID_W-1:0] m_axi_mem_arid,
    output wire [  `CEU_AXI_ADDR_W-1:0] m_axi_mem_araddr,
    output wire [                  7:0] m_axi_mem_arlen,
    output wire [                  2:0] m_axi_mem_arsize,
    output wire [                  1:0] m_axi_mem_arburst,
    output wire                         m_axi_mem_arlock,
    output wire [                  3:0] m_axi_mem_arcache,
    output wire [                  2:0] m_axi_mem_arprot,
    output wire [                  3:0] m_axi_mem_arqos,
    output wire [  `CEU_AXI_USER_W-1:0] m_axi_mem_aruser,
    input  wire                         m_axi_mem_rvalid,
    output wire                         m_axi_mem_rready,
    input  wire [    `CEU_MEM_ID_W-1:0] m_axi_mem_rid,
    input  wire [  `CEU_MEM_DATA_W-1:0] m_axi_mem_rdata,
    input  wire [                  1:0] m_axi_mem_rresp,
    input  wire                         m_axi_mem_rlast
);

  // Register the block's reset at its edge
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam IDS = 1 << `CEU_MEM_ID_W;
  localparam ID_W = `CEU_MEM_ID_W;
  localparam PLAIN_IDS = 12;
  localparam [ID_W-1:0] LAST_PLAIN = PLAIN_IDS - 1;
  localparam RD_DEPTH = 16;
  localparam RD_PTR_W = 4;
  localparam WR_DEPTH = 8;
  localparam WR_PTR_W = 3;
  localparam TAG_W = `CEU_AXI_TAG_W;
  localparam CTX_W = `CEU_CTX_W;
  localparam CTXS = `CEU_CONTEXTS;
  localparam BEAT_W = `CEU_MEM_DATA_W;
  localparam STRB_W = `CEU_MEM_DATA_W / 8;
  localparam ADDR_W = `CEU_AXI_ADDR_W;
  localparam LINE_W = `CEU_LINE_W;
  localparam LINE_BYTES = `CEU_LINE_BYTES;

  // Tag queue entries carry their source above the context and tag
  localparam QUEUE_W = 1 + CTX_W + TAG_W;
  localparam SRC_L1 = 1'b0;
  localparam SRC_CS = 1'b1;
  localparam RD_COUNT_W = 9;
  localparam WR_COUNT_W = 8;

  // Constant attributes: normal non-cacheable bufferable, unprivileged
  // non-secure data, no priority
  localparam [3:0] AX_CACHE = 4'b0011;
  localparam [2:0] AX_PROT = 3'b010;
  localparam [3:0] AX_QOS = 4'b0000;
  localparam [2:0] AX_SIZE = 3'd5;
  localparam [1:0] AX_BURST_INCR = 2'b01;

  // Pick the first ID from the round-robin pointer whose queue has room
  function [ID_W:0] pick_plain;
    input [PLAIN_IDS-1:0] open;
    input [ID_W-1:0] start;
    integer step;
    reg [ID_W:0] index;
    reg [ID_W:0] found;
    begin
      found = {1'b1, {ID_W{1'b0}}};
      for (step = PLAIN_IDS - 1; step >= 0; step = step - 1) begin
        index = {1'b0, start} + step[ID_W:0];
        if (index >= PLAIN_IDS) begin
          index = index - PLAIN_IDS[ID_W:0];
        end
        if (open[index[ID_W-1:0]]) begin
          found = index;
        end
      end
      pick_plain = found;
    end
  endfunction

  // Rank a response so that errors are worst and EXOKAY best
  function [1:0] rank;
    input [1:0] resp;
    begin
      case (resp)
        `CEU_RESP_EXOKAY: rank = 2'd0;
        `CEU_RESP_OKAY:   rank = 2'd1;
        `CEU_RESP_SLVERR: rank = 2'd2;
        default:          rank = 2'd3;
      endcase
    end
  endfunction

  function [1:0] worst;
    input [1:0] first;
    input [1:0] second;
    begin
      worst = (rank(first) >= rank(second)) ? first : second;
    end
  endfunction

  // ---------------------------------------------------------------------
  // Read address
  // ---------------------------------------------------------------------

  wire [IDS-1:0] rd_full;
  wire [IDS-1:0] rd_empty;
  wire [IDS-1:0] rd_head_cs;
  wire [QUEUE_W-1:0] rd_head;

  reg ar_valid_reg;
  reg [ID_W-1:0] ar_id_reg;
  reg [ADDR_W-1:0] ar_addr_reg;
  reg ar_pair_reg;
  reg ar_lock_reg;
  reg [CTX_W-1:0] ar_ctx_reg;
  reg [ID_W-1:0] rd_rr_reg;

  localparam RD_L1_W = TAG_W + ADDR_W + 1 + 1 + CTX_W;
  localparam RD_CS_W = TAG_W + ADDR_W + 1 + CTX_W;

  wire [RD_L1_W-1:0] rd_front;
  wire [RD_CS_W-1:0] cs_rd_front;
  wire rd_l1_issue;
  wire rd_cs_issue;

  wire [TAG_W-1:0] rd_front_tag;
  wire [ADDR_W-1:0] rd_front_addr;
  wire rd_front_pair;
  wire rd_front_excl;
  wire [CTX_W-1:0] rd_front_ctx;
  wire [TAG_W-1:0] cs_rd_front_tag;
  wire [ADDR_W-1:0] cs_rd_front_addr;
  wire cs_rd_front_pair;
  wire [CTX_W-1:0] cs_rd_front_ctx;

  assign {rd_front_tag, rd_front_addr, rd_front_pair, rd_front_excl, rd_front_ctx} = rd_front;
  assign {cs_rd_front_tag, cs_rd_front_addr, cs_rd_front_pair, cs_rd_front_ctx} = cs_rd_front;

  // The engine takes plain IDs only, from the same round-robin pointer
  wire [ID_W:0] rd_plain = pick_plain(~rd_full[PLAIN_IDS-1:0], rd_rr_reg);
  wire [ID_W-1:0] rd_excl_id = {2'b11, rd_front_tag[1:0]};
  wire rd_l1_open = rd_front_excl ? !rd_full[rd_excl_id] : !rd_plain[ID_W];
  wire rd_cs_open = !rd_plain[ID_W];
  wire ar_free = !ar_valid_reg || m_axi_mem_arready;
  wire rd_accept = rd_cmd_valid && rd_cmd_ready;
  wire rd_issue = rd_l1_issue || rd_cs_issue;
  wire rd_issue_excl = rd_l1_issue && rd_front_excl;
  wire [ID_W-1:0] rd_id = rd_issue_excl ? rd_excl_id : rd_plain[ID_W-1:0];

  ceu_lsu_axi_front #(
      .L1_W(RD_L1_W),
      .CS_W(RD_CS_W)
  ) u_rd_front (
      .clk     (clk),
      .rst_n   (rst_n_reg),
      .l1_valid(rd_cmd_valid),
      .l1_ready(rd_cmd_ready),
      .l1_data ({rd_cmd_tag, rd_cmd_addr, rd_cmd_pair, rd_cmd_excl, rd_cmd_ctx}),
      .cs_valid(cs_rd_cmd_valid),
      .cs_ready(cs_rd_cmd_ready),
      .cs_data ({cs_rd_cmd_tag, cs_rd_cmd_addr, cs_rd_cmd_pair, cs_rd_cmd_ctx}),
      .l1_front(rd_front),
      .cs_front(cs_rd_front),
      .l1_open (rd_l1_open),
      .cs_open (rd_cs_open),
      .free    (ar_free),
      .l1_go   (rd_l1_issue),
      .cs_go   (rd_cs_issue)
  );

  // Load the address register
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      ar_valid_reg <= 1'b0;
      rd_rr_reg <= {ID_W{1'b0}};
    end else begin
      if (rd_issue) begin
        ar_valid_reg <= 1'b1;
      end else if (m_axi_mem_arready) begin
        ar_valid_reg <= 1'b0;
      end
      if (rd_issue && !rd_issue_excl) begin
        rd_rr_reg <= (rd_id == LAST_PLAIN) ? {ID_W{1'b0}} : rd_id + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_issue) begin
      ar_id_reg   <= rd_id;
      ar_addr_reg <= rd_cs_issue ? cs_rd_front_addr : rd_front_addr;
      ar_pair_reg <= rd_cs_issue ? cs_rd_front_pair : rd_front_pair;
      ar_lock_reg <= rd_issue_excl;
      ar_ctx_reg  <= rd_cs_issue ? cs_rd_front_ctx : rd_front_ctx;
    end
  end

  assign m_axi_mem_arvalid = ar_valid_reg && rst_n_reg;
  assign m_axi_mem_arid = ar_id_reg;
  assign m_axi_mem_araddr = ar_addr_reg;
  assign m_axi_mem_arlen = ar_pair_reg ? 8'd3 : 8'd1;
  assign m_axi_mem_arsize = AX_SIZE;
  assign m_axi_mem_arburst = AX_BURST_INCR;
  assign m_axi_mem_arlock = ar_lock_reg;
  assign m_axi_mem_arcache = AX_CACHE;
  assign m_axi_mem_arprot = AX_PROT;
  assign m_axi_mem_arqos = AX_QOS;
  assign m_axi_mem_aruser = ar_ctx_reg;

  // ---------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------

  reg [1:0] beat_reg[0:IDS-1];
  reg [1:0] first_resp_reg[0:IDS-1];
  reg [BEAT_W-1:0] first_beat_reg[0:IDS-1];
  reg rsp_valid_reg;
  reg [TAG_W-1:0] rsp_tag_reg;
  reg rsp_half_reg;
  reg rsp_last_reg;
  reg [CTX_W-1:0] rsp_ctx_reg;
  reg [1:0] rsp_resp_reg;
  reg [`CEU_LINE_W-1:0] rsp_data_reg;

  wire r_fire = m_axi_mem_rvalid && m_axi_mem_rready;
  wire [1:0] r_beat = beat_reg[m_axi_mem_rid];
  wire r_known = !rd_empty[m_axi_mem_rid];
  wire r_second = r_beat[0];
  wire rd_rsp_fire = rsp_valid_reg && rd_rsp_ready;

  // A second line waits in the skid register while the L1 holds the first, so
  // that rready comes from registers and not from rd_rsp_ready
  reg rsp_skid_valid_reg;
  reg [TAG_W-1:0] rsp_skid_tag_reg;
  reg rsp_skid_half_reg;
  reg rsp_skid_last_reg;
  reg [CTX_W-1:0] rsp_skid_ctx_reg;
  reg [1:0] rsp_skid_resp_reg;
  reg [`CEU_LINE_W-1:0] rsp_skid_data_reg;

  wire line_done = r_fire && r_second && r_known;
  wire line_cs = rd_head[QUEUE_W-1];
  wire l1_line_done = line_done && !line_cs;
  wire cs_line_done = line_done && line_cs;
  wire rsp_free = !rsp_valid_reg || rd_rsp_fire;
  wire [TAG_W-1:0] line_tag = rd_head[TAG_W-1:0];
  wire [CTX_W-1:0] line_ctx = rd_head[TAG_W+CTX_W-1:TAG_W];
  wire line_half = r_beat[1];
  wire line_last = m_axi_mem_rlast;
  wire [1:0] line_resp = worst(first_resp_reg[m_axi_mem_rid], m_axi_mem_rresp);
  wire [LINE_W-1:0] line_data = {m_axi_mem_rdata, first_beat_reg[m_axi_mem_rid]};

  // An ID owes the second beat of an L1 line once its first beat is in
  reg [IDS-1:0] l1_half_open;
  integer half_id;
  always @* begin
    for (half_id = 0; half_id < IDS; half_id = half_id + 1) begin
      l1_half_open[half_id] = beat_reg[half_id][0] && !rd_empty[half_id] && !rd_head_cs[half_id];
    end
  end

  // Engine lines land on their own port, which has no ready, so the only
  // beat that can find no room is the one that completes an L1 line. Drop
  // rready only when both L1 places are taken and such a beat is owed.
  // First beats always land in the per-ID holding registers.
  wire l1_owed = |l1_half_open;

  assign m_axi_mem_rready = rst_n_reg && !(rsp_skid_valid_reg && l1_owed);

  // Count beats per ID
  genvar id;
  generate
    for (id = 0; id < IDS; id = id + 1) begin : g_beat
      always @(posedge clk) begin
        if (!rst_n_reg) begin
          beat_reg[id] <= 2'd0;
        end else if (r_fire && (m_axi_mem_rid == id)) begin
          beat_reg[id] <= m_axi_mem_rlast ? 2'd0 : beat_reg[id] + 2'd1;
        end
      end
    end
  endgenerate

  // Hold the first beat of each line
  always @(posedge clk) begin
    if (r_fire && !r_second) begin
      first_beat_reg[m_axi_mem_rid] <= m_axi_mem_rdata;
      first_resp_reg[m_axi_mem_rid] <= m_axi_mem_rresp;
    end
  end

  // Present a line on its second beat. Beats for an ID with nothing
  // outstanding are taken and dropped.
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      rsp_valid_reg <= 1'b0;
      rsp_skid_valid_reg <= 1'b0;
    end else begin
      if (rsp_free) begin
        rsp_valid_reg <= rsp_skid_valid_reg || l1_line_done;
      end
      if (rsp_skid_valid_reg) begin
        rsp_skid_valid_reg <= !rsp_free;
      end else begin
        rsp_skid_valid_reg <= l1_line_done && !rsp_free;
      end
    end
  end

  // Load the response from the skid register first, because rready was low
  always @(posedge clk) begin
    if (rsp_free && rsp_skid_valid_reg) begin
      rsp_tag_reg  <= rsp_skid_tag_reg;
      rsp_ctx_reg  <= rsp_skid_ctx_reg;
      rsp_half_reg <= rsp_skid_half_reg;
      rsp_last_reg <= rsp_skid_last_reg;
      rsp_resp_reg <= rsp_skid_resp_reg;
      rsp_data_reg <= rsp_skid_data_reg;
    end else if (rsp_free && l1_line_done) begin
      rsp_tag_reg  <= line_tag;
      rsp_ctx_reg  <= line_ctx;
      rsp_half_reg <= line_half;
      rsp_last_reg <= line_last;
      rsp_resp_reg <= line_resp;
      rsp_data_reg <= line_data;
    end
  end

  always @(posedge clk) begin
    if (!rsp_skid_valid_reg && l1_line_done) begin
      rsp_skid_tag_reg  <= line_tag;
      rsp_skid_ctx_reg  <= line_ctx;
      rsp_skid_half_reg <= line_half;
      rsp_skid_last_reg <= line_last;
      rsp_skid_resp_reg <= line_resp;
      rsp_skid_data_reg <= line_data;
    end
  end

  ceu_lsu_axi_idq #(
      .IDS  (IDS),
      .ID_W (ID_W),
      .DEPTH(RD_DEPTH),
      .PTR_W(RD_PTR_W),
      .WIDTH(QUEUE_W)
  ) u_rd_queue (
      .clk(clk),
      .rst_n(rst_n_reg),
      .push(rd_issue),
      .push_id(rd_id),
      .push_data(rd_cs_issue ? {SRC_CS, cs_rd_front_ctx, cs_rd_front_tag} :
                 {SRC_L1, rd_front_ctx, rd_front_tag}),
      .pop(r_fire && m_axi_mem_rlast && r_known),
      .pop_id(m_axi_mem_rid),
      .head_data(rd_head),
      .head_flag(rd_head_cs),
      .full(rd_full),
      .empty(rd_empty)
  );

  assign rd_rsp_valid = rsp_valid_reg;
  assign rd_rsp_tag   = rsp_tag_reg;
  assign rd_rsp_half  = rsp_half_reg;
  assign rd_rsp_data  = rsp_data_reg;
  assign rd_rsp_resp  = rsp_resp_reg;

  // Pass engine lines on in the cycle after their last beat
  reg cs_rsp_valid_reg;
  reg [TAG_W-1:0] cs_rsp_tag_reg;
  reg cs_rsp_half_reg;
  reg [1:0] cs_rsp_resp_reg;
  reg [LINE_W-1:0] cs_rsp_data_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      cs_rsp_valid_reg <= 1'b0;
    end else begin
      cs_rsp_valid_reg <= cs_line_done;
    end
  end

  always @(posedge clk) begin
    if (cs_line_done) begin
      cs_rsp_tag_reg  <= line_tag;
      cs_rsp_half_reg <= line_half;
      cs_rsp_resp_reg <= line_resp;
      cs_rsp_data_reg <= line_data;
    end
  end

  assign cs_rd_rsp_valid = cs_rsp_valid_reg;
  assign cs_rd_rsp_tag   = cs_rsp_tag_reg;
  assign cs_rd_rsp_half  = cs_rsp_half_reg;
  assign cs_rd_rsp_data  = cs_rsp_data_reg;
  assign cs_rd_rsp_resp  = cs_rsp_resp_reg;

  // ---------------------------------------------------------------------
  // Write address and data
  // ---------------------------------------------------------------------

  wire [IDS-1:0] wr_full;
  wire [IDS-1:0] wr_empty;
  wire [QUEUE_W-1:0] wr_head;

  reg aw_valid_reg;
  reg [ID_W-1:0] aw_id_reg;
  reg [ADDR_W-1:0] aw_addr_reg;
  reg aw_single_reg;
  reg aw_lock_reg;
  reg [CTX_W-1:0] aw_ctx_reg;
  reg [ID_W-1:0] wr_rr_reg;
  reg w_valid_reg;
  reg w_beat_reg;
  reg w_single_reg;
  reg [LINE_W-1:0] w_data_reg;
  reg [LINE_BYTES-1:0] w_strb_reg;

  localparam WR_L1_W = TAG_W + ADDR_W + LINE_W + LINE_BYTES + 1 + CTX_W;
  localparam WR_CS_W = TAG_W + ADDR_W + LINE_W + CTX_W;

  wire [WR_L1_W-1:0] wr_front;
  wire [WR_CS_W-1:0] cs_wr_front;
  wire wr_l1_issue;
  wire wr_cs_issue;

  wire [TAG_W-1:0] wr_front_tag;
  wire [ADDR_W-1:0] wr_front_addr;
  wire [LINE_W-1:0] wr_front_data;
  wire [LINE_BYTES-1:0] wr_front_strb;
  wire wr_front_excl;
  wire [CTX_W-1:0] wr_front_ctx;
  wire [TAG_W-1:0] cs_wr_front_tag;
  wire [ADDR_W-1:0] cs_wr_front_addr;
  wire [LINE_W-1:0] cs_wr_front_data;
  wire [CTX_W-1:0] cs_wr_front_ctx;

  assign {wr_front_tag, wr_front_addr, wr_front_data, wr_front_strb, wr_front_excl, wr_front_ctx} =
      wr_front;
  assign {cs_wr_front_tag, cs_wr_front_addr, cs_wr_front_data, cs_wr_front_ctx} = cs_wr_front;

  wire [ID_W:0] wr_plain = pick_plain(~wr_full[PLAIN_IDS-1:0], wr_rr_reg);
  wire [ID_W-1:0] wr_excl_id = {2'b11, wr_front_tag[1:0]};
  wire wr_l1_open = wr_front_excl ? !wr_full[wr_excl_id] : !wr_plain[ID_W];
  wire wr_cs_open = !wr_plain[ID_W];
  wire w_fire = m_axi_mem_wvalid && m_axi_mem_wready;
  wire aw_free = !aw_valid_reg || m_axi_mem_awready;
  wire w_free = !w_valid_reg || (w_fire && m_axi_mem_wlast);
  wire wr_accept = wr_cmd_valid && wr_cmd_ready;
  wire wr_issue = wr_l1_issue || wr_cs_issue;
  wire wr_issue_excl = wr_l1_issue && wr_front_excl;
  wire [ID_W-1:0] wr_id = wr_issue_excl ? wr_excl_id : wr_plain[ID_W-1:0];

  // Send one beat when the strobes of a plain L1 write touch one half only.
  // An exclusive write keeps the whole line, because AXI fails an exclusive
  // write whose address, size or length differ from its exclusive read. The
  // engine writes whole lines.
  wire lower_empty = ~|wr_front_strb[STRB_W-1:0];
  wire upper_empty = ~|wr_front_strb[LINE_BYTES-1:STRB_W];
  wire lower_only = upper_empty && !wr_front_excl;
  wire upper_only = lower_empty && !upper_empty && !wr_front_excl;
  wire issue_lower = wr_l1_issue && lower_only;
  wire issue_upper = wr_l1_issue && upper_only;

  ceu_lsu_axi_front #(
      .L1_W(WR_L1_W),
      .CS_W(WR_CS_W)
  ) u_wr_front (
      .clk     (clk),
      .rst_n   (rst_n_reg),
      .l1_valid(wr_cmd_valid),
      .l1_ready(wr_cmd_ready),
      .l1_data ({wr_cmd_tag, wr_cmd_addr, wr_cmd_data, wr_cmd_strb, wr_cmd_excl, wr_cmd_ctx}),
      .cs_valid(cs_wr_cmd_valid),
      .cs_ready(cs_wr_cmd_ready),
      .cs_data ({cs_wr_cmd_tag, cs_wr_cmd_addr, cs_wr_cmd_data, cs_wr_cmd_ctx}),
      .l1_front(wr_front),
      .cs_front(cs_wr_front),
      .l1_open (wr_l1_open),
      .cs_open (wr_cs_open),
      .free    (aw_free && w_free),
      .l1_go   (wr_l1_issue),
      .cs_go   (wr_cs_issue)
  );

  // Load the address and data registers
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      aw_valid_reg <= 1'b0;
      w_valid_reg <= 1'b0;
      wr_rr_reg <= {ID_W{1'b0}};
    end else begin
      if (wr_issue) begin
        aw_valid_reg <= 1'b1;
      end else if (m_axi_mem_awready) begin
        aw_valid_reg <= 1'b0;
      end
      if (wr_issue) begin
        w_valid_reg <= 1'b1;
      end else if (w_fire && m_axi_mem_wlast) begin
        w_valid_reg <= 1'b0;
      end
      if (wr_issue && !wr_issue_excl) begin
        wr_rr_reg <= (wr_id == LAST_PLAIN) ? {ID_W{1'b0}} : wr_id + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_issue) begin
      aw_id_reg <= wr_id;
      if (wr_cs_issue) begin
        aw_addr_reg <= cs_wr_front_addr;
        aw_ctx_reg  <= cs_wr_front_ctx;
        w_data_reg  <= cs_wr_front_data;
        w_strb_reg  <= {LINE_BYTES{1'b1}};
      end else begin
        aw_addr_reg <= {
          wr_front_addr[ADDR_W-1:6], wr_front_addr[5] | upper_only, wr_front_addr[4:0]
        };
        aw_ctx_reg <= wr_front_ctx;
        w_data_reg <= wr_front_data;
        w_strb_reg <= wr_front_strb;
      end
      aw_single_reg <= issue_lower || issue_upper;
      aw_lock_reg   <= wr_issue_excl;
      w_single_reg  <= issue_lower || issue_upper;
    end
  end

  // Step through the beats
  always @(posedge clk) begin
    if (wr_issue) begin
      w_beat_reg <= issue_upper;
    end else if (w_fire) begin
      w_beat_reg <= 1'b1;
    end
  end

  assign m_axi_mem_awvalid = aw_valid_reg && rst_n_reg;
  assign m_axi_mem_awid = aw_id_reg;
  assign m_axi_mem_awaddr = aw_addr_reg;
  assign m_axi_mem_awlen = aw_single_reg ? 8'd0 : 8'd1;
  assign m_axi_mem_awsize = AX_SIZE;
  assign m_axi_mem_awburst = AX_BURST_INCR;
  assign m_axi_mem_awlock = aw_lock_reg;
  assign m_axi_mem_awcache = AX_CACHE;
  assign m_axi_mem_awprot = AX_PROT;
  assign m_axi_mem_awqos = AX_QOS;
  assign m_axi_mem_awuser = aw_ctx_reg;

  assign m_axi_mem_wvalid = w_valid_reg && rst_n_reg;
  assign m_axi_mem_wdata = w_beat_reg ? w_data_reg[LINE_W-1:BEAT_W] : w_data_reg[BEAT_W-1:0];
  assign m_axi_mem_wstrb = w_beat_reg ? w_strb_reg[LINE_BYTES-1:STRB_W] : w_strb_reg[STRB_W-1:0];
  assign m_axi_mem_wlast = w_single_reg || w_beat_reg;

  // ---------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------

  reg wr_rsp_valid_reg;
  reg cs_wr_rsp_valid_reg;
  reg [TAG_W-1:0] wr_rsp_tag_reg;
  reg [CTX_W-1:0] wr_rsp_ctx_reg;
  reg [1:0] wr_rsp_resp_reg;

  // Register the B channel before its ID selects a queue. Nothing holds a
  // write response after the slice, which empties in the cycle after it is
  // loaded, and bready stays high out of reset.
  reg b_valid_reg;
  reg [ID_W-1:0] b_id_reg;
  reg [1:0] b_resp_reg;

  wire b_fire = m_axi_mem_bvalid && m_axi_mem_bready;
  wire b_known = !wr_empty[b_id_reg];
  wire b_take = b_valid_reg && b_known;

  assign m_axi_mem_bready = rst_n_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= b_fire;
    end
  end

  always @(posedge clk) begin
    if (b_fire) begin
      b_id_reg   <= m_axi_mem_bid;
      b_resp_reg <= m_axi_mem_bresp;
    end
  end

  // Look up the tag of the response and send it to its source. Both
  // sources share the tag and response registers.
  wire b_cs = wr_head[QUEUE_W-1];

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      wr_rsp_valid_reg <= 1'b0;
      cs_wr_rsp_valid_reg <= 1'b0;
    end else begin
      wr_rsp_valid_reg <= b_take && !b_cs;
      cs_wr_rsp_valid_reg <= b_take && b_cs;
    end
  end

  always @(posedge clk) begin
    if (b_valid_reg) begin
      wr_rsp_tag_reg  <= wr_head[TAG_W-1:0];
      wr_rsp_ctx_reg  <= wr_head[TAG_W+CTX_W-1:TAG_W];
      wr_rsp_resp_reg <= b_resp_reg;
    end
  end

  ceu_lsu_axi_idq #(
      .IDS  (IDS),
      .ID_W (ID_W),
      .DEPTH(WR_DEPTH),
      .PTR_W(WR_PTR_W),
      .WIDTH(QUEUE_W)
  ) u_wr_queue (
      .clk(clk),
      .rst_n(rst_n_reg),
      .push(wr_issue),
      .push_id(wr_id),
      .push_data(wr_cs_issue ? {SRC_CS, cs_wr_front_ctx, cs_wr_front_tag} :
                 {SRC_L1, wr_front_ctx, wr_front_tag}),
      .pop(b_take),
      .pop_id(b_id_reg),
      .head_data(wr_head),
      // The write side reads the source from the head it pops
      /* verilator lint_off PINCONNECTEMPTY */
      .head_flag(),
      /* verilator lint_on PINCONNECTEMPTY */
      .full(wr_full),
      .empty(wr_empty)
  );

  assign wr_rsp_valid = wr_rsp_valid_reg;
  assign wr_rsp_tag = wr_rsp_tag_reg;
  assign wr_rsp_resp = wr_rsp_resp_reg;

  assign cs_wr_rsp_valid = cs_wr_rsp_valid_reg;
  assign cs_wr_rsp_tag = wr_rsp_tag_reg;
  assign cs_wr_rsp_resp = wr_rsp_resp_reg;

  // ---------------------------------------------------------------------
  // Commands of the L1 outstanding per context
  // ---------------------------------------------------------------------

  reg [RD_COUNT_W-1:0] rd_count_reg[0:CTXS-1];
  reg [WR_COUNT_W-1:0] wr_count_reg[0:CTXS-1];

  genvar c;
  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_ctx
      wire rd_up = rd_accept && (rd_cmd_ctx == c);
      wire rd_down = rd_rsp_fire && rsp_last_reg && (rsp_ctx_reg == c);
      wire wr_up = wr_accept && (wr_cmd_ctx == c);
      wire wr_down = wr_rsp_valid_reg && (wr_rsp_ctx_reg == c);

      always @(posedge clk) begin
        if (!rst_n_reg) begin
          rd_count_reg[c] <= {RD_COUNT_W{1'b0}};
          wr_count_reg[c] <= {WR_COUNT_W{1'b0}};
        end else begin
          rd_count_reg[c] <= rd_count_reg[c] + {{(RD_COUNT_W - 1) {1'b0}}, rd_up} -
              {{(RD_COUNT_W - 1) {1'b0}}, rd_down};
          wr_count_reg[c] <= wr_count_reg[c] + {{(WR_COUNT_W - 1) {1'b0}}, wr_up} -
              {{(WR_COUNT_W - 1) {1'b0}}, wr_down};
        end
      end

      assign ctx_busy[c] = (rd_count_reg[c] != 0) || (wr_count_reg[c] != 0);
    end
  endgenerate

endmodule
