rtl/mem/tsh_mem_mux.sv
