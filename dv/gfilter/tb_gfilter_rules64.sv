// General filter testbench at 64 rules

module tb_gfilter_rules64;

  tb_gfilter #(.RULES(64)) u_bench ();

endmodule
