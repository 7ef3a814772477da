rtl/place/tsh_place.sv
