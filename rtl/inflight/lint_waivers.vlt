`verilator_config

// Only the in-flight group, the scheduler's PSN fields, the state and the acknowledged PSN are read from the context.
lint_off -rule UNUSEDSIGNAL -file "*rtl/inflight/tsh_inflight.sv" -match "*'i_ctx_rsp_data'*"
// The captured group is read field by field; the rest is carried into the write-back copy.
lint_off -rule UNUSEDSIGNAL -file "*rtl/inflight/tsh_inflight.sv" -match "*'inf_r'*"
// The walk needs the first PSN and the link of each entry, not its flags.
lint_off -rule UNUSEDSIGNAL -file "*rtl/inflight/tsh_inflight.sv" -match "*'walk_entry_r'*"
// The datapath reads the same context fields as the sequencer does.
lint_off -rule UNUSEDSIGNAL -file "*rtl/inflight/tsh_inflight_data.sv" -match "*'i_ctx_rsp_data'*"
// The datapath never looks at the probe flag, because the sequencer answers a probe without a step of its own.
lint_off -rule UNUSEDSIGNAL -file "*rtl/inflight/tsh_inflight_data.sv" -match "*'i_range'*"
// A flush never carries the resend flag or PSN, which only error requests use.
lint_off -rule UNUSEDSIGNAL -file "*rtl/inflight/tsh_inflight_data.sv" -match "*'i_flush'*"
