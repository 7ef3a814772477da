+incdir+dv/tb
dv/tb/tb_sys_if.sv
dv/tb/tb_axil_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_mac_tx.sv
dv/tb/tb_mac_rx.sv
dv/tb/tb_selftest.sv
