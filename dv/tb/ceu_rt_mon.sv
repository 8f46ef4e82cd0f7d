// Render-target stream monitor

class ceu_rt_mon;
  virtual ceu_stream_if vif;
  virtual ceu_ctl_if ctl_vif;
  int stall_percent;
  static ceu_rt_mon current;
  ceu_rt_packet_t packets[$];
  longint unsigned matched;
  // Dropped RTWRITEs whose packet did not come
  longint unsigned skipped;
  bit running;

  function new(virtual ceu_stream_if vif, virtual ceu_ctl_if ctl_vif);
    this.vif = vif;
    this.ctl_vif = ctl_vif;
    stall_percent = 0;
    current = this;
    vif.tready <= 0;
  endfunction

  task run();
    if (running) return;
    running = 1;
    fork
      collect();
    join_none
  endtask

  ceu_msg_beat_t partial[$];

  // Take no beat in a cycle after an edge at which rst_n is low, as a target reset with the block
  task collect();
    bit quiet = ctl_vif.rst_n !== 1'b1;
    forever begin
      vif.tready <= !quiet && !ceu_rand::timing_percent(stall_percent);
      @(posedge vif.clk);
      quiet = ctl_vif.rst_n !== 1'b1;
      if (quiet) begin
        partial = {};
        continue;
      end
      if (vif.tvalid && vif.tready) begin
        partial.push_back(vif.tdata);
        if (vif.tlast) begin
          accept(partial);
          partial = {};
        end
      end
    end
  endtask

  function void accept(ceu_msg_beat_t beats[$]);
    ceu_rt_packet_t packet;
    string why;
    if (!ceu_msg_format::decode_rt(beats, packet, why)) begin
      ceu_obs::error($sformatf("render-target packet of %0d beats: %s", beats.size(), why));
      return;
    end
    packet.cycle = ceu_obs::cycle;
    packets.push_back(packet);
    match();
  endfunction

  // Pair observed packets with the model's writes. Packets of one warp keep program order;
  // packets of different warps may leave in any order. A dropped write whose packet is
  // optional is passed over when the packet is another one.
  function void match();
    for (int p = 0; p < packets.size(); p++) begin
      ceu_rt_packet_t got = packets[p];
      int found = -1;
      for (int i = 0; i < ceu_msg_model::rt_expected.size(); i++) begin
        ceu_rt_expect_t want = ceu_msg_model::rt_expected[i];
        if (want.ctx != got.ctx || want.slot != got.slot) continue;
        if (want.optional && !same(want, got)) begin
          ceu_msg_model::rt_expected.delete(i);
          skipped++;
          i--;
          continue;
        end
        found = i;
        break;
      end
      if (found < 0) continue;
      compare(ceu_msg_model::rt_expected[found], got);
      ceu_msg_model::rt_expected.delete(found);
      packets.delete(p);
      p--;
    end
  endfunction

  static function bit same(ceu_rt_expect_t want, ceu_rt_packet_t got);
    if (got.target != want.target || got.mask != want.mask) return 0;
    for (int j = 0; j < 4; j++)
    for (int c = 0; c < `CEU_CHANNELS; c++)
    if (want.mask[c] && got.data[j][c] !== want.data[j][c]) return 0;
    return 1;
  endfunction

  function void compare(ceu_rt_expect_t want, ceu_rt_packet_t got);
    string at = $sformatf("RTWRITE of slot %0d seq %0d pc %h", want.slot, want.seq, want.pc);
    matched++;
    ceu_obs::check(got.target == want.target && got.mask == want.mask, $sformatf(
                   "%s: target %0d mask %h, expected target %0d mask %h", at, got.target,
                   got.mask, want.target, want.mask));
    for (int j = 0; j < 4; j++)
    for (int c = 0; c < `CEU_CHANNELS; c++) begin
      if (!want.mask[c]) continue;
      ceu_obs::check(got.data[j][c] === want.data[j][c], $sformatf(
                     "%s: component %0d channel %0d = %h, expected %h", at, j, c, got.data[j][c],
                     want.data[j][c]));
    end
  endfunction

  // Every write predicted must have left, and every packet must have been predicted
  function void final_check();
    for (int i = ceu_msg_model::rt_expected.size() - 1; i >= 0; i--)
      if (ceu_msg_model::rt_expected[i].optional) begin
        ceu_msg_model::rt_expected.delete(i);
        skipped++;
      end
    ceu_obs::check(packets.size() == 0, $sformatf(
                   "%0d render-target packets that no RTWRITE predicts", packets.size()));
    ceu_obs::check(ceu_msg_model::rt_expected.size() == 0, $sformatf(
                   "%0d RTWRITEs retired without a render-target packet",
                   ceu_msg_model::rt_expected.size()));
  endfunction

  function void reset();
    packets = {};
  endfunction

  // Beats of a packet taken so far
  function int taking();
    return partial.size();
  endfunction
endclass
