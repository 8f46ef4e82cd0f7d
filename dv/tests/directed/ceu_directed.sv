// Directed test selection

class ceu_directed;

  static task run(ceu_env env, string name);
    ceu_dir::test_name = name;
    case (name)
      "r6-ctrl-first": ceu_dir_flow::r6_ctrl_first(env);
      "barrier": ceu_dir_flow::barrier(env);
      "stack-limit": ceu_dir_flow::stack_limit(env);
      "icache": ceu_dir_flow::icache(env);
      "r2-fragment": ceu_dir_ctx::r2_fragment(env);
      "r3-reenable": ceu_dir_ctx::r3_reenable(env);
      "kill-drain": ceu_dir_ctx::kill_drain(env);
      "slm-window": ceu_dir_ctx::slm_window(env);
      "apb-traffic": ceu_dir_apb::apb_traffic(env);
      "reset": ceu_dir_system::reset(env);
      "drr-alternate": ceu_dir_system::drr_alternate(env);
      "wg-cancel": ceu_dir_cancel::wg_cancel(env);
      "apb-disable-header": ceu_dir_race::disable_header(env);
      "apb-kill-fault": ceu_dir_race::kill_fault(env);
      "apb-disable-fault": ceu_dir_race::disable_fault(env);
      "preempt-refused": ceu_dir_preempt::refused(env);
      "preempt-kill-stop": ceu_dir_preempt::kill_step(env, "stop");
      "preempt-kill-quiesce": ceu_dir_preempt::kill_step(env, "quiesce");
      "preempt-kill-write": ceu_dir_preempt::kill_step(env, "write");
      "preempt-kill-saved": ceu_dir_preempt::kill_step(env, "saved");
      "preempt-kill-wait": ceu_dir_preempt::kill_step(env, "wait");
      "preempt-kill-stream": ceu_dir_preempt::kill_step(env, "stream");
      "preempt-reset-save": ceu_dir_preempt::reset_during(env, 0);
      "preempt-reset-restore": ceu_dir_preempt::reset_during(env, 1);
      "preempt-fault-race": ceu_dir_preempt::fault_race(env);
      "preempt-save-error": ceu_dir_preempt_err::save_error(env);
      "preempt-restore-error-header": ceu_dir_preempt_err::restore_error(env, 0);
      "preempt-restore-error-record": ceu_dir_preempt_err::restore_error(env, 1);
      "preempt-image-fields": ceu_dir_preempt_err::image_fields(env);
      "preempt-quota-lowered": ceu_dir_preempt_err::quota_lowered(env);
      "preempt-loads": ceu_dir_preempt_flow::loads(env);
      "preempt-barrier": ceu_dir_preempt_flow::barrier(env);
      "preempt-ctrl-stop": ceu_dir_preempt_flow::ctrl_stop(env);
      "preempt-stack16": ceu_dir_preempt_flow::stack16(env);
      "preempt-exited": ceu_dir_preempt_flow::exited(env);
      "preempt-empty": ceu_dir_preempt_flow::empty(env);
      "preempt-open-wg": ceu_dir_preempt_flow::open_workgroup(env);
      "preempt-p2": ceu_dir_preempt_flow::p2(env);
      "preempt-two-resumes": ceu_dir_preempt_flow::two_resumes(env);
      "preempt-resume-headroom": ceu_dir_preempt_flow::resume_headroom(env);
      "preempt-p3-stream": ceu_dir_preempt_flow::p3_stream(env);
      "preempt-fp64": ceu_dir_preempt_flow::fp64(env);
      "preempt-sampler": ceu_dir_preempt_flow::sampler(env);
      default: ceu_obs::error($sformatf("unknown directed test %s", name));
    endcase
    ceu_dir::final_checks(env);
    env.report(name);
  endtask

endclass
