# Add a line to the lowest free entry instead of the matching one
s/if (add_valid \&\& (match_index == e\[ENTRY_W-1:0\])/if (add_valid \&\& (free_index == e[ENTRY_W-1:0])/
