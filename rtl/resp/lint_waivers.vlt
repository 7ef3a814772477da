`verilator_config

// The responder takes the port configuration for uniformity with the other units but needs none of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resp/tsh_resp.sv" -match "*'i_cfg'*"
// The reserved bits of a memory region entry carry nothing.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resp/tsh_resp_decide.sv" -match "*'i_mr_rd_data'*"
// The failing WR's send ring index in a flush concerns only the sending side.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resp/tsh_resp.sv" -match "*'flush_r'*"
// The decision reads the responder group, the state, the receive posts and the recovery mode of the context.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resp/tsh_resp_decide.sv" -match "*'i_ctx'*"
// The decision needs the PSN, opcode, address, key, length and immediate of a descriptor, not its placement fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resp/tsh_resp_decide.sv" -match "*'i_desc'*"
// The count of held immediates in use is read only by the testbench and the proofs.
lint_off -rule PINCONNECTEMPTY -file "*rtl/resp/tsh_resp.sv" -match "*'o_used'*"
