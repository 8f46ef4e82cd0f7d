# Let a count below its round wrap instead of stopping at 0
s/served_next\[c\] = (served_reg\[c\] > round\[c\]) ? served_reg\[c\] - round\[c\] : {SERVED_W{1'b0}};/served_next[c] = served_reg[c] - round[c];/
