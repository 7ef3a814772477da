rtl/tx/tsh_tx_pkg.sv
rtl/tx/tsh_tx_read.sv
rtl/tx/tsh_tx_seg.sv
rtl/tx/tsh_tx_slots.sv
rtl/tx/tsh_tx_fill.sv
rtl/tx/tsh_tx_ackq.sv
rtl/tx/tsh_tx_out.sv
rtl/tx/tsh_tx.sv
