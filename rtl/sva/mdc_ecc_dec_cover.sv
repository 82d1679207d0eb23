// Decoder cover points

module mdc_ecc_dec_cover
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic out_valid,
    input logic out_erased,
    input dec_status_e out_status
);

  // A second faulty device found in erasure decoding
  c_erasure_second_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_erased && out_status == DEC_UNCORR);

endmodule

bind mdc_ecc_dec mdc_ecc_dec_cover u_ecc_dec_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .out_valid (out_valid),
    .out_erased(out_erased),
    .out_status(out_status)
);
