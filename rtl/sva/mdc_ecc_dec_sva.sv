// Chipkill decoder checks

module mdc_ecc_dec_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic erase_valid,
    input logic [DEVICE_IDX_W-1:0] erase_device,
    input logic syn_valid,
    input logic out_valid,
    input logic [CODEWORDS-1:0] out_cw_corrected,
    input logic [CODEWORDS-1:0] out_cw_uncorr,
    input logic [CODEWORDS-1:0][NUM_DEVICES-1:0] error_at
);

  // Name a device that exists
  a_erase_device_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && erase_valid |-> erase_device < DEVICE_IDX_W'(NUM_DEVICES));

  // Locate at most one error per codeword
  for (genvar k = 0; k < CODEWORDS; k++) begin : g_codeword
    a_one_location :
    assert property (@(posedge clk) disable iff (!rst_n) syn_valid |-> $onehot0(error_at[k]));
  end

  // Keep the verdicts exclusive
  a_verdict_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_cw_corrected & out_cw_uncorr) == '0);

  // Deliver each line after a fixed latency
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##DEC_LATENCY out_valid);

endmodule

bind mdc_ecc_dec mdc_ecc_dec_sva u_ecc_dec_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in_valid),
    .erase_valid     (erase_valid),
    .erase_device    (erase_device),
    .syn_valid       (syn_valid_q),
    .out_valid       (out_valid),
    .out_cw_corrected(out_cw_corrected),
    .out_cw_uncorr   (out_cw_uncorr),
    .error_at        (error_at)
);
