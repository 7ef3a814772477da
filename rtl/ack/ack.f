rtl/ack/tsh_ack_timer.sv
rtl/ack/tsh_ack_pick.sv
rtl/ack/tsh_ack.sv
