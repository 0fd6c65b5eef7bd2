module sav_cov_file;
  import "DPI-C" function void sav_cov_file_name();

  initial sav_cov_file_name();
endmodule
