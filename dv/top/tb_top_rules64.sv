// Top-level testbench at the RULES64 build

module tb_top_rules64;

  tb_top #(.BUILD(mzp_pkg::MZP_BUILD_RULES64)) bench ();

endmodule
