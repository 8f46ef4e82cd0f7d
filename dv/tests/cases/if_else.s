// Divergent IF/ELSE/ENDIF on channel parity, nested IF in the else part
    S2R r1, CHANNEL
    AND r2, r1, #1
    ICMP.NE p0, r2, #0
    MOV r3, #0
    @p0 IF else_part
    IADD r3, r1, #100
    ICMP.GE p1, r1, #8
else_part:
    ELSE endif_part
    IADD r3, r1, #200
    @p1 IF inner_end
    ISUB r3, r3, #50
inner_end:
    ENDIF
endif_part:
    ENDIF
    IADD r4, r3, #1
    EXIT 0
