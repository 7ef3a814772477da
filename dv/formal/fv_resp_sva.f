-f dv/unit/resp/tb_tsh_resp.f
dv/formal/fv_resp_sva.sv
dv/formal/fv_resp_held_sva.sv
