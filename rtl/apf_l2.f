rtl/apf_pkg.sv
rtl/apf_l2_pkg.sv
