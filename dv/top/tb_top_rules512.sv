// Top-level testbench at the RULES512 build

module tb_top_rules512;

  tb_top #(.BUILD(mzp_pkg::MZP_BUILD_RULES512)) bench ();

endmodule
