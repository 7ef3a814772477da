rtl/tsh_pkg.sv
-f rtl/macros.f
-f rtl/common.f
-f rtl/ack/ack.f
dv/unit/cmpl/tb_ctx_model.sv
dv/unit/ack/tb_tsh_ack.sv
