// Top-level testbench at the PORTS32 build

module tb_top_ports32;

  tb_top #(.BUILD(mzp_pkg::MZP_BUILD_PORTS32)) bench ();

endmodule
