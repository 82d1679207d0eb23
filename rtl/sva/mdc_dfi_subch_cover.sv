// Data path cover points

module mdc_dfi_subch_cover (
    input logic clk,
    input logic rst_n,
    input logic egr_valid,
    input logic egr_merge,
    input logic mrg_valid,
    input logic mrg_poison
);

  // New bytes merged into the old line of a partial write
  c_partial_write_merge :
  cover property (@(posedge clk) disable iff (!rst_n) egr_valid && egr_merge);

  // Poison pattern for a partial write whose old line stayed uncorrectable
  c_poison_written :
  cover property (@(posedge clk) disable iff (!rst_n) mrg_valid && mrg_poison);

endmodule

bind mdc_dfi_subch mdc_dfi_subch_cover u_dfi_subch_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .egr_valid (wdb.egr_valid),
    .egr_merge (wdb.egr_merge),
    .mrg_valid (wdb.mrg_valid),
    .mrg_poison(wdb.mrg_poison)
);
