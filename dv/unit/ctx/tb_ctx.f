rtl/tsh_pkg.sv
-f rtl/macros.f
-f rtl/common.f
-f rtl/ctx/ctx.f
dv/unit/ctx/tb_ctx.sv
