`verilator_config

// Time is compared, not stepped, so the tick strobe is not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/retx/tsh_retx.sv" -match "*'i_tick'*"
// FIFO occupancy is not needed where the queue's own ready flag gives the space.
lint_off -rule PINCONNECTEMPTY -file "*rtl/retx/tsh_retx.sv"
// Only the lead and RNR delay of the port configuration are used.
lint_off -rule UNUSEDSIGNAL -file "*rtl/retx/tsh_retx_decide.sv" -match "*'i_cfg'*"
// The wheel works in microseconds, 16 bits of them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/retx/tsh_retx_decide.sv" -match "*'i_time'*"
// The QP and path fields of a taken ACK are not needed after the take.
lint_off -rule UNUSEDSIGNAL -file "*rtl/retx/tsh_retx_decide.sv" -match "*'i_ctrl'*"
// The decision reads only the groups that loss recovery depends on.
lint_off -rule UNUSEDSIGNAL -file "*rtl/retx/tsh_retx_decide.sv" -match "*'c'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/retx/tsh_retx_expiry.sv" -match "*'c'*"
// The test plan's cover point reads range_wait through its bind.
lint_off -rule UNUSEDSIGNAL -file "*rtl/retx/tsh_retx.sv" -match "*'range_wait'*"
