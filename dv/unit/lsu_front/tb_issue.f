+incdir+rtl/include
-f rtl/compact/compact.f
-f rtl/issue/issue.f
dv/chk/ceu_issue_chk.sv
dv/unit/lsu_front/tb_ceu_issue_lsu.sv
