rtl/wqe/tsh_wqe.sv
