// Canterbury-EU core

`include "ceu_defs.vh"

module ceu_core #(
    parameter VARIANT = `CEU_VARIANT_G
) (
    input  wire                                clk,
    input  wire                                rst_n,

    // Dispatch stream
    input  wire                                s_dispatch_tvalid,
    output wire                                s_dispatch_tready,
    input  wire [127:0]                        s_dispatch_tdata,
    input  wire                                s_dispatch_tlast,

    // Completion stream
    output wire                                m_done_tvalid,
    input  wire                                m_done_tready,
    output wire [`CEU_DONE_W-1:0]              m_done_tdata,

    // Instruction fetch master
    output wire                                m_axi_ifetch_arvalid,
    input  wire                                m_axi_ifetch_arready,
    output wire [`CEU_IF_ID_W-1:0]             m_axi_ifetch_arid,
    output wire [`CEU_AXI_ADDR_W-1:0]          m_axi_ifetch_araddr,
    output wire [7:0]                          m_axi_ifetch_arlen,
    output wire [2:0]                          m_axi_ifetch_arsize,
    output wire [1:0]                          m_axi_ifetch_arburst,
    output wire                                m_axi_ifetch_arlock,
    output wire [3:0]                          m_axi_ifetch_arcache,
    output wire [2:0]                          m_axi_ifetch_arprot,
    output wire [3:0]                          m_axi_ifetch_arqos,
    output wire [`CEU_AXI_USER_W-1:0]          m_axi_ifetch_aruser,
    input  wire                                m_axi_ifetch_rvalid,
    output wire                                m_axi_ifetch_rready,
    input  wire [`CEU_IF_ID_W-1:0]             m_axi_ifetch_rid,
    input  wire [`CEU_IF_DATA_W-1:0]           m_axi_ifetch_rdata,
    input  wire [1:0]                          m_axi_ifetch_rresp,
    input  wire                                m_axi_ifetch_rlast,

    // Data master
    output wire                                m_axi_mem_awvalid,
    input  wire                                m_axi_mem_awready,
    output wire [`CEU_MEM_ID_W-1:0]            m_axi_mem_awid,
    output wire [`CEU_AXI_ADDR_W-1:0]          m_axi_mem_awaddr,
    output wire [7:0]                          m_axi_mem_awlen,
    output wire [2:0]                          m_axi_mem_awsize,
    output wire [1:0]                          m_axi_mem_awburst,
    output wire                                m_axi_mem_awlock,
    output wire [3:0]                          m_axi_mem_awcache,
    output wire [2:0]                          m_axi_mem_awprot,
    output wire [3:0]                          m_axi_mem_awqos,
    output wire [`CEU_AXI_USER_W-1:0]          m_axi_mem_awuser,
    output wire                                m_axi_mem_wvalid,
    input  wire                                m_axi_mem_wready,
    output wire [`CEU_MEM_DATA_W-1:0]          m_axi_mem_wdata,
    output wire [`CEU_MEM_DATA_W/8-1:0]        m_axi_mem_wstrb,
    output wire                                m_axi_mem_wlast,
    input  wire                                m_axi_mem_bvalid,
    output wire                                m_axi_mem_bready,
    input  wire [`CEU_MEM_ID_W-1:0]            m_axi_mem_bid,
    input  wire [1:0]                          m_axi_mem_bresp,
    output wire                                m_axi_mem_arvalid,
    input  wire                                m_axi_mem_arready,
    output wire [`CEU_MEM_ID_W-1:0]            m_axi_mem_arid,
    output wire [`CEU_AXI_ADDR_W-1:0]          m_axi_mem_araddr,
    output wire [7:0]                          m_axi_mem_arlen,
    output wire [2:0]                          m_axi_mem_arsize,
    output wire [1:0]                          m_axi_mem_arburst,
    output wire                                m_axi_mem_arlock,
    output wire [3:0]                          m_axi_mem_arcache,
    output wire [2:0]                          m_axi_mem_arprot,
    output wire [3:0]                          m_axi_mem_arqos,
    output wire [`CEU_AXI_USER_W-1:0]          m_axi_mem_aruser,
    input  wire                                m_axi_mem_rvalid,
    output wire                                m_axi_mem_rready,
    input  wire [`CEU_MEM_ID_W-1:0]            m_axi_mem_rid,
    input  wire [`CEU_MEM_DATA_W-1:0]          m_axi_mem_rdata,
    input  wire [1:0]                          m_axi_mem_rresp,
    input  wire                                m_axi_mem_rlast,

    // Control registers
    input  wire                                s_apb_psel,
    input  wire                                s_apb_penable,
    input  wire                                s_apb_pwrite,
    input  wire [`CEU_APB_ADDR_W-1:0]          s_apb_paddr,
    input  wire [31:0]                         s_apb_pwdata,
    input  wire [3:0]                          s_apb_pstrb,
    input  wire [2:0]                          s_apb_pprot,
    output wire [31:0]                         s_apb_prdata,
    output wire                                s_apb_pready,
    output wire                                s_apb_pslverr,
    output wire                                irq,

    // Context headroom
    output wire [`CEU_CONTEXTS*5-1:0]          ctx_headroom_warps,
    output wire [`CEU_CONTEXTS*9-1:0]          ctx_headroom_blocks,

    // Sampler and render-target messages
    output wire                                m_sampler_req_tvalid,
    input  wire                                m_sampler_req_tready,
    output wire [`CEU_MSG_DATA_W-1:0]          m_sampler_req_tdata,
    output wire                                m_sampler_req_tlast,
    input  wire                                s_sampler_rsp_tvalid,
    output wire                                s_sampler_rsp_tready,
    input  wire [`CEU_MSG_DATA_W-1:0]          s_sampler_rsp_tdata,
    input  wire                                s_sampler_rsp_tlast,
    output wire                                m_rt_tvalid,
    input  wire                                m_rt_tready,
    output wire [`CEU_MSG_DATA_W-1:0]          m_rt_tdata,
    output wire                                m_rt_tlast
);

  localparam WARPS = `CEU_WARPS;
  localparam CTXS = `CEU_CONTEXTS;

  // Configuration and context state
  wire [1:0]                          cfg_mode;
  wire [7:0]                          cfg_retry_limit;
  wire [CTXS*8-1:0]                   cfg_weight;
  wire [CTXS*5-1:0]                   cfg_quota_warps;
  wire [CTXS*9-1:0]                   cfg_quota_blocks;
  wire [CTXS*17-1:0]                  cfg_slm_base;
  wire [CTXS*17-1:0]                  cfg_slm_limit;
  wire [CTXS*2-1:0]                   ctx_state;
  wire [CTXS-1:0]                     ctx_drain_kill;
  wire [CTXS-1:0]                     ctx_live;
  wire [CTXS-1:0]                     ctx_header;
  wire [CTXS-1:0]                     drop_pulse;
  wire [CTXS-1:0]                     retire_pulse;
  wire [CTXS-1:0]                     inval_req;
  wire [CTXS-1:0]                     ifetch_inval_busy;
  wire [CTXS-1:0]                     ifetch_ctx_busy;
  wire [CTXS-1:0]                     slm_zero_req;

  // Preemption: state as software reads it, stop, save bases
  wire [CTXS*`CEU_PST_W-1:0]          ctx_pstate;
  wire [CTXS-1:0]                     ctx_stop;
  wire [CTXS*32-1:0]                  cfg_save_base;
  wire [CTXS-1:0]                     cs_preempt_req;
  wire [CTXS-1:0]                     cs_resume_req;
  wire [CTXS-1:0]                     cs_save_done;
  wire [`CEU_SAVE_BYTES_W-1:0]        cs_save_bytes;
  wire [CTXS-1:0]                     cs_resume_done;
  wire [CTXS-1:0]                     cs_ctx_busy;

  // Quiescence and barrier withdrawal
  wire [WARPS-1:0]                    sb_quiet;
  wire [WARPS-1:0]                    bar_wait;
  wire [WARPS-1:0]                    ctrl_hold;
  wire [CTXS-1:0]                     fetch_busy;
  wire [CTXS-1:0]                     disp_quiet;
  wire [CTXS-1:0]                     bar_withdraw;

  // Saved warp state
  wire [WARPS*16-1:0]                 warp_tag;
  wire [WARPS*`CEU_SLOT_W-1:0]        warp_wg;
  wire [WARPS*`CEU_PC_W-1:0]          warp_pc;
  wire                                launch_restore;

  // SIMT state read and load ports
  wire                                st_rd_valid;
  wire                                st_rd_ready;
  wire [`CEU_SLOT_W-1:0]              st_rd_slot;
  wire                                st_rd_done;
  wire [`CEU_CHANNELS-1:0]            st_active;
  wire [`CEU_PREDS*`CEU_CHANNELS-1:0] st_preds;
  wire [4:0]                          st_depth;
  wire [`CEU_STACK_DEPTH-1:0]         st_loop;
  wire [`CEU_STACK_DEPTH-1:0]         st_else;
  wire [`CEU_STACK_DEPTH*`CEU_CHANNELS-1:0] st_entry;
  wire [`CEU_STACK_DEPTH*`CEU_CHANNELS-1:0] st_other;
  wire                                st_bar;
  wire [`CEU_PC_W-1:0]                st_bar_pc;
  wire                                st_ld_valid;
  wire                                st_ld_ready;
  wire [`CEU_SLOT_W-1:0]              st_ld_slot;
  wire [`CEU_PREDS*`CEU_CHANNELS-1:0] st_ld_preds;
  wire [4:0]                          st_ld_depth;
  wire [`CEU_STACK_DEPTH-1:0]         st_ld_loop;
  wire [`CEU_STACK_DEPTH-1:0]         st_ld_else;
  wire [`CEU_STACK_DEPTH*`CEU_CHANNELS-1:0] st_ld_entry;
  wire [`CEU_STACK_DEPTH*`CEU_CHANNELS-1:0] st_ld_other;

  // Register save reads
  wire                                sv_rd_req;
  wire [1:0]                          sv_rd_bank;
  wire [`CEU_ROW_W-1:0]               sv_rd_row;

  // Save engine port on the data master
  wire                                cs_rd_cmd_valid;
  wire                                cs_rd_cmd_ready;
  wire [`CEU_AXI_TAG_W-1:0]           cs_rd_cmd_tag;
  wire [`CEU_AXI_ADDR_W-1:0]          cs_rd_cmd_addr;
  wire                                cs_rd_cmd_pair;
  wire [`CEU_CTX_W-1:0]               cs_rd_cmd_ctx;
  wire                                cs_rd_rsp_valid;
  wire [`CEU_AXI_TAG_W-1:0]           cs_rd_rsp_tag;
  wire                                cs_rd_rsp_half;
  wire [`CEU_LINE_W-1:0]              cs_rd_rsp_data;
  wire [1:0]                          cs_rd_rsp_resp;
  wire                                cs_wr_cmd_valid;
  wire                                cs_wr_cmd_ready;
  wire [`CEU_AXI_TAG_W-1:0]           cs_wr_cmd_tag;
  wire [`CEU_AXI_ADDR_W-1:0]          cs_wr_cmd_addr;
  wire [`CEU_LINE_W-1:0]              cs_wr_cmd_data;
  wire [`CEU_CTX_W-1:0]               cs_wr_cmd_ctx;
  wire                                cs_wr_rsp_valid;
  wire [`CEU_AXI_TAG_W-1:0]           cs_wr_rsp_tag;
  wire [1:0]                          cs_wr_rsp_resp;

  // Restore into dispatch
  wire                                rs_resv_valid;
  wire                                rs_resv_ready;
  wire [`CEU_CTX_W-1:0]               rs_resv_ctx;
  wire [4:0]                          rs_resv_warps;
  wire [8:0]                          rs_resv_blocks;
  wire [CTXS-1:0]                     rs_resv_whole;
  wire                                rs_place_valid;
  wire                                rs_place_ready;
  wire [`CEU_CTX_W-1:0]               rs_place_ctx;
  wire [`CEU_NBLK_W-1:0]              rs_place_blocks;
  wire                                rs_place_first;
  wire [4:0]                          rs_place_wg_warps;
  wire                                rs_slot_valid;
  wire [`CEU_SLOT_W-1:0]              rs_slot;
  wire                                rs_reg_valid;
  wire                                rs_reg_ready;
  wire [`CEU_SLOT_W-1:0]              rs_reg_slot;
  wire [`CEU_REG_W-1:0]               rs_reg_index;
  wire [`CEU_VEC_W-1:0]               rs_reg_data;
  wire                                rs_launch_valid;
  wire                                rs_launch_ready;
  wire [`CEU_SLOT_W-1:0]              rs_launch_slot;
  wire [`CEU_PC_W-1:0]                rs_launch_pc;
  wire [`CEU_CHANNELS-1:0]            rs_launch_mask;
  wire [15:0]                         rs_launch_tag;

  // Faults
  wire [`CEU_FSRC-1:0]                fault_valid;
  wire [`CEU_FSRC*`CEU_FREP_W-1:0]    fault_report;

  // Retire events, observed by the bound monitor
  wire [`CEU_RET_PORTS-1:0]           ret_valid;
  wire [`CEU_RET_PORTS*`CEU_RET_W-1:0] ret_bus;

  // Warp table
  wire [WARPS-1:0]                    warp_valid;
  wire [WARPS*`CEU_CTX_W-1:0]         warp_ctx;
  wire [WARPS*`CEU_NBLK_W-1:0]        warp_blocks;
  wire [`CEU_MAP_W-1:0]               warp_map;
  wire                                launch_valid;
  wire [`CEU_SLOT_W-1:0]              launch_slot;
  wire [`CEU_PC_W-1:0]                launch_pc;
  wire [`CEU_CHANNELS-1:0]            launch_mask;
  wire                                free_valid;
  wire [`CEU_SLOT_W-1:0]              free_slot;

  // Barriers and warp exit
  wire                                bar_arrive_valid;
  wire [`CEU_SLOT_W-1:0]              bar_arrive_slot;
  wire [WARPS-1:0]                    bar_release;
  wire                                exit_valid;
  wire [`CEU_SLOT_W-1:0]              exit_slot;

  // Fetch
  wire                                redirect_valid;
  wire [`CEU_SLOT_W-1:0]              redirect_slot;
  wire [`CEU_PC_W-1:0]                redirect_pc;
  wire                                fetch_valid;
  wire [`CEU_SLOT_W-1:0]              fetch_slot;
  wire [`CEU_PC_W-1:0]                fetch_pc;
  wire [2*`CEU_INSTR_W-1:0]           fetch_instr;
  wire                                fetch_second;
  wire                                fetch_error;

  // Instruction buffer heads
  wire [WARPS*2-1:0]                  ibuf_count;
  wire [WARPS-1:0]                    head_valid;
  wire [WARPS*`CEU_INSTR_W-1:0]       head_instr;
  wire [WARPS*`CEU_PC_W-1:0]          head_pc;
  wire [WARPS*`CEU_INFO_W-1:0]        head_info;
  wire [WARPS*`CEU_SEQ_W-1:0]         head_seq;

  // Scoreboard
  wire [WARPS-1:0]                    sb_idle;
  wire [WARPS*2-1:0]                  head_kind;
  wire [WARPS*`CEU_SB_ID_W-1:0]       sb_free_id;
  wire [`CEU_RELS-1:0]                rel_valid;
  wire [`CEU_RELS*`CEU_SLOT_W-1:0]    rel_slot;
  wire [`CEU_RELS*`CEU_SB_ID_W-1:0]   rel_id;
  wire [`CEU_SDS-1:0]                 src_done_valid;
  wire [`CEU_SDS*`CEU_SLOT_W-1:0]     src_done_slot;
  wire                                ctrl_done_valid;
  wire [`CEU_SLOT_W-1:0]              ctrl_done_slot;

  // Arbitration, one grant per port
  wire [`CEU_PORTS-1:0]               grant_valid;
  wire [`CEU_PORTS*`CEU_SLOT_W-1:0]   grant_slot;
  wire [`CEU_PORTS-1:0]               port_ready;
  wire [`CEU_PORTS-1:0]               charge_valid;
  wire [`CEU_PORTS*5-1:0]             charge_cycles;
  wire [`CEU_PORTS*WARPS-1:0]         port_req;
  // Only the share rule of the load-store port reads the kind and the
  // one-hots of a grant. The control block finds a grant's context from its
  // slot, so the arbiters' grant context is read by their checkers alone.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_PORTS*`CEU_CTX_W-1:0]    grant_ctx;
  wire [`CEU_PORTS*2-1:0]             grant_kind;
  wire [`CEU_PORTS*CTXS-1:0]          grant_ctx_onehot;
  wire [`CEU_PORTS*WARPS-1:0]         grant_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  // SIMT state
  wire [WARPS*`CEU_CHANNELS-1:0]      active_mask;
  wire [WARPS*`CEU_PREDS*`CEU_CHANNELS-1:0] pred_file;
  wire [`CEU_PW_PORTS-1:0]            pw_valid;
  wire [`CEU_PW_PORTS*`CEU_SLOT_W-1:0] pw_slot;
  wire [`CEU_PW_PORTS*2-1:0]          pw_preg;
  wire [`CEU_PW_PORTS*`CEU_CHANNELS-1:0] pw_mask;
  wire [`CEU_PW_PORTS*`CEU_CHANNELS-1:0] pw_value;

  // Issued instructions
  wire                                fpu_iss_valid;
  wire                                fpu_iss_ready;
  wire [`CEU_ISS_W-1:0]               fpu_iss_bus;
  wire                                int_iss_valid;
  wire                                int_iss_ready;
  wire [`CEU_ISS_W-1:0]               int_iss_bus;
  wire                                lsu_iss_valid;
  wire                                lsu_iss_ready;
  wire [`CEU_ISS_W-1:0]               lsu_iss_bus;

  // Collected memory and message instructions
  wire                                lsu_coll_valid;
  wire                                lsu_coll_ready;
  wire [`CEU_ISS_W-1:0]               lsu_coll_bus;
  wire [`CEU_LSRC_N*`CEU_VEC_W-1:0]   lsu_coll_src;
  // The compute variant has no message unit to read the offer
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                msg_in_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                msg_in_ready;

  // Load-store and message unit state
  wire [CTXS-1:0]                     lsu_inval_busy;
  wire [CTXS-1:0]                     slm_zero_busy;
  wire [CTXS-1:0]                     lsu_ctx_busy;
  wire [CTXS-1:0]                     msg_ctx_busy;
  wire [WARPS-1:0]                    msg_slot_full;
  wire                                msg_error;
  wire                                mem_inc_valid;
  wire [`CEU_SLOT_W-1:0]              mem_inc_slot;
  wire                                mem_dec_valid;
  wire [`CEU_SLOT_W-1:0]              mem_dec_slot;

  // Register file
  wire [`CEU_RF_WRITERS-1:0]          rf_wr_valid;
  // Writers not yet in use, and the message writer of the compute variant,
  // leave their ready unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_RF_WRITERS-1:0]          rf_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`CEU_RF_WRITERS*2-1:0]        rf_wr_bank;
  wire [`CEU_RF_WRITERS*`CEU_ROW_W-1:0] rf_wr_row;
  wire [`CEU_RF_WRITERS*`CEU_VEC_W-1:0] rf_wr_data;
  wire [`CEU_RF_WRITERS*`CEU_CHANNELS-1:0] rf_wr_mask;
  wire [`CEU_BANKS-1:0]               rf_rd_req;
  wire [`CEU_BANKS*`CEU_ROW_W-1:0]    rf_rd_row;
  wire [`CEU_BANKS-1:0]               rf_rd_gnt;
  wire [`CEU_BANKS*`CEU_VEC_W-1:0]    rf_rd_data;

  // Pipe feeds and results
  wire                                fpu_feed_valid;
  wire                                fpu_feed_ready;
  wire [`CEU_POP_W-1:0]               fpu_feed_op;
  wire [3:0]                          fpu_feed_lane_en;
  wire [`CEU_QUAD_W-1:0]              fpu_feed_a;
  wire [`CEU_QUAD_W-1:0]              fpu_feed_b;
  wire [`CEU_QUAD_W-1:0]              fpu_feed_c;
  wire [`CEU_PTAG_W-1:0]              fpu_feed_tag;
  wire                                fpu_res_valid;
  wire [3:0]                          fpu_res_lane_en;
  wire [`CEU_QUAD_W-1:0]              fpu_res_data;
  wire [`CEU_PTAG_W-1:0]              fpu_res_tag;
  wire                                int_feed_valid;
  wire                                int_feed_ready;
  wire [`CEU_POP_W-1:0]               int_feed_op;
  wire [3:0]                          int_feed_lane_en;
  wire [`CEU_QUAD_W-1:0]              int_feed_a;
  wire [`CEU_QUAD_W-1:0]              int_feed_b;
  wire [`CEU_QUAD_W-1:0]              int_feed_c;
  wire [3:0]                          int_feed_pred;
  wire [`CEU_PTAG_W-1:0]              int_feed_tag;
  wire                                int_res_valid;
  wire [3:0]                          int_res_lane_en;
  wire [`CEU_QUAD_W-1:0]              int_res_data;
  wire [`CEU_PTAG_W-1:0]              int_res_tag;

  // Writeback buffers
  wire                                fpu_alloc_valid;
  wire [`CEU_WQ_ID_W-1:0]            fpu_alloc_buf;
  wire [`CEU_ISS_W-1:0]               fpu_alloc_bus;
  wire [`CEU_WQ_DEPTH-1:0]            fpu_buf_free;
  wire                                int_alloc_valid;
  wire [`CEU_WQ_ID_W-1:0]            int_alloc_buf;
  wire [`CEU_ISS_W-1:0]               int_alloc_bus;
  wire [`CEU_WQ_DEPTH-1:0]            int_buf_free;

  // Control block
  ceu_ctrl #(
      .VARIANT(VARIANT)
  ) u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .cfg_mode           (cfg_mode),
      .cfg_retry_limit    (cfg_retry_limit),
      .cfg_weight         (cfg_weight),
      .cfg_quota_warps    (cfg_quota_warps),
      .cfg_quota_blocks   (cfg_quota_blocks),
      .cfg_slm_base       (cfg_slm_base),
      .cfg_slm_limit      (cfg_slm_limit),
      .ctx_state          (ctx_state),
      .ctx_drain_kill     (ctx_drain_kill),
      .ctx_live           (ctx_live),
      .fault_valid        (fault_valid),
      .fault_report       (fault_report),
      .inval_req          (inval_req),
      .ifetch_inval_busy  (ifetch_inval_busy),
      .lsu_inval_busy     (lsu_inval_busy),
      .slm_zero_req       (slm_zero_req),
      .slm_zero_busy      (slm_zero_busy),
      .ifetch_ctx_busy    (ifetch_ctx_busy),
      .lsu_ctx_busy       (lsu_ctx_busy),
      .msg_ctx_busy       (msg_ctx_busy),
      .msg_error          (msg_error),
      .ctx_headroom_warps (ctx_headroom_warps),
      .ctx_headroom_blocks(ctx_headroom_blocks),
      .drop_pulse         (drop_pulse),
      .retire_pulse       (retire_pulse),
      .ctx_header         (ctx_header),
      .grant_valid        (grant_valid),
      .grant_slot         (grant_slot),
      .warp_ctx           (warp_ctx),
      .fpu_feed_valid     (fpu_feed_valid),
      .fpu_feed_ready     (fpu_feed_ready),
      .int_feed_valid     (int_feed_valid),
      .int_feed_ready     (int_feed_ready),
      .ctx_pstate         (ctx_pstate),
      .ctx_stop           (ctx_stop),
      .cfg_save_base      (cfg_save_base),
      .cs_preempt_req     (cs_preempt_req),
      .cs_resume_req      (cs_resume_req),
      .cs_save_done       (cs_save_done),
      .cs_save_bytes      (cs_save_bytes),
      .cs_resume_done     (cs_resume_done),
      .cs_ctx_busy        (cs_ctx_busy)
  );

  // Dispatch and warp table
  ceu_dispatch u_dispatch (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_dispatch_tvalid  (s_dispatch_tvalid),
      .s_dispatch_tready  (s_dispatch_tready),
      .s_dispatch_tdata   (s_dispatch_tdata),
      .s_dispatch_tlast   (s_dispatch_tlast),
      .m_done_tvalid      (m_done_tvalid),
      .m_done_tready      (m_done_tready),
      .m_done_tdata       (m_done_tdata),
      .cfg_quota_warps    (cfg_quota_warps),
      .cfg_quota_blocks   (cfg_quota_blocks),
      .ctx_state          (ctx_state),
      .ctx_drain_kill     (ctx_drain_kill),
      .rf_wr_valid        (rf_wr_valid[`CEU_RFW_DISPATCH+:`CEU_RFW_DISP_PORTS]),
      .rf_wr_ready        (rf_wr_ready[`CEU_RFW_DISPATCH+:`CEU_RFW_DISP_PORTS]),
      .rf_wr_bank         (rf_wr_bank[`CEU_RFW_DISPATCH*2+:`CEU_RFW_DISP_PORTS*2]),
      .rf_wr_row          (rf_wr_row[`CEU_RFW_DISPATCH*`CEU_ROW_W+:`CEU_RFW_DISP_PORTS*`CEU_ROW_W]),
      .rf_wr_data         (rf_wr_data[`CEU_RFW_DISPATCH*`CEU_VEC_W+:`CEU_RFW_DISP_PORTS*`CEU_VEC_W]),
      .rf_wr_mask         (rf_wr_mask[`CEU_RFW_DISPATCH*`CEU_CHANNELS+:`CEU_RFW_DISP_PORTS*`CEU_CHANNELS]),
      .launch_valid       (launch_valid),
      .launch_slot        (launch_slot),
      .launch_pc          (launch_pc),
      .launch_mask        (launch_mask),
      .warp_valid         (warp_valid),
      .warp_ctx           (warp_ctx),
      .warp_blocks        (warp_blocks),
      .warp_map           (warp_map),
      .bar_arrive_valid   (bar_arrive_valid),
      .bar_arrive_slot    (bar_arrive_slot),
      .bar_release        (bar_release),
      .exit_valid         (exit_valid),
      .exit_slot          (exit_slot),
      .sb_idle            (sb_idle),
      .free_valid         (free_valid),
      .free_slot          (free_slot),
      .ctx_live           (ctx_live),
      .ctx_header         (ctx_header),
      .ctx_headroom_warps (ctx_headroom_warps),
      .ctx_headroom_blocks(ctx_headroom_blocks),
      .drop_pulse         (drop_pulse),
      .retire_pulse       (retire_pulse),
      .fault_valid        (fault_valid[`CEU_FSRC_DISPATCH]),
      .fault_report       (fault_report[`CEU_FSRC_DISPATCH*`CEU_FREP_W+:`CEU_FREP_W]),
      .ret_valid          (ret_valid[`CEU_RET_DISPATCH]),
      .ret_bus            (ret_bus[`CEU_RET_DISPATCH*`CEU_RET_W+:`CEU_RET_W]),
      .ctx_pstate         (ctx_pstate),
      .bar_withdraw       (bar_withdraw),
      .cs_save_done       (cs_save_done),
      .warp_tag           (warp_tag),
      .warp_wg            (warp_wg),
      .disp_quiet         (disp_quiet),
      .launch_restore     (launch_restore),
      .rs_resv_valid      (rs_resv_valid),
      .rs_resv_ready      (rs_resv_ready),
      .rs_resv_ctx        (rs_resv_ctx),
      .rs_resv_warps      (rs_resv_warps),
      .rs_resv_blocks     (rs_resv_blocks),
      .rs_resv_whole      (rs_resv_whole),
      .rs_place_valid     (rs_place_valid),
      .rs_place_ready     (rs_place_ready),
      .rs_place_ctx       (rs_place_ctx),
      .rs_place_blocks    (rs_place_blocks),
      .rs_place_first     (rs_place_first),
      .rs_place_wg_warps  (rs_place_wg_warps),
      .rs_slot_valid      (rs_slot_valid),
      .rs_slot            (rs_slot),
      .rs_reg_valid       (rs_reg_valid),
      .rs_reg_ready       (rs_reg_ready),
      .rs_reg_slot        (rs_reg_slot),
      .rs_reg_index       (rs_reg_index),
      .rs_reg_data        (rs_reg_data),
      .rs_launch_valid    (rs_launch_valid),
      .rs_launch_ready    (rs_launch_ready),
      .rs_launch_slot     (rs_launch_slot),
      .rs_launch_pc       (rs_launch_pc),
      .rs_launch_mask     (rs_launch_mask),
      .rs_launch_tag      (rs_launch_tag)
  );

  // Instruction fetch
  ceu_ifetch #(
      .VARIANT(VARIANT)
  ) u_ifetch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .m_axi_ifetch_arvalid (m_axi_ifetch_arvalid),
      .m_axi_ifetch_arready (m_axi_ifetch_arready),
      .m_axi_ifetch_arid    (m_axi_ifetch_arid),
      .m_axi_ifetch_araddr  (m_axi_ifetch_araddr),
      .m_axi_ifetch_arlen   (m_axi_ifetch_arlen),
      .m_axi_ifetch_arsize  (m_axi_ifetch_arsize),
      .m_axi_ifetch_arburst (m_axi_ifetch_arburst),
      .m_axi_ifetch_arlock  (m_axi_ifetch_arlock),
      .m_axi_ifetch_arcache (m_axi_ifetch_arcache),
      .m_axi_ifetch_arprot  (m_axi_ifetch_arprot),
      .m_axi_ifetch_arqos   (m_axi_ifetch_arqos),
      .m_axi_ifetch_aruser  (m_axi_ifetch_aruser),
      .m_axi_ifetch_rvalid  (m_axi_ifetch_rvalid),
      .m_axi_ifetch_rready  (m_axi_ifetch_rready),
      .m_axi_ifetch_rid     (m_axi_ifetch_rid),
      .m_axi_ifetch_rdata   (m_axi_ifetch_rdata),
      .m_axi_ifetch_rresp   (m_axi_ifetch_rresp),
      .m_axi_ifetch_rlast   (m_axi_ifetch_rlast),
      .launch_valid         (launch_valid),
      .launch_slot          (launch_slot),
      .launch_pc            (launch_pc),
      .redirect_valid       (redirect_valid),
      .redirect_slot        (redirect_slot),
      .redirect_pc          (redirect_pc),
      .free_valid           (free_valid),
      .free_slot            (free_slot),
      .warp_valid           (warp_valid),
      .warp_ctx             (warp_ctx),
      .ctx_state            (ctx_state),
      .ibuf_count           (ibuf_count),
      .fetch_valid          (fetch_valid),
      .fetch_slot           (fetch_slot),
      .fetch_pc             (fetch_pc),
      .fetch_instr          (fetch_instr),
      .fetch_second         (fetch_second),
      .fetch_error          (fetch_error),
      .inval_req            (inval_req),
      .inval_busy           (ifetch_inval_busy),
      .ctx_busy             (ifetch_ctx_busy),
      .ctx_stop             (ctx_stop),
      .fetch_busy           (fetch_busy),
      .warp_pc              (warp_pc)
  );

  // Decode and instruction buffers
  ceu_decode #(
      .VARIANT(VARIANT)
  ) u_decode (
      .clk          (clk),
      .rst_n        (rst_n),
      .fetch_valid  (fetch_valid),
      .fetch_slot   (fetch_slot),
      .fetch_pc     (fetch_pc),
      .fetch_instr  (fetch_instr),
      .fetch_second (fetch_second),
      .fetch_error  (fetch_error),
      .launch_valid (launch_valid),
      .launch_slot  (launch_slot),
      .free_valid   (free_valid),
      .free_slot    (free_slot),
      .ibuf_count   (ibuf_count),
      .head_valid   (head_valid),
      .head_instr   (head_instr),
      .head_pc      (head_pc),
      .head_info    (head_info),
      .head_seq     (head_seq),
      .grant_valid  (grant_valid),
      .grant_slot   (grant_slot)
  );

  // Scoreboard
  ceu_scoreboard u_scoreboard (
      .clk             (clk),
      .rst_n           (rst_n),
      .head_valid      (head_valid),
      .head_instr      (head_instr),
      .head_info       (head_info),
      .warp_valid      (warp_valid),
      .warp_ctx        (warp_ctx),
      .ctx_state       (ctx_state),
      .launch_valid    (launch_valid),
      .launch_slot     (launch_slot),
      .grant_valid     (grant_valid),
      .grant_slot      (grant_slot),
      .free_id         (sb_free_id),
      .rel_valid       (rel_valid),
      .rel_slot        (rel_slot),
      .rel_id          (rel_id),
      .src_done_valid  (src_done_valid),
      .src_done_slot   (src_done_slot),
      .ctrl_done_valid (ctrl_done_valid),
      .ctrl_done_slot  (ctrl_done_slot),
      .mem_inc_valid   (mem_inc_valid),
      .mem_inc_slot    (mem_inc_slot),
      .mem_dec_valid   (mem_dec_valid),
      .mem_dec_slot    (mem_dec_slot),
      .fault_valid     (fault_valid),
      .fault_report    (fault_report),
      .req             (port_req),
      .head_kind       (head_kind),
      .idle            (sb_idle),
      .ctx_stop        (ctx_stop),
      .ctrl_hold       (ctrl_hold),
      .quiet           (sb_quiet)
  );

  // Arbiters
  // An ALU instruction that retires at issue never reaches the pipe, so its
  // charge is taken back from the port's count of queued pipe cycles
  wire [`CEU_RET_W-1:0] fpu_iss_word = ret_bus[`CEU_RET_FPU_ISS*`CEU_RET_W+:`CEU_RET_W];
  wire [`CEU_RET_W-1:0] int_iss_word = ret_bus[`CEU_RET_INT_ISS*`CEU_RET_W+:`CEU_RET_W];

  ceu_arbiter u_arb_fpu (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (port_req[`CEU_PORT_FPU*WARPS+:WARPS]),
      .hold         ({WARPS{1'b0}}),
      .kind         ({WARPS * 2{1'b0}}),
      .serial       ({WARPS{1'b0}}),
      .warp_ctx     (warp_ctx),
      .cfg_weight   (cfg_weight),
      .ctx_live     (ctx_live),
      .port_ready   (port_ready[`CEU_PORT_FPU]),
      .feed_valid   (fpu_feed_valid),
      .feed_ready   (fpu_feed_ready),
      .skip_valid   (ret_valid[`CEU_RET_FPU_ISS]),
      .skip_cycles  (fpu_iss_word[`CEU_RET_CHARGE]),
      .grant_valid  (grant_valid[`CEU_PORT_FPU]),
      .grant_slot   (grant_slot[`CEU_PORT_FPU*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .grant_ctx    (grant_ctx[`CEU_PORT_FPU*`CEU_CTX_W+:`CEU_CTX_W]),
      .grant_kind   (grant_kind[`CEU_PORT_FPU*2+:2]),
      .grant_ctx_onehot(grant_ctx_onehot[`CEU_PORT_FPU*CTXS+:CTXS]),
      .grant_onehot    (grant_onehot[`CEU_PORT_FPU*WARPS+:WARPS]),
      .charge_valid (charge_valid[`CEU_PORT_FPU]),
      .charge_cycles(charge_cycles[`CEU_PORT_FPU*5+:5])
  );

  ceu_arbiter u_arb_int (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (port_req[`CEU_PORT_INT*WARPS+:WARPS]),
      .hold         ({WARPS{1'b0}}),
      .kind         ({WARPS * 2{1'b0}}),
      .serial       ({WARPS{1'b0}}),
      .warp_ctx     (warp_ctx),
      .cfg_weight   (cfg_weight),
      .ctx_live     (ctx_live),
      .port_ready   (port_ready[`CEU_PORT_INT]),
      .feed_valid   (int_feed_valid),
      .feed_ready   (int_feed_ready),
      .skip_valid   (ret_valid[`CEU_RET_INT_ISS]),
      .skip_cycles  (int_iss_word[`CEU_RET_CHARGE]),
      .grant_valid  (grant_valid[`CEU_PORT_INT]),
      .grant_slot   (grant_slot[`CEU_PORT_INT*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .grant_ctx    (grant_ctx[`CEU_PORT_INT*`CEU_CTX_W+:`CEU_CTX_W]),
      .grant_kind   (grant_kind[`CEU_PORT_INT*2+:2]),
      .grant_ctx_onehot(grant_ctx_onehot[`CEU_PORT_INT*CTXS+:CTXS]),
      .grant_onehot    (grant_onehot[`CEU_PORT_INT*WARPS+:WARPS]),
      .charge_valid (charge_valid[`CEU_PORT_INT]),
      .charge_cycles(charge_cycles[`CEU_PORT_INT*5+:5])
  );

  // Hold load-store requests by the share rule and the destination holds
  localparam LSU_SLM_QUEUE = 2;
  localparam LSU_GLB_QUEUE = 8;

  wire [WARPS-1:0] lsu_hold;
  wire [WARPS-1:0] lsu_serial;
  wire glb_leave;
  wire slm_leave;
  wire sample_room;
  wire rt_room;

  wire [`CEU_RET_W-1:0] lsu_iss_word = ret_bus[`CEU_RET_LSU_ISS*`CEU_RET_W+:`CEU_RET_W];
  wire [`CEU_RET_W-1:0] lsu_agu_word = ret_bus[`CEU_RET_LSU_AGU*`CEU_RET_W+:`CEU_RET_W];
  wire [`CEU_RET_W-1:0] lsu_wb_word = ret_bus[`CEU_RET_LSU_WB*`CEU_RET_W+:`CEU_RET_W];
  wire [`CEU_RET_W-1:0] msg_word = ret_bus[`CEU_RET_MSG*`CEU_RET_W+:`CEU_RET_W];

  ceu_arbiter_share #(
      .SLM_CREDITS(LSU_SLM_QUEUE + 1),
      .GLB_CREDITS(LSU_GLB_QUEUE)
  ) u_share_lsu (
      .clk             (clk),
      .rst_n           (rst_n),
      .req             (port_req[`CEU_PORT_LSU*WARPS+:WARPS]),
      .warp_ctx        (warp_ctx),
      .head_instr      (head_instr),
      .cfg_weight      (cfg_weight),
      .grant_valid     (grant_valid[`CEU_PORT_LSU]),
      .grant_slot      (grant_slot[`CEU_PORT_LSU*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .grant_ctx_onehot(grant_ctx_onehot[`CEU_PORT_LSU*CTXS+:CTXS]),
      .grant_onehot    (grant_onehot[`CEU_PORT_LSU*WARPS+:WARPS]),
      .grant_kind      (grant_kind[`CEU_PORT_LSU*2+:2]),
      .done_valid      ({
        ret_valid[`CEU_RET_MSG],
        ret_valid[`CEU_RET_LSU_WB],
        ret_valid[`CEU_RET_LSU_AGU],
        ret_valid[`CEU_RET_LSU_ISS]
      }),
      .done_part       ({msg_word[`CEU_RET_PART], lsu_wb_word[`CEU_RET_PART], 2'b00}),
      .done_ctx        ({
        msg_word[`CEU_RET_CTX],
        lsu_wb_word[`CEU_RET_CTX],
        lsu_agu_word[`CEU_RET_CTX],
        lsu_iss_word[`CEU_RET_CTX]
      }),
      .issue_drop_valid(ret_valid[`CEU_RET_LSU_ISS]),
      .issue_drop_slot (lsu_iss_word[`CEU_RET_SLOT]),
      .agu_drop_valid  (ret_valid[`CEU_RET_LSU_AGU]),
      .agu_drop_slot   (lsu_agu_word[`CEU_RET_SLOT]),
      .msg_take_valid  (src_done_valid[`CEU_SD_MSG]),
      .msg_take_slot   (src_done_slot[`CEU_SD_MSG*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .glb_leave       (glb_leave),
      .slm_leave       (slm_leave),
      .sample_room     (sample_room),
      .rt_room         (rt_room),
      .sample_full     (msg_slot_full),
      .warp_hold       (lsu_hold),
      .serial          (lsu_serial)
  );

  ceu_arbiter u_arb_lsu (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (port_req[`CEU_PORT_LSU*WARPS+:WARPS]),
      .hold         (lsu_hold),
      .kind         (head_kind),
      .serial       (lsu_serial),
      .warp_ctx     (warp_ctx),
      .cfg_weight   (cfg_weight),
      .ctx_live     (ctx_live),
      .port_ready   (port_ready[`CEU_PORT_LSU]),
      .feed_valid   (1'b0),
      .feed_ready   (1'b0),
      .skip_valid   (1'b0),
      .skip_cycles  (5'd0),
      .grant_valid  (grant_valid[`CEU_PORT_LSU]),
      .grant_slot   (grant_slot[`CEU_PORT_LSU*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .grant_ctx    (grant_ctx[`CEU_PORT_LSU*`CEU_CTX_W+:`CEU_CTX_W]),
      .grant_kind   (grant_kind[`CEU_PORT_LSU*2+:2]),
      .grant_ctx_onehot(grant_ctx_onehot[`CEU_PORT_LSU*CTXS+:CTXS]),
      .grant_onehot    (grant_onehot[`CEU_PORT_LSU*WARPS+:WARPS]),
      .charge_valid (charge_valid[`CEU_PORT_LSU]),
      .charge_cycles(charge_cycles[`CEU_PORT_LSU*5+:5])
  );

  // Control instructions are charged only the cycle of their grant
  ceu_arbiter u_arb_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (port_req[`CEU_PORT_CTRL*WARPS+:WARPS]),
      .hold         ({WARPS{1'b0}}),
      .kind         ({WARPS * 2{1'b0}}),
      .serial       ({WARPS{1'b0}}),
      .warp_ctx     (warp_ctx),
      .cfg_weight   (cfg_weight),
      .ctx_live     (ctx_live),
      .port_ready   (port_ready[`CEU_PORT_CTRL]),
      .feed_valid   (1'b0),
      .feed_ready   (1'b0),
      .skip_valid   (1'b0),
      .skip_cycles  (5'd0),
      .grant_valid  (grant_valid[`CEU_PORT_CTRL]),
      .grant_slot   (grant_slot[`CEU_PORT_CTRL*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .grant_ctx    (grant_ctx[`CEU_PORT_CTRL*`CEU_CTX_W+:`CEU_CTX_W]),
      .grant_kind   (grant_kind[`CEU_PORT_CTRL*2+:2]),
      .grant_ctx_onehot(grant_ctx_onehot[`CEU_PORT_CTRL*CTXS+:CTXS]),
      .grant_onehot    (grant_onehot[`CEU_PORT_CTRL*WARPS+:WARPS]),
      .charge_valid (charge_valid[`CEU_PORT_CTRL]),
      .charge_cycles(charge_cycles[`CEU_PORT_CTRL*5+:5])
  );

  assign charge_valid[`CEU_PORT_CTRL] = 1'b0;
  assign charge_cycles[`CEU_PORT_CTRL*5+:5] = 5'd1;
  assign port_ready[`CEU_PORT_CTRL] = 1'b1;

  // Issue stages
  ceu_issue #(
      .PORT(`CEU_PORT_FPU)
  ) u_issue_fpu (
      .clk            (clk),
      .rst_n          (rst_n),
      .grant_valid    (grant_valid[`CEU_PORT_FPU]),
      .grant_slot     (grant_slot[`CEU_PORT_FPU*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .port_ready     (port_ready[`CEU_PORT_FPU]),
      .head_instr     (head_instr),
      .head_pc        (head_pc),
      .head_info      (head_info),
      .head_seq       (head_seq),
      .free_id        (sb_free_id),
      .active_mask    (active_mask),
      .pred_file      (pred_file),
      .warp_ctx       (warp_ctx),
      .warp_blocks    (warp_blocks),
      .warp_map       (warp_map),
      .cfg_mode       (cfg_mode),
      .charge_valid   (charge_valid[`CEU_PORT_FPU]),
      .charge_cycles  (charge_cycles[`CEU_PORT_FPU*5+:5]),
      .iss_valid      (fpu_iss_valid),
      .iss_ready      (fpu_iss_ready),
      .iss_bus        (fpu_iss_bus),
      .rel_valid      (rel_valid[`CEU_REL_FPU_ISS]),
      .rel_slot       (rel_slot[`CEU_REL_FPU_ISS*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .rel_id         (rel_id[`CEU_REL_FPU_ISS*`CEU_SB_ID_W+:`CEU_SB_ID_W]),
      .src_done_valid (src_done_valid[`CEU_SD_FPU_ISS]),
      .src_done_slot  (src_done_slot[`CEU_SD_FPU_ISS*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .fault_valid    (fault_valid[`CEU_FSRC_FPU_ISS]),
      .fault_report   (fault_report[`CEU_FSRC_FPU_ISS*`CEU_FREP_W+:`CEU_FREP_W]),
      .ret_valid      (ret_valid[`CEU_RET_FPU_ISS]),
      .ret_bus        (ret_bus[`CEU_RET_FPU_ISS*`CEU_RET_W+:`CEU_RET_W])
  );

  ceu_issue #(
      .PORT(`CEU_PORT_INT)
  ) u_issue_int (
      .clk            (clk),
      .rst_n          (rst_n),
      .grant_valid    (grant_valid[`CEU_PORT_INT]),
      .grant_slot     (grant_slot[`CEU_PORT_INT*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .port_ready     (port_ready[`CEU_PORT_INT]),
      .head_instr     (head_instr),
      .head_pc        (head_pc),
      .head_info      (head_info),
      .head_seq       (head_seq),
      .free_id        (sb_free_id),
      .active_mask    (active_mask),
      .pred_file      (pred_file),
      .warp_ctx       (warp_ctx),
      .warp_blocks    (warp_blocks),
      .warp_map       (warp_map),
      .cfg_mode       (cfg_mode),
      .charge_valid   (charge_valid[`CEU_PORT_INT]),
      .charge_cycles  (charge_cycles[`CEU_PORT_INT*5+:5]),
      .iss_valid      (int_iss_valid),
      .iss_ready      (int_iss_ready),
      .iss_bus        (int_iss_bus),
      .rel_valid      (rel_valid[`CEU_REL_INT_ISS]),
      .rel_slot       (rel_slot[`CEU_REL_INT_ISS*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .rel_id         (rel_id[`CEU_REL_INT_ISS*`CEU_SB_ID_W+:`CEU_SB_ID_W]),
      .src_done_valid (src_done_valid[`CEU_SD_INT_ISS]),
      .src_done_slot  (src_done_slot[`CEU_SD_INT_ISS*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .fault_valid    (fault_valid[`CEU_FSRC_INT_ISS]),
      .fault_report   (fault_report[`CEU_FSRC_INT_ISS*`CEU_FREP_W+:`CEU_FREP_W]),
      .ret_valid      (ret_valid[`CEU_RET_INT_ISS]),
      .ret_bus        (ret_bus[`CEU_RET_INT_ISS*`CEU_RET_W+:`CEU_RET_W])
  );

  ceu_issue #(
      .PORT(`CEU_PORT_LSU)
  ) u_issue_lsu (
      .clk            (clk),
      .rst_n          (rst_n),
      .grant_valid    (grant_valid[`CEU_PORT_LSU]),
      .grant_slot     (grant_slot[`CEU_PORT_LSU*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .port_ready     (port_ready[`CEU_PORT_LSU]),
      .head_instr     (head_instr),
      .head_pc        (head_pc),
      .head_info      (head_info),
      .head_seq       (head_seq),
      .free_id        (sb_free_id),
      .active_mask    (active_mask),
      .pred_file      (pred_file),
      .warp_ctx       (warp_ctx),
      .warp_blocks    (warp_blocks),
      .warp_map       (warp_map),
      .cfg_mode       (cfg_mode),
      .charge_valid   (charge_valid[`CEU_PORT_LSU]),
      .charge_cycles  (charge_cycles[`CEU_PORT_LSU*5+:5]),
      .iss_valid      (lsu_iss_valid),
      .iss_ready      (lsu_iss_ready),
      .iss_bus        (lsu_iss_bus),
      .rel_valid      (rel_valid[`CEU_REL_LSU_ISS]),
      .rel_slot       (rel_slot[`CEU_REL_LSU_ISS*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .rel_id         (rel_id[`CEU_REL_LSU_ISS*`CEU_SB_ID_W+:`CEU_SB_ID_W]),
      .src_done_valid (src_done_valid[`CEU_SD_LSU_ISS]),
      .src_done_slot  (src_done_slot[`CEU_SD_LSU_ISS*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .fault_valid    (fault_valid[`CEU_FSRC_LSU_ISS]),
      .fault_report   (fault_report[`CEU_FSRC_LSU_ISS*`CEU_FREP_W+:`CEU_FREP_W]),
      .ret_valid      (ret_valid[`CEU_RET_LSU_ISS]),
      .ret_bus        (ret_bus[`CEU_RET_LSU_ISS*`CEU_RET_W+:`CEU_RET_W])
  );

  // SIMT control
  ceu_simt u_simt (
      .clk              (clk),
      .rst_n            (rst_n),
      .launch_valid     (launch_valid),
      .launch_slot      (launch_slot),
      .launch_mask      (launch_mask),
      .grant_valid      (grant_valid[`CEU_PORT_CTRL]),
      .grant_slot       (grant_slot[`CEU_PORT_CTRL*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .head_instr       (head_instr),
      .head_pc          (head_pc),
      .head_info        (head_info),
      .head_seq         (head_seq),
      .warp_ctx         (warp_ctx),
      .active_mask      (active_mask),
      .pred_file        (pred_file),
      .pw_valid         (pw_valid),
      .pw_slot          (pw_slot),
      .pw_preg          (pw_preg),
      .pw_mask          (pw_mask),
      .pw_value         (pw_value),
      .redirect_valid   (redirect_valid),
      .redirect_slot    (redirect_slot),
      .redirect_pc      (redirect_pc),
      .ctrl_done_valid  (ctrl_done_valid),
      .ctrl_done_slot   (ctrl_done_slot),
      .bar_arrive_valid (bar_arrive_valid),
      .bar_arrive_slot  (bar_arrive_slot),
      .bar_release      (bar_release),
      .exit_valid       (exit_valid),
      .exit_slot        (exit_slot),
      .fault_valid      (fault_valid[`CEU_FSRC_SIMT]),
      .fault_report     (fault_report[`CEU_FSRC_SIMT*`CEU_FREP_W+:`CEU_FREP_W]),
      .ret_valid        (ret_valid[`CEU_RET_CTRL]),
      .ret_bus          (ret_bus[`CEU_RET_CTRL*`CEU_RET_W+:`CEU_RET_W]),
      .launch_restore   (launch_restore),
      .bar_wait         (bar_wait),
      .ctrl_hold        (ctrl_hold),
      .st_rd_valid      (st_rd_valid),
      .st_rd_ready      (st_rd_ready),
      .st_rd_slot       (st_rd_slot),
      .st_rd_done       (st_rd_done),
      .st_active        (st_active),
      .st_preds         (st_preds),
      .st_depth         (st_depth),
      .st_loop          (st_loop),
      .st_else          (st_else),
      .st_entry         (st_entry),
      .st_other         (st_other),
      .st_bar           (st_bar),
      .st_bar_pc        (st_bar_pc),
      .st_ld_valid      (st_ld_valid),
      .st_ld_ready      (st_ld_ready),
      .st_ld_slot       (st_ld_slot),
      .st_ld_preds      (st_ld_preds),
      .st_ld_depth      (st_ld_depth),
      .st_ld_loop       (st_ld_loop),
      .st_ld_else       (st_ld_else),
      .st_ld_entry      (st_ld_entry),
      .st_ld_other      (st_ld_other)
  );

  // Operand collectors
  ceu_opcoll u_opcoll (
      .clk              (clk),
      .rst_n            (rst_n),
      .fpu_iss_valid    (fpu_iss_valid),
      .fpu_iss_ready    (fpu_iss_ready),
      .fpu_iss_bus      (fpu_iss_bus),
      .int_iss_valid    (int_iss_valid),
      .int_iss_ready    (int_iss_ready),
      .int_iss_bus      (int_iss_bus),
      .lsu_iss_valid    (lsu_iss_valid),
      .lsu_iss_ready    (lsu_iss_ready),
      .lsu_iss_bus      (lsu_iss_bus),
      .lsu_coll_valid   (lsu_coll_valid),
      .lsu_coll_ready   (lsu_coll_ready),
      .msg_coll_valid   (msg_in_valid),
      .msg_coll_ready   (msg_in_ready),
      .lsu_coll_bus     (lsu_coll_bus),
      .lsu_coll_src     (lsu_coll_src),
      .rd_req           (rf_rd_req),
      .rd_row           (rf_rd_row),
      .rd_gnt           (rf_rd_gnt),
      .rd_data          (rf_rd_data),
      .fpu_feed_valid   (fpu_feed_valid),
      .fpu_feed_ready   (fpu_feed_ready),
      .fpu_feed_op      (fpu_feed_op),
      .fpu_feed_lane_en (fpu_feed_lane_en),
      .fpu_feed_a       (fpu_feed_a),
      .fpu_feed_b       (fpu_feed_b),
      .fpu_feed_c       (fpu_feed_c),
      .fpu_feed_tag     (fpu_feed_tag),
      .int_feed_valid   (int_feed_valid),
      .int_feed_ready   (int_feed_ready),
      .int_feed_op      (int_feed_op),
      .int_feed_lane_en (int_feed_lane_en),
      .int_feed_a       (int_feed_a),
      .int_feed_b       (int_feed_b),
      .int_feed_c       (int_feed_c),
      .int_feed_pred    (int_feed_pred),
      .int_feed_tag     (int_feed_tag),
      .fpu_alloc_valid  (fpu_alloc_valid),
      .fpu_alloc_buf    (fpu_alloc_buf),
      .fpu_alloc_bus    (fpu_alloc_bus),
      .fpu_buf_free     (fpu_buf_free),
      .int_alloc_valid  (int_alloc_valid),
      .int_alloc_buf    (int_alloc_buf),
      .int_alloc_bus    (int_alloc_bus),
      .int_buf_free     (int_buf_free),
      .fpu_src_done_valid (src_done_valid[`CEU_SD_FPU_COLL]),
      .fpu_src_done_slot  (src_done_slot[`CEU_SD_FPU_COLL*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .int_src_done_valid (src_done_valid[`CEU_SD_INT_COLL]),
      .int_src_done_slot  (src_done_slot[`CEU_SD_INT_COLL*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .sv_rd_req        (sv_rd_req),
      .sv_rd_bank       (sv_rd_bank)
  );


  // Register file
  ceu_regfile u_regfile (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (rf_wr_valid),
      .wr_ready    (rf_wr_ready),
      .wr_bank     (rf_wr_bank),
      .wr_row      (rf_wr_row),
      .wr_data     (rf_wr_data),
      .wr_mask     (rf_wr_mask),
      .rd_req      (rf_rd_req),
      .rd_row      (rf_rd_row),
      .rd_gnt      (rf_rd_gnt),
      .rd_data     (rf_rd_data),
      .sv_rd_req   (sv_rd_req),
      .sv_rd_bank  (sv_rd_bank),
      .sv_rd_row   (sv_rd_row)
  );

  // FPU pipe
  ceu_fpu #(
      .VARIANT(VARIANT)
  ) u_fpu (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (fpu_feed_valid),
      .in_ready    (fpu_feed_ready),
      .in_op       (fpu_feed_op),
      .in_lane_en  (fpu_feed_lane_en),
      .in_a        (fpu_feed_a),
      .in_b        (fpu_feed_b),
      .in_c        (fpu_feed_c),
      .in_tag      (fpu_feed_tag),
      .out_valid   (fpu_res_valid),
      .out_lane_en (fpu_res_lane_en),
      .out_data    (fpu_res_data),
      .out_tag     (fpu_res_tag)
  );

  // Integer and SFU pipe
  ceu_ipu u_ipu (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (int_feed_valid),
      .in_ready    (int_feed_ready),
      .in_op       (int_feed_op),
      .in_lane_en  (int_feed_lane_en),
      .in_a        (int_feed_a),
      .in_b        (int_feed_b),
      .in_c        (int_feed_c),
      .in_pred     (int_feed_pred),
      .in_tag      (int_feed_tag),
      .out_valid   (int_res_valid),
      .out_lane_en (int_res_lane_en),
      .out_data    (int_res_data),
      .out_tag     (int_res_tag)
  );

  // Writeback
  ceu_wb #(
      .PORT(`CEU_PORT_FPU)
  ) u_wb_fpu (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (fpu_alloc_valid),
      .alloc_buf   (fpu_alloc_buf),
      .alloc_bus   (fpu_alloc_bus),
      .buf_free    (fpu_buf_free),
      .res_valid   (fpu_res_valid),
      .res_lane_en (fpu_res_lane_en),
      .res_data    (fpu_res_data),
      .res_tag     (fpu_res_tag),
      .rf_wr_valid (rf_wr_valid[`CEU_RFW_FPU]),
      .rf_wr_ready (rf_wr_ready[`CEU_RFW_FPU]),
      .rf_wr_bank  (rf_wr_bank[`CEU_RFW_FPU*2+:2]),
      .rf_wr_row   (rf_wr_row[`CEU_RFW_FPU*`CEU_ROW_W+:`CEU_ROW_W]),
      .rf_wr_data  (rf_wr_data[`CEU_RFW_FPU*`CEU_VEC_W+:`CEU_VEC_W]),
      .rf_wr_mask  (rf_wr_mask[`CEU_RFW_FPU*`CEU_CHANNELS+:`CEU_CHANNELS]),
      .pw_valid    (pw_valid[`CEU_PW_FPU]),
      .pw_slot     (pw_slot[`CEU_PW_FPU*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .pw_preg     (pw_preg[`CEU_PW_FPU*2+:2]),
      .pw_mask     (pw_mask[`CEU_PW_FPU*`CEU_CHANNELS+:`CEU_CHANNELS]),
      .pw_value    (pw_value[`CEU_PW_FPU*`CEU_CHANNELS+:`CEU_CHANNELS]),
      .rel_valid   (rel_valid[`CEU_REL_FPU_WB]),
      .rel_slot    (rel_slot[`CEU_REL_FPU_WB*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .rel_id      (rel_id[`CEU_REL_FPU_WB*`CEU_SB_ID_W+:`CEU_SB_ID_W]),
      .ret_valid   (ret_valid[`CEU_RET_FPU_WB]),
      .ret_bus     (ret_bus[`CEU_RET_FPU_WB*`CEU_RET_W+:`CEU_RET_W])
  );

  ceu_wb #(
      .PORT(`CEU_PORT_INT)
  ) u_wb_int (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (int_alloc_valid),
      .alloc_buf   (int_alloc_buf),
      .alloc_bus   (int_alloc_bus),
      .buf_free    (int_buf_free),
      .res_valid   (int_res_valid),
      .res_lane_en (int_res_lane_en),
      .res_data    (int_res_data),
      .res_tag     (int_res_tag),
      .rf_wr_valid (rf_wr_valid[`CEU_RFW_INT]),
      .rf_wr_ready (rf_wr_ready[`CEU_RFW_INT]),
      .rf_wr_bank  (rf_wr_bank[`CEU_RFW_INT*2+:2]),
      .rf_wr_row   (rf_wr_row[`CEU_RFW_INT*`CEU_ROW_W+:`CEU_ROW_W]),
      .rf_wr_data  (rf_wr_data[`CEU_RFW_INT*`CEU_VEC_W+:`CEU_VEC_W]),
      .rf_wr_mask  (rf_wr_mask[`CEU_RFW_INT*`CEU_CHANNELS+:`CEU_CHANNELS]),
      .pw_valid    (pw_valid[`CEU_PW_INT]),
      .pw_slot     (pw_slot[`CEU_PW_INT*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .pw_preg     (pw_preg[`CEU_PW_INT*2+:2]),
      .pw_mask     (pw_mask[`CEU_PW_INT*`CEU_CHANNELS+:`CEU_CHANNELS]),
      .pw_value    (pw_value[`CEU_PW_INT*`CEU_CHANNELS+:`CEU_CHANNELS]),
      .rel_valid   (rel_valid[`CEU_REL_INT_WB]),
      .rel_slot    (rel_slot[`CEU_REL_INT_WB*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .rel_id      (rel_id[`CEU_REL_INT_WB*`CEU_SB_ID_W+:`CEU_SB_ID_W]),
      .ret_valid   (ret_valid[`CEU_RET_INT_WB]),
      .ret_bus     (ret_bus[`CEU_RET_INT_WB*`CEU_RET_W+:`CEU_RET_W])
  );

  // Load-store unit
  ceu_lsu #(
      .GLB_QUEUE(LSU_GLB_QUEUE),
      .SLM_QUEUE(LSU_SLM_QUEUE)
  ) u_lsu (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (lsu_coll_valid),
      .in_ready          (lsu_coll_ready),
      .in_bus            (lsu_coll_bus),
      .in_src            (lsu_coll_src),
      .cfg_slm_base      (cfg_slm_base),
      .cfg_slm_limit     (cfg_slm_limit),
      .cfg_retry_limit   (cfg_retry_limit),
      .ctx_state         (ctx_state),
      .inval_req         (inval_req),
      .lsu_inval_busy    (lsu_inval_busy),
      .slm_zero_req      (slm_zero_req),
      .slm_zero_busy     (slm_zero_busy),
      .lsu_ctx_busy      (lsu_ctx_busy),
      .glb_leave         (glb_leave),
      .slm_leave         (slm_leave),
      .mem_inc_valid     (mem_inc_valid),
      .mem_inc_slot      (mem_inc_slot),
      .mem_dec_valid     (mem_dec_valid),
      .mem_dec_slot      (mem_dec_slot),
      .src_done_valid    (src_done_valid[`CEU_SD_LSU_COLL]),
      .src_done_slot     (src_done_slot[`CEU_SD_LSU_COLL*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .agu_rel_valid     (rel_valid[`CEU_REL_LSU_AGU]),
      .agu_rel_slot      (rel_slot[`CEU_REL_LSU_AGU*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .agu_rel_id        (rel_id[`CEU_REL_LSU_AGU*`CEU_SB_ID_W+:`CEU_SB_ID_W]),
      .wb_rel_valid      (rel_valid[`CEU_REL_LSU_WB]),
      .wb_rel_slot       (rel_slot[`CEU_REL_LSU_WB*`CEU_SLOT_W+:`CEU_SLOT_W]),
      .wb_rel_id         (rel_id[`CEU_REL_LSU_WB*`CEU_SB_ID_W+:`CEU_SB_ID_W]),
      .rf_wr_valid       (rf_wr_valid[`CEU_RFW_LSU]),
      .rf_wr_ready       (rf_wr_ready[`CEU_RFW_LSU]),
      .rf_wr_bank        (rf_wr_bank[`CEU_RFW_LSU*2+:2]),
      .rf_wr_row         (rf_wr_row[`CEU_RFW_LSU*`CEU_ROW_W+:`CEU_ROW_W]),
      .rf_wr_data        (rf_wr_data[`CEU_RFW_LSU*`CEU_VEC_W+:`CEU_VEC_W]),
      .rf_wr_mask        (rf_wr_mask[`CEU_RFW_LSU*`CEU_CHANNELS+:`CEU_CHANNELS]),
      .agu_fault_valid   (fault_valid[`CEU_FSRC_LSU_AGU]),
      .agu_fault_report  (fault_report[`CEU_FSRC_LSU_AGU*`CEU_FREP_W+:`CEU_FREP_W]),
      .fault_valid       (fault_valid[`CEU_FSRC_LSU]),
      .fault_report      (fault_report[`CEU_FSRC_LSU*`CEU_FREP_W+:`CEU_FREP_W]),
      .agu_ret_valid     (ret_valid[`CEU_RET_LSU_AGU]),
      .agu_ret_bus       (ret_bus[`CEU_RET_LSU_AGU*`CEU_RET_W+:`CEU_RET_W]),
      .wb_ret_valid      (ret_valid[`CEU_RET_LSU_WB]),
      .wb_ret_bus        (ret_bus[`CEU_RET_LSU_WB*`CEU_RET_W+:`CEU_RET_W]),
      .m_axi_mem_awvalid (m_axi_mem_awvalid),
      .m_axi_mem_awready (m_axi_mem_awready),
      .m_axi_mem_awid    (m_axi_mem_awid),
      .m_axi_mem_awaddr  (m_axi_mem_awaddr),
      .m_axi_mem_awlen   (m_axi_mem_awlen),
      .m_axi_mem_awsize  (m_axi_mem_awsize),
      .m_axi_mem_awburst (m_axi_mem_awburst),
      .m_axi_mem_awlock  (m_axi_mem_awlock),
      .m_axi_mem_awcache (m_axi_mem_awcache),
      .m_axi_mem_awprot  (m_axi_mem_awprot),
      .m_axi_mem_awqos   (m_axi_mem_awqos),
      .m_axi_mem_awuser  (m_axi_mem_awuser),
      .m_axi_mem_wvalid  (m_axi_mem_wvalid),
      .m_axi_mem_wready  (m_axi_mem_wready),
      .m_axi_mem_wdata   (m_axi_mem_wdata),
      .m_axi_mem_wstrb   (m_axi_mem_wstrb),
      .m_axi_mem_wlast   (m_axi_mem_wlast),
      .m_axi_mem_bvalid  (m_axi_mem_bvalid),
      .m_axi_mem_bready  (m_axi_mem_bready),
      .m_axi_mem_bid     (m_axi_mem_bid),
      .m_axi_mem_bresp   (m_axi_mem_bresp),
      .m_axi_mem_arvalid (m_axi_mem_arvalid),
      .m_axi_mem_arready (m_axi_mem_arready),
      .m_axi_mem_arid    (m_axi_mem_arid),
      .m_axi_mem_araddr  (m_axi_mem_araddr),
      .m_axi_mem_arlen   (m_axi_mem_arlen),
      .m_axi_mem_arsize  (m_axi_mem_arsize),
      .m_axi_mem_arburst (m_axi_mem_arburst),
      .m_axi_mem_arlock  (m_axi_mem_arlock),
      .m_axi_mem_arcache (m_axi_mem_arcache),
      .m_axi_mem_arprot  (m_axi_mem_arprot),
      .m_axi_mem_arqos   (m_axi_mem_arqos),
      .m_axi_mem_aruser  (m_axi_mem_aruser),
      .m_axi_mem_rvalid  (m_axi_mem_rvalid),
      .m_axi_mem_rready  (m_axi_mem_rready),
      .m_axi_mem_rid     (m_axi_mem_rid),
      .m_axi_mem_rdata   (m_axi_mem_rdata),
      .m_axi_mem_rresp   (m_axi_mem_rresp),
      .m_axi_mem_rlast   (m_axi_mem_rlast),
      .cs_rd_cmd_valid   (cs_rd_cmd_valid),
      .cs_rd_cmd_ready   (cs_rd_cmd_ready),
      .cs_rd_cmd_tag     (cs_rd_cmd_tag),
      .cs_rd_cmd_addr    (cs_rd_cmd_addr),
      .cs_rd_cmd_pair    (cs_rd_cmd_pair),
      .cs_rd_cmd_ctx     (cs_rd_cmd_ctx),
      .cs_rd_rsp_valid   (cs_rd_rsp_valid),
      .cs_rd_rsp_tag     (cs_rd_rsp_tag),
      .cs_rd_rsp_half    (cs_rd_rsp_half),
      .cs_rd_rsp_data    (cs_rd_rsp_data),
      .cs_rd_rsp_resp    (cs_rd_rsp_resp),
      .cs_wr_cmd_valid   (cs_wr_cmd_valid),
      .cs_wr_cmd_ready   (cs_wr_cmd_ready),
      .cs_wr_cmd_tag     (cs_wr_cmd_tag),
      .cs_wr_cmd_addr    (cs_wr_cmd_addr),
      .cs_wr_cmd_data    (cs_wr_cmd_data),
      .cs_wr_cmd_ctx     (cs_wr_cmd_ctx),
      .cs_wr_rsp_valid   (cs_wr_rsp_valid),
      .cs_wr_rsp_tag     (cs_wr_rsp_tag),
      .cs_wr_rsp_resp    (cs_wr_rsp_resp)
  );

  // Context save engine
  ceu_ctxsave u_ctxsave (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx_pstate        (ctx_pstate),
      .cfg_save_base     (cfg_save_base),
      .cfg_quota_warps   (cfg_quota_warps),
      .cfg_quota_blocks  (cfg_quota_blocks),
      .cs_preempt_req    (cs_preempt_req),
      .cs_resume_req     (cs_resume_req),
      .cs_save_done      (cs_save_done),
      .cs_save_bytes     (cs_save_bytes),
      .cs_resume_done    (cs_resume_done),
      .cs_ctx_busy       (cs_ctx_busy),
      .fault_valid       (fault_valid[`CEU_FSRC_CTXSAVE]),
      .fault_report      (fault_report[`CEU_FSRC_CTXSAVE*`CEU_FREP_W+:`CEU_FREP_W]),
      .sb_idle           (sb_idle),
      .sb_quiet          (sb_quiet),
      .bar_wait          (bar_wait),
      .lsu_ctx_busy      (lsu_ctx_busy),
      .msg_ctx_busy      (msg_ctx_busy),
      .fetch_busy        (fetch_busy),
      .disp_quiet        (disp_quiet),
      .bar_withdraw      (bar_withdraw),
      .warp_valid        (warp_valid),
      .warp_ctx          (warp_ctx),
      .warp_blocks       (warp_blocks),
      .warp_map          (warp_map),
      .warp_tag          (warp_tag),
      .warp_wg           (warp_wg),
      .head_valid        (head_valid),
      .head_pc           (head_pc),
      .warp_pc           (warp_pc),
      .st_rd_valid       (st_rd_valid),
      .st_rd_ready       (st_rd_ready),
      .st_rd_slot        (st_rd_slot),
      .st_rd_done        (st_rd_done),
      .st_active         (st_active),
      .st_preds          (st_preds),
      .st_depth          (st_depth),
      .st_loop           (st_loop),
      .st_else           (st_else),
      .st_entry          (st_entry),
      .st_other          (st_other),
      .st_bar            (st_bar),
      .st_bar_pc         (st_bar_pc),
      .st_ld_valid       (st_ld_valid),
      .st_ld_ready       (st_ld_ready),
      .st_ld_slot        (st_ld_slot),
      .st_ld_preds       (st_ld_preds),
      .st_ld_depth       (st_ld_depth),
      .st_ld_loop        (st_ld_loop),
      .st_ld_else        (st_ld_else),
      .st_ld_entry       (st_ld_entry),
      .st_ld_other       (st_ld_other),
      .sv_rd_req         (sv_rd_req),
      .sv_rd_bank        (sv_rd_bank),
      .sv_rd_row         (sv_rd_row),
      .rf_rd_gnt         (rf_rd_gnt),
      .rf_rd_data        (rf_rd_data),
      .cs_rd_cmd_valid   (cs_rd_cmd_valid),
      .cs_rd_cmd_ready   (cs_rd_cmd_ready),
      .cs_rd_cmd_tag     (cs_rd_cmd_tag),
      .cs_rd_cmd_addr    (cs_rd_cmd_addr),
      .cs_rd_cmd_pair    (cs_rd_cmd_pair),
      .cs_rd_cmd_ctx     (cs_rd_cmd_ctx),
      .cs_rd_rsp_valid   (cs_rd_rsp_valid),
      .cs_rd_rsp_tag     (cs_rd_rsp_tag),
      .cs_rd_rsp_half    (cs_rd_rsp_half),
      .cs_rd_rsp_data    (cs_rd_rsp_data),
      .cs_rd_rsp_resp    (cs_rd_rsp_resp),
      .cs_wr_cmd_valid   (cs_wr_cmd_valid),
      .cs_wr_cmd_ready   (cs_wr_cmd_ready),
      .cs_wr_cmd_tag     (cs_wr_cmd_tag),
      .cs_wr_cmd_addr    (cs_wr_cmd_addr),
      .cs_wr_cmd_data    (cs_wr_cmd_data),
      .cs_wr_cmd_ctx     (cs_wr_cmd_ctx),
      .cs_wr_rsp_valid   (cs_wr_rsp_valid),
      .cs_wr_rsp_tag     (cs_wr_rsp_tag),
      .cs_wr_rsp_resp    (cs_wr_rsp_resp),
      .rs_resv_valid     (rs_resv_valid),
      .rs_resv_ready     (rs_resv_ready),
      .rs_resv_ctx       (rs_resv_ctx),
      .rs_resv_warps     (rs_resv_warps),
      .rs_resv_blocks    (rs_resv_blocks),
      .rs_resv_whole     (rs_resv_whole),
      .rs_place_valid    (rs_place_valid),
      .rs_place_ready    (rs_place_ready),
      .rs_place_ctx      (rs_place_ctx),
      .rs_place_blocks   (rs_place_blocks),
      .rs_place_first    (rs_place_first),
      .rs_place_wg_warps (rs_place_wg_warps),
      .rs_slot_valid     (rs_slot_valid),
      .rs_slot           (rs_slot),
      .rs_reg_valid      (rs_reg_valid),
      .rs_reg_ready      (rs_reg_ready),
      .rs_reg_slot       (rs_reg_slot),
      .rs_reg_index      (rs_reg_index),
      .rs_reg_data       (rs_reg_data),
      .rs_launch_valid   (rs_launch_valid),
      .rs_launch_ready   (rs_launch_ready),
      .rs_launch_slot    (rs_launch_slot),
      .rs_launch_pc      (rs_launch_pc),
      .rs_launch_mask    (rs_launch_mask),
      .rs_launch_tag     (rs_launch_tag)
  );

  // Message unit on the graphics variant only
  generate
    if (VARIANT == `CEU_VARIANT_G) begin : g_msg
      ceu_msg u_msg (
          .clk                 (clk),
          .rst_n               (rst_n),
          .in_valid            (msg_in_valid),
          .in_ready            (msg_in_ready),
          .in_bus              (lsu_coll_bus),
          .in_src              (lsu_coll_src),
          .ctx_state           (ctx_state),
          .free_valid          (free_valid),
          .free_slot           (free_slot),
          .src_done_valid      (src_done_valid[`CEU_SD_MSG]),
          .src_done_slot       (src_done_slot[`CEU_SD_MSG*`CEU_SLOT_W+:`CEU_SLOT_W]),
          .rf_wr_valid         (rf_wr_valid[`CEU_RFW_MSG]),
          .rf_wr_ready         (rf_wr_ready[`CEU_RFW_MSG]),
          .rf_wr_bank          (rf_wr_bank[`CEU_RFW_MSG*2+:2]),
          .rf_wr_row           (rf_wr_row[`CEU_RFW_MSG*`CEU_ROW_W+:`CEU_ROW_W]),
          .rf_wr_data          (rf_wr_data[`CEU_RFW_MSG*`CEU_VEC_W+:`CEU_VEC_W]),
          .rf_wr_mask          (rf_wr_mask[`CEU_RFW_MSG*`CEU_CHANNELS+:`CEU_CHANNELS]),
          .rel_valid           (rel_valid[`CEU_REL_MSG]),
          .rel_slot            (rel_slot[`CEU_REL_MSG*`CEU_SLOT_W+:`CEU_SLOT_W]),
          .rel_id              (rel_id[`CEU_REL_MSG*`CEU_SB_ID_W+:`CEU_SB_ID_W]),
          .ret_valid           (ret_valid[`CEU_RET_MSG]),
          .ret_bus             (ret_bus[`CEU_RET_MSG*`CEU_RET_W+:`CEU_RET_W]),
          .fault_valid         (fault_valid[`CEU_FSRC_MSG]),
          .fault_report        (fault_report[`CEU_FSRC_MSG*`CEU_FREP_W+:`CEU_FREP_W]),
          .error_pulse         (msg_error),
          .ctx_busy            (msg_ctx_busy),
          .slot_full           (msg_slot_full),
          .sample_room         (sample_room),
          .rt_room             (rt_room),
          .m_sampler_req_tvalid(m_sampler_req_tvalid),
          .m_sampler_req_tready(m_sampler_req_tready),
          .m_sampler_req_tdata (m_sampler_req_tdata),
          .m_sampler_req_tlast (m_sampler_req_tlast),
          .s_sampler_rsp_tvalid(s_sampler_rsp_tvalid),
          .s_sampler_rsp_tready(s_sampler_rsp_tready),
          .s_sampler_rsp_tdata (s_sampler_rsp_tdata),
          .s_sampler_rsp_tlast (s_sampler_rsp_tlast),
          .m_rt_tvalid         (m_rt_tvalid),
          .m_rt_tready         (m_rt_tready),
          .m_rt_tdata          (m_rt_tdata),
          .m_rt_tlast          (m_rt_tlast)
      );
    end else begin : g_no_msg
      // Message instructions are illegal here, so the unit and its ports stay idle
      assign msg_in_ready = 1'b0;
      assign msg_ctx_busy = {CTXS{1'b0}};
      assign msg_slot_full = {WARPS{1'b0}};
      assign sample_room = 1'b1;
      assign rt_room = 1'b1;
      assign msg_error = 1'b0;
      assign src_done_valid[`CEU_SD_MSG] = 1'b0;
      assign src_done_slot[`CEU_SD_MSG*`CEU_SLOT_W+:`CEU_SLOT_W] = {`CEU_SLOT_W{1'b0}};
      assign rf_wr_valid[`CEU_RFW_MSG] = 1'b0;
      assign rf_wr_bank[`CEU_RFW_MSG*2+:2] = 2'd0;
      assign rf_wr_row[`CEU_RFW_MSG*`CEU_ROW_W+:`CEU_ROW_W] = {`CEU_ROW_W{1'b0}};
      assign rf_wr_data[`CEU_RFW_MSG*`CEU_VEC_W+:`CEU_VEC_W] = {`CEU_VEC_W{1'b0}};
      assign rf_wr_mask[`CEU_RFW_MSG*`CEU_CHANNELS+:`CEU_CHANNELS] = {`CEU_CHANNELS{1'b0}};
      assign rel_valid[`CEU_REL_MSG] = 1'b0;
      assign rel_slot[`CEU_REL_MSG*`CEU_SLOT_W+:`CEU_SLOT_W] = {`CEU_SLOT_W{1'b0}};
      assign rel_id[`CEU_REL_MSG*`CEU_SB_ID_W+:`CEU_SB_ID_W] = {`CEU_SB_ID_W{1'b0}};
      assign ret_valid[`CEU_RET_MSG] = 1'b0;
      assign ret_bus[`CEU_RET_MSG*`CEU_RET_W+:`CEU_RET_W] = {`CEU_RET_W{1'b0}};
      assign fault_valid[`CEU_FSRC_MSG] = 1'b0;
      assign fault_report[`CEU_FSRC_MSG*`CEU_FREP_W+:`CEU_FREP_W] = {`CEU_FREP_W{1'b0}};
      assign m_sampler_req_tvalid = 1'b0;
      assign m_sampler_req_tdata = {`CEU_MSG_DATA_W{1'b0}};
      assign m_sampler_req_tlast = 1'b0;
      assign s_sampler_rsp_tready = 1'b0;
      assign m_rt_tvalid = 1'b0;
      assign m_rt_tdata = {`CEU_MSG_DATA_W{1'b0}};
      assign m_rt_tlast = 1'b0;
    end
  endgenerate

endmodule
