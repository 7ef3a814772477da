rtl/tsh_pkg.sv
-f rtl/macros.f
-f rtl/common.f
-f rtl/retx/retx.f
dv/unit/cmpl/tb_ctx_model.sv
dv/unit/retx/tb_tsh_retx.sv
