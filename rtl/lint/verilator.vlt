`verilator_config

// Data master and message ports: inputs unused until the load-store and
// message units are built
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*m_axi_mem_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*sampler*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*m_rt_tready*"

// SLM window, zeroing and atomic retry settings go to the load-store unit,
// which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*cfg_retry_limit*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*cfg_slm_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*slm_zero_req*"

// Retire events are read only by the testbench's bound monitor
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*ret_valid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*ret_bus*"

// The load-store port's arbiter slot is tied off until the unit exists
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*port_ready*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*charge_valid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*charge_cycles*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ceu_core.v" -match "*port_req*"

// The compute variant leaves the message outputs of the core unconnected
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/ceu_c_top.v"
