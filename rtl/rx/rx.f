rtl/rx/tsh_rx_pkg.sv
rtl/rx/tsh_rx_stream.sv
rtl/rx/tsh_rx_header.sv
rtl/rx/tsh_rx.sv
