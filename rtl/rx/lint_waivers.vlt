`verilator_config

// The parser reads only the addresses and the UDP port from the port configuration.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx/tsh_rx_header.sv" -match "*'i_cfg'*"
// The top of the parser reads only the quiesce bit and hands the rest to the header decode.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx/tsh_rx.sv" -match "*'i_cfg'*"
// The realigner's double-width window is cut at four fixed shifts, so its outer bytes are never selected.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx/tsh_rx_pkg.sv" -match "*'wide'*"
// Reserved transport header bytes are carried but not checked.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx/tsh_rx.sv" -match "*'d3_th_r'*"
