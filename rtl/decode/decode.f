+incdir+rtl/include
rtl/decode/ceu_decode_info.v
rtl/decode/ceu_decode.v
