-f dv/unit/ack/tb_tsh_ack.f
dv/formal/fv_ack_sva.sv
