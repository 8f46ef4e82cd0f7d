; Two barriers per workgroup, with warps that spin for r1 iterations and warps that exit before (r0 = 1) or after (r0 = 2) the spin
        MOV r2, #0
        ICMP.EQ p0, r0, #1
        @p0 EXIT done
        LOOP spin_end
spin:
        IADD r2, r2, #1
        ICMP.GE p1, r2, r1
        @p1 BREAK spin_close
spin_close:
        ENDLOOP spin
spin_end:
        ICMP.EQ p2, r0, #2
        @p2 EXIT done
        BAR
        IADD r3, r2, #1
        IADD r5, r3, #7
        BAR
        IADD r4, r3, #1
done:
        EXIT done
