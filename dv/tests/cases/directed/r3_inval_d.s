; Second version of the code at the address of r3_inval_c.s, which must run after the INVAL command
        MOV r2, #0xD00D
        ISUB r3, r2, #1
        XOR r4, r3, #0xFF
        SHL r5, r4, #2
        EXIT d_done
d_done:
        EXIT d_done
