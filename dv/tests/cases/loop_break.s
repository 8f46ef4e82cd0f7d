// Loop with a per-channel trip count, CONTINUE on odd iterations and BREAK at the count
    S2R r1, CHANNEL
    AND r2, r1, #3
    MOV r3, #0
    MOV r4, #0
    LOOP after
body:
    IADD r3, r3, #1
    ICMP.GT p0, r3, r2
    @p0 BREAK end_loop
    AND r5, r3, #1
    ICMP.NE p1, r5, #0
    @p1 CONTINUE end_loop
    IADD r4, r4, r3
end_loop:
    ENDLOOP body
after:
    IADD r6, r4, r3
    EXIT 0
