// ============================================================================
// tb_itr_large_eq.sv : timing recovery with the equalizer and loop detector
// ============================================================================

module tb_itr_large_eq;
  tb_kkp_itr #(
      .READERS(2),
      .LANES  (8),
      .REAL_EQ(1'b1)
  ) tb ();
endmodule
