// ============================================================================
// tb_itr_small_eq.sv : timing recovery with the equalizer and loop detector
// ============================================================================

module tb_itr_small_eq;
  tb_kkp_itr #(
      .READERS(1),
      .LANES  (4),
      .REAL_EQ(1'b1)
  ) tb ();
endmodule
