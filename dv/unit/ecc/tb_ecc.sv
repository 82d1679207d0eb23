// ECC codec unit harness

module tb_ecc
  import mdc_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      enc_in_valid,
    input  logic [      LINE_W-1:0]                   enc_in_data,
    input  logic                                      enc_in_poison,
    output logic                                      enc_out_valid,
    output logic [     BURST_W-1:0]                   enc_out_burst,
    input  logic                                      dec_in_valid,
    input  logic [     BURST_W-1:0]                   dec_in_burst,
    input  logic                                      dec_erase_valid,
    input  logic [DEVICE_IDX_W-1:0]                   dec_erase_device,
    output logic                                      dec_out_valid,
    output logic [      LINE_W-1:0]                   dec_out_data,
    output logic [             1:0]                   dec_out_status,
    output logic [   CODEWORDS-1:0]                   dec_out_cw_corrected,
    output logic [   CODEWORDS-1:0]                   dec_out_cw_uncorr,
    output logic [   CODEWORDS-1:0][DEVICE_IDX_W-1:0] dec_out_cw_device,
    output logic                                      dec_out_dev_valid,
    output logic [DEVICE_IDX_W-1:0]                   dec_out_device,
    output logic                                      dec_out_erased,
    output logic [CODEWORD_IDX_W-1:0]                 dec_out_codeword,
    output logic [  SYNDROME_W-1:0]                   dec_out_syndrome,
    output logic [DEVICE_IDX_W-1:0]                   dec_out_located
);

  dec_status_e status;

  assign dec_out_status = status;

  mdc_ecc_enc encoder (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(enc_in_valid),
      .in_data(enc_in_data),
      .in_poison(enc_in_poison),
      .out_valid(enc_out_valid),
      .out_burst(enc_out_burst)
  );

  mdc_ecc_dec decoder (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dec_in_valid),
      .in_burst(dec_in_burst),
      .erase_valid(dec_erase_valid),
      .erase_device(dec_erase_device),
      .out_valid(dec_out_valid),
      .out_data(dec_out_data),
      .out_status(status),
      .out_cw_corrected(dec_out_cw_corrected),
      .out_cw_uncorr(dec_out_cw_uncorr),
      .out_cw_device(dec_out_cw_device),
      .out_dev_valid(dec_out_dev_valid),
      .out_device(dec_out_device),
      .out_erased(dec_out_erased),
      .out_codeword(dec_out_codeword),
      .out_syndrome(dec_out_syndrome),
      .out_located(dec_out_located)
  );

endmodule
