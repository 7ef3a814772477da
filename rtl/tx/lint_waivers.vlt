`verilator_config

// A job's WQE fields other than those cut into packets (slot index, path of the context) are not needed here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/tsh_tx_seg.sv" -match "*'job_r'*"
// The realigner keeps only the low beat of its double-width window.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/tsh_tx_fill.sv" -match "*'rot_window'*"
// The output window is cut at two fixed shifts, so its outer bytes are never selected.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/tsh_tx_out.sv" -match "*'window'*"
// Header builders take whole structures and use only the fields that go on the wire.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/tsh_tx_pkg.sv" -match "*'desc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/tsh_tx_pkg.sv" -match "*'ack'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/tsh_tx_pkg.sv" -match "*'cfg'*"
// The builder needs only the QP of a flush, to release its entry for that QP.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/tsh_tx.sv" -match "*'i_flush'*"
// The slots take the whole fill record; its error bit is acted on in tsh_tx.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/tsh_tx_slots.sv" -match "*'done'*"
// The read issuer takes the packet count as the job arrives and needs no copy of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/tsh_tx_read.sv" -match "*'job_r'*"
// Idle leaves out the ACK queues, whose frames cause no memory transfer and can wait out a pause.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tx/tsh_tx.sv" -match "*'ackq_empty'*"
