`verilator_config

// Placement takes the port configuration for uniformity with the other units but needs none of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/place/tsh_place.sv" -match "*'i_cfg'*"
// Write errors are handled by the completion unit, which sees the same B responses; placement only counts them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/place/tsh_place.sv" -match "*'i_b_resp'*"
// The tag queue is sized by the row reservation, so its count is not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/place/tsh_place.sv" -match "*'tag_count'*"
// The strobe masks are built when a job is loaded, so the held job copy does not need its lane fields again.
lint_off -rule UNUSEDSIGNAL -file "*rtl/place/tsh_place.sv" -match "*'job_r'*"
// The row queue holds three rows of 1,026 bits to stay within the flop limit; with a two-bit count its range check is constant.
lint_off -rule CMPCONST -file "*rtl/common/tsh_fifo.sv"
