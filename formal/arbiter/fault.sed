# Never age the granted warp, so its context always picks the same one
s/older_reg   <= older_next;/older_reg   <= older_reg;/
