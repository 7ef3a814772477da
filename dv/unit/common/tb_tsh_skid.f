-f rtl/common.f
dv/unit/common/tb_tsh_skid.sv
