+incdir+rtl/include
rtl/issue/ceu_issue.v
