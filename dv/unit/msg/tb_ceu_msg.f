+incdir+rtl/include
rtl/msg/ceu_msg_send.v
rtl/msg/ceu_msg_tags.v
rtl/msg/ceu_msg_rsp.v
rtl/msg/ceu_msg.v
dv/chk/ceu_msg_chk.sv
dv/unit/msg/tb_ceu_msg.sv
