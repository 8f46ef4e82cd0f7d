; Code that a killed context runs before the same addresses are rewritten with r3_new.s
        MOV r2, #0xAAAA0000
        MOV r3, #0
        LOOP old_end
old_top:
        IADD r3, r3, #1
        XOR r2, r2, r3
        ICMP.GE p0, r3, r1
        @p0 BREAK old_close
old_close:
        ENDLOOP old_top
old_end:
        OR r4, r2, #0x11
        IMUL r5, r4, r4
        EXIT old_done
old_done:
        EXIT old_done
