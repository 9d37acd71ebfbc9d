// Reassembly testbench at the default build

module tb_reasm_default;

  tb_reasm #(.BUILD(mzp_pkg::MZP_BUILD_DEFAULT)) u_tb ();

endmodule
