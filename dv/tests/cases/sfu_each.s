// Every SFU operation once on the payload, then a dependent integer add
    RCP r8, r0
    RSQ r9, r1
    LG2 r10, r2
    EX2 r11, r3
    SIN r12, r4
    COS r13, r5
    IADD r14, r8, r13
    EXIT 0
