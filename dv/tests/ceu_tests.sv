// Top-level test selection


class ceu_tests;

  static task run(ceu_env env, string name);
    case (name)
      "smoke": ceu_tests_alu::smoke(env);
      "rand-arith": ceu_tests_alu::rand_arith(env);
      "occupancy": ceu_tests_alu::occupancy(env);
      "benchmark": ceu_tests_alu::benchmark(env);
      "launch-time": ceu_tests_alu::launch_time(env);
      "corner": ceu_tests_alu::corner(env);
      "rand-ctrl": ceu_tests_ctrl::rand_ctrl(env);
      "drr": ceu_tests_system::drr(env);
      "drr-loops": ceu_tests_fair::drr_loops(env);
      "drr-empty": ceu_tests_fair::drr_empty(env);
      "drr-late": ceu_tests_fair::drr_late(env);
      "drr-loops-full": ceu_tests_fair::drr_loops_full(env);
      "drr-latency": ceu_tests_fair::drr_latency(env);
      "drr-leftover": ceu_tests_leftover::drr_leftover(env);
      "case": ceu_tests_system::program_case(env);
      "faults": ceu_tests_system::faults(env);
      "reset": ceu_tests_system::reset_test(env);
      "reset-pulse": ceu_tests_reset::reset_pulse(env);
      "dispatch": ceu_tests_system::dispatch_test(env);
      "kill": ceu_tests_system::kill_test(env);
      "apb": ceu_tests_system::apb_test(env);
      "mem-bandwidth": ceu_tests_mem::bandwidth(env);
      "mem-review-1": ceu_tests_mem::review_1(env);
      "mem-review-2": ceu_tests_mem::review_2(env);
      "mem-review-4": ceu_tests_mem::review_4(env);
      "mem-r3": ceu_tests_mem::r3_reenable(env);
      "mem-r4": ceu_tests_mem::r4_atomics(env);
      "mem-r5": ceu_tests_mem::r5_region(env);
      "mem-r10": ceu_tests_mem::r10_precise(env);
      "mem-kill-slm": ceu_tests_mem::kill_slm(env);
      "mem-isolation": ceu_tests_mem::isolation(env);
      "mem-random-1", "mem-random-2", "mem-random-3": ceu_tests_mem::random_mixes(env);
      "mem-backpressure": ceu_tests_mem::backpressure(env);
      "mem-reset": ceu_tests_mem::reset_traffic(env);
      "mem-errors": ceu_tests_mem::errors(env);
      "drr-lsu": ceu_tests_mem::drr_lsu(env);
      "mem-share-light": ceu_tests_mem::share_light(env);
      "mem-slm-block": ceu_tests_mem::slm_block(env);
      "mem-slm-miss-full": ceu_tests_mem::slm_miss_full(env);
      "mem-kill-half": ceu_tests_mem::kill_half(env);
      "mem-kill-atomic": ceu_tests_mem::kill_atomic(env);
      "msg-sample": ceu_tests_msg::msg_sample(env);
      "msg-rtwrite": ceu_tests_msg::msg_rtwrite(env);
      "msg-backpressure": ceu_tests_msg::msg_backpressure(env);
      "msg-kill": ceu_tests_msg::msg_kill(env);
      "msg-errors": ceu_tests_msg::msg_errors(env);
      "msg-reset": ceu_tests_msg::msg_reset(env);
      "msg-sampler-block": ceu_tests_msg::msg_sampler_block(env);
      "msg-sample-miss-full": ceu_tests_msg::msg_sample_miss_full(env);
      "cov-slm-conflict", "cov-occupancy", "cov-miss-full", "cov-kill-writes", "cov-kill-stores",
      "cov-decerr", "cov-inval-fill", "cov-kill-slm":
      ceu_tests_cov::run(env, name);
      "preempt-random", "preempt-random-a", "preempt-random-b":
      ceu_tests_preempt::random_test(env, name);
      "preempt-relocate": ceu_tests_preempt::relocate(env);
      "preempt-image-edit": ceu_tests_preempt::image_edit(env);
      "preempt-rate": ceu_tests_preempt::rate(env);
      "mem-slm-slow-fill", "msg-sample-slow-fill", "drr-dual-a", "drr-dual-b":
      ceu_tests_share::run(env, name);
      "drr-phases", "drr-phases-three", "drr-phases-255": ceu_tests_phases::run(env, name);
      "benchmark-ctx-a", "benchmark-ctx-b": ceu_tests_busy::run(env, name);
      "fault-older-writes", "atom-half-line", "kill-done-beats": ceu_tests_drain::run(env, name);
      default: ceu_obs::error($sformatf("unknown test %s", name));
    endcase
    env.report(name);
  endtask

endclass
