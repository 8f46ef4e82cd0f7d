; First version of code that is rewritten between dispatches and invalidated by an INVAL command
        MOV r2, #0xC0DE
        IADD r3, r2, #1
        IADD r4, r3, #1
        IADD r5, r4, #1
        EXIT c_done
c_done:
        EXIT c_done
