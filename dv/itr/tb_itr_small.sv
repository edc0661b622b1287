// ============================================================================
// tb_itr_small.sv : timing-recovery testbench, small build
// ============================================================================

module tb_itr_small;
  tb_kkp_itr #(
      .READERS(1),
      .LANES  (4)
  ) tb ();
endmodule
