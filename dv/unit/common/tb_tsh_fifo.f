-f rtl/common.f
dv/unit/common/tsh_fifo_check.sv
dv/unit/common/tb_tsh_fifo.sv
