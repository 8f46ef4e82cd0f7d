`verilator_config

// The compute variant has no message unit, so the message inputs of the core
// are left unread there
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*sampler*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*m_rt_tready*"

// Retire events are read only by the testbench's bound monitor
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*ret_valid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*ret_bus*"

// The compute variant leaves the message outputs of the core unconnected
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/ceu_c_top.v"
