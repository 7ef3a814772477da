rtl/tsh_pkg.sv
-f rtl/macros.f
-f rtl/common.f
-f rtl/cmpl/cmpl.f
dv/unit/cmpl/tb_ctx_model.sv
dv/unit/cmpl/tb_tsh_cmpl.sv
