// Top-level testbench at the PORTS4 build

module tb_top_ports4;

  tb_top #(.BUILD(mzp_pkg::MZP_BUILD_PORTS4)) bench ();

endmodule
