// Queue manager testbench at the default build

module tb_qm_default;

  tb_qm #(.BUILD(mzp_pkg::MZP_BUILD_DEFAULT)) u_tb ();

endmodule
