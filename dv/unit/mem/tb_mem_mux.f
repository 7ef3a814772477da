rtl/tsh_pkg.sv
-f rtl/common.f
-f rtl/mem/mem.f
dv/unit/mem/tb_mem_mux.sv
