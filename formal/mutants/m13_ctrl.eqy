[gold]
read_verilog -sv -I @ROOT@/rtl/include @ROOT@/rtl/ctrl/ceu_ctrl_window.v @ROOT@/rtl/ctrl/ceu_ctrl_ctx.v @ROOT@/rtl/ctrl/ceu_ctrl.v
prep -flatten -top ceu_ctrl
memory_map

[gate]
read_verilog -sv -I @ROOT@/rtl/include @GATE@/rtl/ctrl/ceu_ctrl_window.v @GATE@/rtl/ctrl/ceu_ctrl_ctx.v @GATE@/rtl/ctrl/ceu_ctrl.v
prep -flatten -top ceu_ctrl
memory_map

[strategy sat]
use sat
depth 5

# Keep the fault selection in one partition with the fault record, because
# fault_pick is read only where fault_hit is set
[match ceu_ctrl]
gold-nomatch fault_pick
gate-nomatch fault_pick
gold-nomatch fault_hit
gate-nomatch fault_hit
gold-nomatch fault_new
gate-nomatch fault_new
gold-nomatch g_ctx*.u_ctx.fault_hit
gate-nomatch g_ctx*.u_ctx.fault_hit
