// A store whose address and data registers share a bank, then at once a write
// of its data register, which must not reach memory in place of the old value
    S2R r1, CHANNEL
    SHL r2, r1, #2
    IADD r0, r2, #0x10000000
    IADD r4, r1, #100
    ST.B32 [r0], r4
    IADD r4, r1, #200
    LD.B32 r8, [r0]
    ST.B32 [r0+64], r4
    IADD r4, r4, #1
    LD.B32 r9, [r0+64]
    EXIT 0
