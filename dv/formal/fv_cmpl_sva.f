-f dv/unit/cmpl/tb_tsh_cmpl.f
dv/formal/fv_cmpl_sva.sv
