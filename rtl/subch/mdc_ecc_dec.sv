// Chipkill ECC decoder

module mdc_ecc_dec
  import mdc_pkg::*;
  import mdc_gf_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             in_valid,
    input  logic        [     BURST_W-1:0]                   in_burst,
    input  logic                                             erase_valid,
    input  logic        [DEVICE_IDX_W-1:0]                   erase_device,
    output logic                                             out_valid,
    output logic        [      LINE_W-1:0]                   out_data,
    output dec_status_e                                      out_status,
    output logic        [   CODEWORDS-1:0]                   out_cw_corrected,
    output logic        [   CODEWORDS-1:0]                   out_cw_uncorr,
    output logic        [   CODEWORDS-1:0][DEVICE_IDX_W-1:0] out_cw_device,
    output logic                                             out_dev_valid,
    output logic        [DEVICE_IDX_W-1:0]                   out_device,
    output logic                                             out_erased,
    output logic        [CODEWORD_IDX_W-1:0]                 out_codeword,
    output logic        [  SYNDROME_W-1:0]                   out_syndrome,
    output logic        [DEVICE_IDX_W-1:0]                   out_located
);

  typedef logic [NUM_DEVICES-1:0] device_set_t;

  symbol_t [CODEWORDS-1:0][NUM_DEVICES-1:0] received;
  symbol_t [CODEWORDS-1:0] syndrome1;
  symbol_t [CODEWORDS-1:0] syndrome2;
  device_set_t erase_set;

  logic syn_valid_q;
  symbol_t [CODEWORDS-1:0] syndrome1_q;
  symbol_t [CODEWORDS-1:0] syndrome2_q;
  symbol_t [CODEWORDS-1:0][NUM_DATA_DEVICES-1:0] data_q;
  device_set_t erase_set_q;

  device_set_t [CODEWORDS-1:0] located_at;
  device_set_t [CODEWORDS-1:0] error_at;
  logic [CODEWORDS-1:0] cw_clean;
  logic [CODEWORDS-1:0] cw_corrected;
  logic [CODEWORDS-1:0] cw_uncorr;
  logic [CODEWORDS-1:0][DEVICE_IDX_W-1:0] cw_device;
  logic [LINE_W-1:0] corrected_data;
  device_set_t agreed;
  logic dev_valid;
  logic [DEVICE_IDX_W-1:0] device;
  dec_status_e status;
  logic [CODEWORD_IDX_W-1:0] report_codeword;
  logic [SYNDROME_W-1:0] report_syndrome;
  logic [DEVICE_IDX_W-1:0] report_device;

  // Gather symbols from two beats per device
  always_comb begin
    for (int k = 0; k < CODEWORDS; k++) begin
      for (int d = 0; d < NUM_DEVICES; d++) begin
        received[k][d] = {
          in_burst[BEAT_W*(2*k+1)+DEVICE_W*d+:DEVICE_W], in_burst[BEAT_W*(2*k)+DEVICE_W*d+:DEVICE_W]
        };
      end
    end
  end

  // Evaluate the received word at alpha and alpha^2
  always_comb begin
    for (int k = 0; k < CODEWORDS; k++) begin
      syndrome1[k] = '0;
      syndrome2[k] = '0;
      for (int d = 0; d < NUM_DEVICES; d++) begin
        syndrome1[k] ^= gf_mul(received[k][d], gf_alpha_pow(symbol_power(d)));
        syndrome2[k] ^= gf_mul(received[k][d], gf_alpha_pow(2 * symbol_power(d)));
      end
    end
  end

  // Decode the retired device
  // A device number past the last device selects none, so decoding stays normal.
  always_comb begin
    erase_set = '0;
    for (int d = 0; d < NUM_DEVICES; d++) begin
      erase_set[d] = erase_valid && (erase_device == DEVICE_IDX_W'(d));
    end
  end

  // Register syndromes and data symbols
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      syn_valid_q <= 1'b0;
    end else begin
      syn_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      syndrome1_q <= syndrome1;
      syndrome2_q <= syndrome2;
      erase_set_q <= erase_set;
      for (int k = 0; k < CODEWORDS; k++) begin
        for (int d = 0; d < NUM_DATA_DEVICES; d++) begin
          data_q[k][d] <= received[k][d];
        end
      end
    end
  end

  // Locate a single error per codeword
  // With a device retired only its position may hold the error, so any other
  // syndrome pattern, a second faulty device included, is uncorrectable.
  always_comb begin
    corrected_data = '0;
    for (int k = 0; k < CODEWORDS; k++) begin
      device_set_t located;
      logic syndrome1_zero;
      logic syndrome2_zero;
      syndrome1_zero = (syndrome1_q[k] == '0);
      syndrome2_zero = (syndrome2_q[k] == '0);
      for (int d = 0; d < NUM_DEVICES; d++) begin
        located[d] = !syndrome1_zero &&
            (syndrome2_q[k] == gf_mul(syndrome1_q[k], gf_alpha_pow(symbol_power(d))));
      end
      located_at[k] = located;
      error_at[k] = (erase_set_q != '0) ? (located & erase_set_q) : located;

      cw_clean[k] = syndrome1_zero && syndrome2_zero;
      cw_corrected[k] = (error_at[k] != '0);
      cw_uncorr[k] = !cw_clean[k] && !cw_corrected[k];

      // Encode the error position
      cw_device[k] = '0;
      for (int d = 0; d < NUM_DEVICES; d++) begin
        if (error_at[k][d]) begin
          cw_device[k] |= DEVICE_IDX_W'(d);
        end
      end

      // Flip the data symbol by S1 / alpha^i
      for (int d = 0; d < NUM_DATA_DEVICES; d++) begin
        symbol_t magnitude;
        magnitude = gf_mul(syndrome1_q[k], gf_alpha_pow(-symbol_power(d)));
        corrected_data[SYMBOL_W*(NUM_DATA_DEVICES*k+d)+:SYMBOL_W] =
            data_q[k][d] ^ (error_at[k][d] ? magnitude : '0);
      end
    end
  end

  // Localize a device only when every codeword agrees
  // The single-error rule alone decides, so a line with a retired device can
  // still name a second faulty device although the line is uncorrectable.
  always_comb begin
    agreed = '1;
    for (int k = 0; k < CODEWORDS; k++) begin
      agreed &= located_at[k];
    end
    dev_valid = (agreed != '0);
    device = '0;
    for (int d = 0; d < NUM_DEVICES; d++) begin
      if (agreed[d]) begin
        device |= DEVICE_IDX_W'(d);
      end
    end
  end

  // Report the lowest codeword with a syndrome
  always_comb begin
    report_codeword = '0;
    report_syndrome = '0;
    report_device = '0;
    for (int k = CODEWORDS - 1; k >= 0; k--) begin
      if (!cw_clean[k]) begin
        report_codeword = CODEWORD_IDX_W'(k);
        report_syndrome = {syndrome2_q[k], syndrome1_q[k]};
        report_device = '0;
        for (int d = 0; d < NUM_DEVICES; d++) begin
          if (located_at[k][d]) begin
            report_device |= DEVICE_IDX_W'(d);
          end
        end
      end
    end
  end

  // Summarize the line
  always_comb begin
    if (cw_uncorr != '0) begin
      status = DEC_UNCORR;
    end else if (cw_corrected != '0) begin
      status = DEC_CORR;
    end else begin
      status = DEC_CLEAN;
    end
  end

  // Register the verdict
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_status <= DEC_CLEAN;
      out_cw_corrected <= '0;
      out_cw_uncorr <= '0;
      out_cw_device <= '0;
      out_dev_valid <= 1'b0;
      out_device <= '0;
      out_erased <= 1'b0;
      out_codeword <= '0;
      out_syndrome <= '0;
      out_located <= '0;
    end else begin
      out_valid <= syn_valid_q;
      if (syn_valid_q) begin
        out_status <= status;
        out_cw_corrected <= cw_corrected;
        out_cw_uncorr <= cw_uncorr;
        out_cw_device <= cw_device;
        out_dev_valid <= dev_valid;
        out_device <= device;
        out_erased <= erase_set_q != '0;
        out_codeword <= report_codeword;
        out_syndrome <= report_syndrome;
        out_located <= report_device;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (syn_valid_q) begin
      out_data <= corrected_data;
    end
  end

endmodule
