dv/cov/ceu_issue_cov.sv
dv/cov/ceu_simt_cov.sv
dv/cov/ceu_ctrl_cov.sv
dv/cov/ceu_lsu_order_cov.sv
dv/cov/ceu_core_cov.sv
dv/cov/ceu_preempt_cov.sv
dv/cov/ceu_preempt_flow_cov.sv
