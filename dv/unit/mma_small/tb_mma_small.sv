// The matrix testbench on the Small build, in partition 0.
module tb_mma_small;

  tb_mma #(.PARTITION(0)) bench ();

endmodule
