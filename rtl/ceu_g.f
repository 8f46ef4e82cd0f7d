+incdir+rtl/include
-f rtl/common.f
rtl/msg/ceu_msg_send.v
rtl/msg/ceu_msg_tags.v
rtl/msg/ceu_msg_rsp.v
rtl/msg/ceu_msg.v
rtl/top/ceu_g_top.v
