# Let a halted save issue again once the stop falls
s/wire run = active_reg \&\& !halt_reg \&\& !stop \&\& !rsp_error;/wire run = active_reg \&\& !stop \&\& !rsp_error;/
