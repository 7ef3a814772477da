rtl/rx/tsh_rx.sv
