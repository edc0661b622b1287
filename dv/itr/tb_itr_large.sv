// ============================================================================
// tb_itr_large.sv : timing-recovery testbench, large build
// ============================================================================

module tb_itr_large;
  tb_kkp_itr #(
      .READERS(2),
      .LANES  (8)
  ) tb ();
endmodule
