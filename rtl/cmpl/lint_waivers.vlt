`verilator_config

// The completion unit takes the port configuration for uniformity with the other units but needs none of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmpl/tsh_cmpl.sv" -match "*'i_cfg'*"
// FIFO occupancy is not needed where the queue's own ready flag gives the space.
lint_off -rule PINCONNECTEMPTY -file "*rtl/cmpl/tsh_cmpl.sv"
lint_off -rule PINCONNECTEMPTY -file "*rtl/cmpl/tsh_cmpl_events.sv"
// Only the QP of a flush is used here. Its status comes with the responder's flush event, and the failing WR's send ring index is for the in-flight tracker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmpl/tsh_cmpl.sv" -match "*'i_flush'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/cmpl/tsh_cmpl_cqe.sv"
// The applied event and its verdict are read by the completion-ordering proof harness and its bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmpl/tsh_cmpl.sv" -match "*'apply_event*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmpl/tsh_cmpl.sv" -match "*'apply_ok'*"
// Bytes 14, 15 and 19 to 31 of a CQE are zero, and the writer sets the phase bit itself.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmpl/tsh_cmpl_cqe.sv" -match "*'i_req_entry'*"
