; Every control instruction first in its 32-byte fetch pair, each followed by arithmetic that must see the new mask
        S2R r1, CHANNEL
        ICMP.LT p0, r1, #6
        ICMP.GE p1, r1, #10
        AND r6, r1, #3
        IADD r6, r6, #1
        MOV r4, #0
        ICMP.EQ p3, r1, #99
        MOV r2, #0
        @p0 IF if_else
        IADD r2, r2, #1
        IADD r3, r1, #100
        IADD r3, r3, #1
if_else:
        ELSE if_end
        IADD r2, r2, #16
if_end:
        ENDIF
        IADD r2, r2, #256
        @p3 IF skip_else
        IADD r2, r2, #4096
skip_else:
        ELSE skip_end
        IADD r2, r2, #8192
skip_end:
        ENDIF
        IADD r5, r2, #1
        ICMP.GE p2, r1, #0
        MOV r7, #0
        @p2 IF full_else
        IADD r2, r2, #2
full_else:
        ELSE full_end
        IADD r2, r2, #32
full_end:
        ENDIF
        IADD r2, r2, #64
        LOOP loop_end
loop_top:
        IADD r4, r4, #1
        ICMP.GE p2, r4, r6
        ICMP.EQ p3, r4, #1
        @p2 BREAK loop_close
        IADD r7, r7, #1
        @p3 CONTINUE loop_close
        IADD r8, r8, #1
loop_close:
        ENDLOOP loop_top
loop_end:
        IADD r9, r9, #1
        JMP jump_to
        IADD r10, r10, #1000
        IADD r10, r10, #2000
jump_to:
        IADD r10, r10, #1
        @p0 EXIT finish
        IADD r11, r1, #7
        BAR
        IADD r12, r1, #3
        FENCE
        IADD r13, r1, #5
        NOP
        IADD r14, r1, #9
        IADD r15, r1, #11
        IADD r15, r15, #1
finish:
        EXIT finish
