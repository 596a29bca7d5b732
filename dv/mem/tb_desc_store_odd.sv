// Descriptor store testbench with three links per macro.
module tb_desc_store_odd;

  tb_desc_store #(.Links(9)) u_bench ();

endmodule
