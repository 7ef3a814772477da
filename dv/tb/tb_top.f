-f rtl/macros.f
-f rtl/tsh_rdma.f
+incdir+dv/tb
dv/tb/tb_sys_if.sv
dv/tb/tb_axil_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_mac_tx.sv
dv/tb/tb_mac_rx.sv
dv/tb/tb_node.sv
dv/tb/tb_idle_causes.sv
+incdir+dv/ref
dv/ref/tsh_ref_pkg.sv
dv/tests/tsh_tests_ref.sv
dv/tests/tsh_tests_cases.sv
dv/tests/tsh_tests_cover.sv
dv/tests/tsh_tests_sched.sv
dv/tests/tsh_tests_pipe.sv
dv/tests/tsh_tests_scale.sv
dv/tests/tsh_tests_recovery.sv
dv/tests/tsh_tests_edges.sv
dv/tests/tsh_tests_imm.sv
dv/tests/tsh_tests_flow.sv
dv/tests/tsh_tests_ports.sv
dv/tests/tsh_tests_rnr.sv
dv/tests/tsh_tests_ackload.sv
dv/tests/tsh_tests_dbload.sv
dv/tests/tsh_tests.sv
dv/tb/tb_top.sv
