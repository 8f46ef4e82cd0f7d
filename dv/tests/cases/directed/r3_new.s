; Code written over r3_old.s at the same addresses, which a re-enabled context must run instead of the old code
        MOV r2, #0xBBBB0000
        S2R r3, CHANNEL
        ISUB r4, r2, r3
        SHL r5, r3, #4
        AND r6, r5, r4
        IADD r7, r6, #3
        MOV r8, #0x55
        SHR r9, r2, #8
        ISUB r10, r9, r8
        IMAX r11, r10, r7
        EXIT new_done
new_done:
        EXIT new_done
