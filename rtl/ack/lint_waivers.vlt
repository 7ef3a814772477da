`verilator_config

// Time is compared, not stepped, so the tick strobe is not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ack/tsh_ack.sv" -match "*'i_tick'*"
// FIFO occupancy is not needed where the queue's own ready flag gives the space.
lint_off -rule PINCONNECTEMPTY -file "*rtl/ack/tsh_ack.sv"
// Only the acknowledgment fields of the port configuration are used.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ack/tsh_ack.sv" -match "*'i_cfg'*"
// Due times are kept in 16 bits, far more than the timer delay needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ack/tsh_ack.sv" -match "*'i_time'*"
// The advanced ackPSN is read from the context under the lock, not from the update.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ack/tsh_ack.sv" -match "*'i_ackpsn'*"
// A report's PSN, ePSN and QP fields are not needed once it has been taken.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ack/tsh_ack.sv" -match "*'op_report_r'*"
// The decision reads only the groups that an ACK reports.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ack/tsh_ack.sv" -match "*'c'*"
