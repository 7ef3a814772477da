`verilator_config

// The scheduler reads the enable, quiesce, pacing base and quantum fields of the port configuration.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched.sv" -match "*'i_cfg'*"
// Token times keep the low 12 bits of the tick count.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched.sv" -match "*'i_time'*"
// Only the groups that the pick needs are read from the context.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched.sv" -match "*'i_ctx_rsp_data'*"
// The QP of a fetch result is taken at the start of the op; the result's own copy is not read again.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched.sv" -match "*'fetched_r'*"
// Refill keeps whole tokens; the fraction below one token is dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched.sv" -match "*'j_refill_prod_r'*"
// A flush only wakes the QP so it can return its slot; its status is not needed here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched.sv" -match "*'i_flush'*"
