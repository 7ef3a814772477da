`verilator_config

// Only the AIMD fields of the port configuration are used.
lint_off -rule UNUSEDSIGNAL -file "*rtl/path/tsh_path.sv" -match "*'i_cfg'*"
// AIMD stamps keep the low 12 bits of the tick count.
lint_off -rule UNUSEDSIGNAL -file "*rtl/path/tsh_path.sv" -match "*'i_time'*"
// The QP field of a taken request is copied separately.
lint_off -rule UNUSEDSIGNAL -file "*rtl/path/tsh_path.sv" -match "*'op_err_r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/path/tsh_path.sv" -match "*'op_event_r'*"
// The decision reads only the state, path configuration and path fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/path/tsh_path.sv" -match "*'c'*"
