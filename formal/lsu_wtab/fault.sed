# Start a held store without waiting for the older writes of its line
s/(((state == S_HELD) \&\& !atom_reg\[entry\] \&\& (after_reg\[entry\] == 0)) ||/(((state == S_HELD) \&\& !atom_reg[entry]) ||/
