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
      "case": ceu_tests_system::program_case(env);
      "faults": ceu_tests_system::faults(env);
      "reset": ceu_tests_system::reset_test(env);
      "dispatch": ceu_tests_system::dispatch_test(env);
      "kill": ceu_tests_system::kill_test(env);
      "apb": ceu_tests_system::apb_test(env);
      "msg-sample": ceu_tests_msg::msg_sample(env);
      "msg-rtwrite": ceu_tests_msg::msg_rtwrite(env);
      "msg-backpressure": ceu_tests_msg::msg_backpressure(env);
      "msg-kill": ceu_tests_msg::msg_kill(env);
      "msg-errors": ceu_tests_msg::msg_errors(env);
      "msg-reset": ceu_tests_msg::msg_reset(env);
      default: ceu_obs::error($sformatf("unknown test %s", name));
    endcase
    env.report(name);
  endtask

endclass
