# Start a held store without waiting for the older writes of its line
s/((held \&\& !atom_reg\[entry\] \&\& (after_reg\[entry\] == 0)) ||/((held \&\& !atom_reg[entry]) ||/
