// Top-level testbench at the default build

module tb_top_default;

  tb_top #(.BUILD(mzp_pkg::MZP_BUILD_DEFAULT)) bench ();

endmodule
