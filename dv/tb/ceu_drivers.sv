// Stream and APB agents

// One warp packet of the dispatch stream
class ceu_warp_packet;
  int ctx;
  bit first;
  int blocks;
  int warps;
  logic [31:0] pc;
  logic [15:0] mask;
  logic [15:0] tag;
  logic [31:0] payload[$][16];

  // Header fields as sent, where they differ from the effective ones (-1 keeps them)
  int header_ctx = -1;
  int header_first = -1;
  int header_blocks = -1;
  int header_warps = -1;
  int npayload = -1;
  // Payload beats sent before tlast (-1 sends every row)
  int payload_beats = -1;

  function int beats();
    return (payload_beats < 0) ? 4 * payload.size() : payload_beats;
  endfunction

  function int npayload_field();
    return (npayload < 0) ? payload.size() : npayload;
  endfunction

  function logic [127:0] header();
    logic [127:0] beat = '0;
    beat[`CEU_DH_CTX] = (header_ctx < 0) ? ctx : header_ctx;
    beat[`CEU_DH_FIRST] = (header_first < 0) ? first : header_first;
    beat[`CEU_DH_BLOCKS] = (header_blocks < 0) ? blocks : header_blocks;
    beat[`CEU_DH_WARPS] = (header_warps < 0) ? warps : header_warps;
    beat[`CEU_DH_NPAYLOAD] = npayload_field();
    beat[`CEU_DH_PC] = pc;
    beat[`CEU_DH_MASK] = mask;
    beat[`CEU_DH_TAG] = tag;
    return beat;
  endfunction
endclass

class ceu_dispatch_driver;
  virtual ceu_stream_if vif;
  int gap_percent;
  mailbox #(ceu_warp_packet) sent;

  function new(virtual ceu_stream_if vif);
    this.vif = vif;
    gap_percent = 20;
    sent = new();
  endfunction

  function void idle();
    vif.tvalid <= 0;
    vif.tdata  <= '0;
    vif.tlast  <= 0;
  endfunction

  // Present one beat, with a random gap before it, and wait for the handshake
  task beat(logic [127:0] data, bit last);
    while (ceu_rand::timing_percent(
        gap_percent
    )) begin
      vif.tvalid <= 0;
      @(posedge vif.clk);
    end
    vif.tvalid <= 1;
    vif.tdata  <= {128'd0, data};
    vif.tlast  <= last;
    do @(posedge vif.clk); while (!vif.tready);
    vif.tvalid <= 0;
  endtask

  function logic [127:0] payload_beat(ceu_warp_packet packet, int b);
    return {
      packet.payload[b/4][4*(b%4)+3],
      packet.payload[b/4][4*(b%4)+2],
      packet.payload[b/4][4*(b%4)+1],
      packet.payload[b/4][4*(b%4)]
    };
  endfunction

  // Send a packet, or only its payload when the caller has had the header taken
  task send(ceu_warp_packet packet, bit header_taken = 0);
    int beats = packet.beats();
    sent.put(packet);
    if (!header_taken) beat(packet.header(), beats == 0);
    for (int b = 0; b < beats; b++) beat(payload_beat(packet, b), b + 1 == beats);
  endtask
endclass

class ceu_done_monitor;
  virtual ceu_stream_if vif;
  // Block reset, which the front end follows
  virtual ceu_ctl_if ctl_vif;
  int stall_percent;
  mailbox #(logic [31:0]) beats;

  function new(virtual ceu_stream_if vif);
    this.vif = vif;
    stall_percent = 20;
    beats = new();
  endfunction

  // Take no beat in a cycle after an edge at which rst_n is low, and keep none taken at such an
  // edge, as a front end reset with the block
  task run();
    bit quiet = in_reset();
    forever begin
      vif.tready <= !quiet && !ceu_rand::timing_percent(stall_percent);
      @(posedge vif.clk);
      quiet = in_reset();
      if (vif.tvalid && vif.tready && !quiet) beats.put(vif.tdata[31:0]);
    end
  endtask

  function bit in_reset();
    return ctl_vif != null && ctl_vif.rst_n !== 1'b1;
  endfunction
endclass

class ceu_apb_driver;
  virtual ceu_apb_if vif;

  function new(virtual ceu_apb_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.psel <= 0;
    vif.penable <= 0;
    vif.pwrite <= 0;
    vif.paddr <= 0;
    vif.pwdata <= 0;
    vif.pstrb <= 0;
    vif.pprot <= 0;
  endfunction

  task transfer(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                output bit slverr, input logic [3:0] strb = 4'hF);
    int waited = 0;
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? strb : 4'h0;
    @(posedge vif.clk);
    vif.penable <= 1;
    do begin
      @(posedge vif.clk);
      waited++;
      if (waited > 1000) begin
        ceu_obs::error($sformatf("APB transfer at %h never completed", addr));
        break;
      end
    end while (!vif.pready);
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    idle();
  endtask

  task write(logic [11:0] addr, logic [31:0] data, bit expect_error = 0);
    logic [31:0] rdata;
    bit slverr;
    transfer(1, addr, data, rdata, slverr);
    ceu_obs::check(slverr == expect_error, $sformatf(
                   "APB write %h = %h: PSLVERR %0d, expected %0d", addr, data, slverr, expect_error
                   ));
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 0);
    bit slverr;
    transfer(0, addr, 0, data, slverr);
    ceu_obs::check(slverr == expect_error, $sformatf(
                   "APB read %h: PSLVERR %0d, expected %0d", addr, slverr, expect_error));
  endtask

  static function logic [11:0] ctx_reg(int ctx, logic [5:0] offset);
    return `CEU_REG_CTX_BASE + `CEU_REG_CTX_STRIDE * ctx + offset;
  endfunction

  // Enable a context and wait until it reads ENABLED
  task enable_context(int ctx, int warps = 16, int blocks = 256, int weight = 1);
    logic [31:0] state;
    int polls = 0;
    write(ctx_reg(ctx, `CEU_REG_C_QUOTA), (blocks << 16) | warps);
    write(ctx_reg(ctx, `CEU_REG_C_WEIGHT), weight);
    write(ctx_reg(ctx, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_ENABLE);
    do begin
      read(ctx_reg(ctx, `CEU_REG_C_CTRL), state);
      polls++;
    end while (state[2:0] != `CEU_PST_ENABLED && polls < 2000);
    ceu_obs::check(state[2:0] == `CEU_PST_ENABLED, $sformatf(
                   "context %0d not ENABLED after %0d polls", ctx, polls));
  endtask

  task set_mode(logic [1:0] mode);
    write(`CEU_REG_MODE, mode);
  endtask
endclass
