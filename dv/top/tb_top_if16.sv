// Top-level testbench at the IF16 build

module tb_top_if16;

  tb_top #(.BUILD(mzp_pkg::MZP_BUILD_IF16)) bench ();

endmodule
