# Never age the granted warp, so its context always picks the same one
/older_next = older_reg;/{n;s/if (decide) begin/if (1'b0) begin/;}
