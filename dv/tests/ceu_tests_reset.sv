// One-cycle reset in mid-traffic

class ceu_tests_reset extends ceu_test_lib;

  // Ports that must carry traffic when rst_n falls
  typedef enum int {
    PORT_DISPATCH,
    PORT_FETCH,
    PORT_DATA,
    PORT_APB,
    PORT_SAMPLER_REQ,
    PORT_SAMPLER_RSP,
    PORT_RT,
    PORT_DONE,
    PORT_COUNT
  } port_e;

  static string port_names[PORT_COUNT] = '{
      "dispatch",
      "fetch AXI",
      "data AXI",
      "APB",
      "sampler request",
      "sampler response",
      "render target",
      "completion"
  };

  // Last cycle in which each port had a transfer or a valid waiting
  static longint unsigned last_busy[PORT_COUNT];
  static process watcher;

  static function bit axi_busy(virtual ceu_axi_if vif);
    return vif.arvalid || vif.rvalid || vif.awvalid || vif.wvalid || vif.bvalid;
  endfunction

  // Note each cycle in which a port has a valid high, whether or not it is taken
  static task watch_ports(ceu_env env);
    virtual ceu_stream_if req_vif = ceu_msg_agents::sampler.req_vif;
    virtual ceu_stream_if rsp_vif = ceu_msg_agents::sampler.rsp_vif;
    virtual ceu_stream_if rt_vif = ceu_msg_agents::rt.vif;
    foreach (last_busy[p]) last_busy[p] = 0;
    forever begin
      @(posedge env.ctl_vif.clk);
      if (env.ctl_vif.rst_n !== 1'b1) continue;
      if (env.dispatch_vif.tvalid) last_busy[PORT_DISPATCH] = ceu_obs::cycle;
      if (axi_busy(env.ifetch_vif)) last_busy[PORT_FETCH] = ceu_obs::cycle;
      if (axi_busy(env.mem_vif)) last_busy[PORT_DATA] = ceu_obs::cycle;
      if (env.apb_vif.psel) last_busy[PORT_APB] = ceu_obs::cycle;
      if (!env.variant_c) begin
        if (req_vif.tvalid) last_busy[PORT_SAMPLER_REQ] = ceu_obs::cycle;
        if (rsp_vif.tvalid) last_busy[PORT_SAMPLER_RSP] = ceu_obs::cycle;
        if (rt_vif.tvalid) last_busy[PORT_RT] = ceu_obs::cycle;
      end
      if (env.done_vif.tvalid) last_busy[PORT_DONE] = ceu_obs::cycle;
    end
  endtask

  static function bit port_needed(ceu_env env, int port);
    if (port == PORT_DONE) return 0;
    if (env.variant_c && port inside {PORT_SAMPLER_REQ, PORT_SAMPLER_RSP, PORT_RT}) return 0;
    return 1;
  endfunction

  // Every port busy within the last `span` cycles, data and sampler requests outstanding
  static function bit all_busy(ceu_env env, int span);
    for (int p = 0; p < PORT_COUNT; p++)
    if (port_needed(env, p) && (last_busy[p] == 0 || ceu_obs::cycle - last_busy[p] > span))
      return 0;
    if (env.mem.outstanding() == 0) return 0;
    if (!env.variant_c && ceu_msg_agents::sampler.waiting.size() == 0) return 0;
    return 1;
  endfunction

  static function string busy_text(ceu_env env);
    string text = "";
    for (int p = 0; p < PORT_COUNT; p++) begin
      if (env.variant_c && p inside {PORT_SAMPLER_REQ, PORT_SAMPLER_RSP, PORT_RT}) continue;
      if (last_busy[p] == 0) text = {text, $sformatf(" %s never", port_names[p])};
      else text = {text, $sformatf(" %s %0d", port_names[p], ceu_obs::cycle - last_busy[p])};
    end
    return text;
  endfunction

  // Windows for every context, the contexts enabled, and known values in every global word
  // that the traffic can touch
  static task prepare(ceu_env env, int memory_contexts, int round);
    for (int c = 0; c < 4; c++) begin
      env.set_slm_window(c, 4096 * c, 4096 * (c + 1));
      env.enable(c);
    end
    ceu_tests_mem::preload_random_areas(env, 4 * memory_contexts);
    for (int g = 0; g < memory_contexts; g++)
      ceu_tests_mem::preload_lines(env, ceu_tests_mem::shared_base + 32'h400 * g, 4, round);
  endtask

  // Memory warps of random programs on the first contexts, and on G SAMPLE and RTWRITE warps
  // of contexts 2 and 3, then `extra` more so that dispatch waits for free slots
  static task traffic(ceu_env env, int memory_contexts, int length, int message_warps,
                      int extra);
    ceu_prog sampling;
    ceu_prog writing;
    ceu_tests_mem::random_traffic(env, memory_contexts, 4, length);
    if (!env.variant_c) begin
      sampling = ceu_tests_msg::sample_program(env, 4);
      writing  = ceu_tests_msg::rtwrite_program(env, 4);
      for (int w = 0; w < message_warps; w++) begin
        env.send(env.packet(2, sampling.base, 16'(ceu_rand::next()) | 16'h0001, 3, 4));
        env.send(env.packet(3, writing.base, 16'(ceu_rand::next()) | 16'h8001, 2, 10));
      end
    end
    if (extra > 0) ceu_tests_mem::random_traffic(env, memory_contexts, extra, length);
  endtask

  static function int fetches_held(ceu_env env);
    int count = 0;
    foreach (env.ifetch.reads[i]) count += env.ifetch.reads[i].size();
    foreach (env.ifetch.responses[i]) count += env.ifetch.responses[i].size();
    return count;
  endfunction

  static task apb_reads(ceu_env env);
    logic [31:0] value;
    forever begin
      env.apb.read(`CEU_REG_CYCLES, value);
      repeat (ceu_rand::range(0, 12)) @(posedge env.ctl_vif.clk);
    end
  endtask

  static task reset_pulse(ceu_env env);
    string test = env.variant_c ? "reset-pulse-c" : "reset-pulse";
    int memory_contexts = env.variant_c ? 4 : 2;
    reset_apb_e apbs[2] = '{APB_READ_AT_RELEASE, APB_WRITE_AT_RELEASE};
    ceu_prog reader;
    ceu_tests_mem::mem_setup(env, 0);
    if (!env.variant_c) begin
      ceu_msg_model::built = 1;
      ceu_msg_model::clear();
      ceu_msg_agents::sampler.run();
      ceu_msg_agents::rt.run();
    end
    reader = ceu_tests_mem::line_reader(env, 4);
    prepare(env, memory_contexts, 0);
    fork
      begin
        watcher = process::self();
        watch_ports(env);
      end
    join_none

    foreach (apbs[round]) begin
      process senders[$];
      ceu_warp_packet late;
      int waited = 0;
      int busy_cycles = ceu_rand::range(1, 100);

      // Traffic on every port
      $display("[%0d] %s: round %0d, traffic on every port", ceu_obs::cycle, test, round);
      fork
        begin
          senders.push_back(process::self());
          traffic(env, memory_contexts, 40, 4, 2);
        end
        begin
          senders.push_back(process::self());
          apb_reads(env);
        end
      join_none
      // Pulse in a random one of the first 100 cycles in which every port is busy
      while (busy_cycles > 0 && waited++ < 20000) begin
        @(posedge env.ctl_vif.clk);
        if (all_busy(env, 64)) busy_cycles--;
      end
      $display("[%0d] %s: rst_n low for one cycle with %0d data transactions%s outstanding; cycles since each port was busy:%s",
               ceu_obs::cycle, test, env.mem.outstanding(), env.variant_c ? "" : $sformatf(
               " and %0d sampler requests", ceu_msg_agents::sampler.waiting.size()),
               busy_text(env));
      ceu_obs::check(all_busy(env, 64), $sformatf(
                     "%s: the ports were never all busy at once in round %0d", test, round));

      // One cycle low, then the models of the fabric, sampler and render target start afresh
      enter_reset(env, senders, 1, apbs[round]);
      fork
        begin
          @(negedge env.ctl_vif.clk);
          ceu_obs::check(env.mem.outstanding() == 0 && fetches_held(env) == 0, $sformatf(
                         "%s: the fabric kept %0d data and %0d fetch transactions across the reset",
                         test, env.mem.outstanding(), fetches_held(env)));
        end
      join_none
      ceu_obs::clear();
      ceu_msg_model::clear();
      ceu_msg_agents::sampler.reset();
      ceu_msg_agents::rt.reset();
      env.scoreboard = new(env.ifetch, env.variant_c, env.mem);
      env.scoreboard.lsu_built = 1;
      env.scoreboard.expected_drops = 1;
      late = env.packet(round, reader.base, 16'hFFFF, 4, round);
      leave_reset(env, test, late, apbs[round]);
      env.wait_done();
      check_after_reset(env, test, late);

      // New programs to completion, checked by the reference model
      $display("[%0d] %s: new programs after the reset", ceu_obs::cycle, test);
      if (!env.variant_c) ceu_msg_model::built = 1;
      prepare(env, memory_contexts, round + 1);
      traffic(env, memory_contexts, 30, 2, 0);
      env.wait_done();
      if (!env.variant_c) ceu_tests_msg::msg_final(test);
      for (int c = 0; c < memory_contexts; c++) ceu_tests_mem::slm_dump(env, c, 0, 1024);
      env.settle();
      env.scoreboard.check_users();
      $display("[%0d] %s: round %0d done, %s", ceu_obs::cycle, test, round, env.mem.summary());
    end
    watcher.kill();
  endtask
endclass
