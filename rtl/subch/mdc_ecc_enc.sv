// Chipkill ECC encoder

module mdc_ecc_enc
  import mdc_pkg::*;
  import mdc_gf_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic [ LINE_W-1:0] in_data,
    input  logic               in_poison,
    output logic               out_valid,
    output logic [BURST_W-1:0] out_burst
);

  symbol_t [CODEWORDS-1:0][NUM_DEVICES-1:0] codeword;
  logic [BURST_W-1:0] burst;

  // Form each codeword from eight line bytes
  always_comb begin
    for (int k = 0; k < CODEWORDS; k++) begin
      symbol_t check_high;
      symbol_t check_low;
      logic [2*SYMBOL_W-1:0] remainder;
      check_high = '0;
      check_low  = '0;
      for (int d = 0; d < NUM_DATA_DEVICES; d++) begin
        codeword[k][d] = in_data[SYMBOL_W*(NUM_DATA_DEVICES*k+d)+:SYMBOL_W];
        remainder = gen_remainder(symbol_power(d));
        check_high ^= gf_mul(codeword[k][d], remainder[SYMBOL_W+:SYMBOL_W]);
        check_low ^= gf_mul(codeword[k][d], remainder[0+:SYMBOL_W]);
      end

      // Mark a poisoned line in both check symbols
      if (in_poison) begin
        check_high ^= POISON_CHECK_XOR[k];
        check_low ^= POISON_CHECK_XOR[k];
      end
      codeword[k][NUM_DATA_DEVICES]   = check_high;
      codeword[k][NUM_DATA_DEVICES+1] = check_low;
    end
  end

  // Spread each symbol over two beats of its device
  always_comb begin
    for (int k = 0; k < CODEWORDS; k++) begin
      for (int d = 0; d < NUM_DEVICES; d++) begin
        burst[BEAT_W*(2*k)+DEVICE_W*d+:DEVICE_W]   = codeword[k][d][0+:DEVICE_W];
        burst[BEAT_W*(2*k+1)+DEVICE_W*d+:DEVICE_W] = codeword[k][d][DEVICE_W+:DEVICE_W];
      end
    end
  end

  // Register the burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_burst <= burst;
    end
  end

endmodule
