// Top-level testbench at the FLOWS16K build

module tb_top_flows16k;

  tb_top #(.BUILD(mzp_pkg::MZP_BUILD_FLOWS16K)) bench ();

endmodule
