-f rtl/macros.f
-f rtl/common.f
dv/unit/common/tsh_ram_sp_check.sv
dv/unit/common/tsh_ram_1r1w_check.sv
dv/unit/common/tb_tsh_ram.sv
