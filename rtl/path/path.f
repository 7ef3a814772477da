rtl/path/tsh_path.sv
