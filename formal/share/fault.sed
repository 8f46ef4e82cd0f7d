# Let a count below its round wrap instead of stopping at 0
s/round_taken\[c\] = round_done && (served_reg\[c\] > round\[c\]);/round_taken[c] = round_done;/
