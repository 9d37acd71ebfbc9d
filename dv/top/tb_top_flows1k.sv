// Top-level testbench at the FLOWS1K build

module tb_top_flows1k;

  tb_top #(.BUILD(mzp_pkg::MZP_BUILD_FLOWS1K)) bench ();

endmodule
