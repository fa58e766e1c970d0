// Coverage of a run that ends in $fatal, bound into every module that a testbench drives.
module apf_cov_exit;

  import "DPI-C" function void apf_cov_write_on_exit();

  initial apf_cov_write_on_exit();

endmodule
