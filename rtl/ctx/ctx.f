rtl/ctx/tsh_ctx_plru.sv
rtl/ctx/tsh_ctx.sv
