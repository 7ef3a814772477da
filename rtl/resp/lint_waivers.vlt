`verilator_config

// The responder takes the port configuration for uniformity with the other units but needs none of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resp/tsh_resp.sv" -match "*'i_cfg'*"
// The reserved bits of a memory region entry carry nothing.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resp/tsh_resp.sv" -match "*'i_mr_rd_data'*"
// The failing WR's send ring index in a flush concerns only the sending side.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resp/tsh_resp.sv" -match "*'flush_r'*"
