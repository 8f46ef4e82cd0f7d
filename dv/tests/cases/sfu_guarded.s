// Guarded SFU operations with empty, partial and full execution masks
    ICMP.LT p1, r0, r4
    ICMP.NE p2, r0, r0
    @p1 COS r21, r12
    @p2 RCP r22, r12
    @!p2 RSQ r23, r13
    @p1 SIN r24, r21
    IADD r25, r24, r21
    EXIT 0
