// Coverage data writer of the top-level testbench
module hb_cov_dump;
  import "DPI-C" function void hb_cov_write();

  // The testbench calls final() before it frees the model, and the counters go with it
  final hb_cov_write();
endmodule

bind hb_top hb_cov_dump u_hb_cov_dump ();
