// General filter testbench at 512 rules

module tb_gfilter_rules512;

  tb_gfilter #(.RULES(512)) u_bench ();

endmodule
