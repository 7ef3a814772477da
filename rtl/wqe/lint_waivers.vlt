`verilator_config

// WQE fetch reads only the quiesce bit of the port configuration.
lint_off -rule UNUSEDSIGNAL -file "*rtl/wqe/tsh_wqe.sv" -match "*'i_cfg'*"
