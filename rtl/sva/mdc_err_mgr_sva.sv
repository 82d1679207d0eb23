// Decoded line and return path checks

module mdc_err_mgr_sva
  import mdc_pkg::*;
  import mdc_gf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decoder
    input logic dec_in_valid,
    input logic [BURST_W-1:0] dec_in_burst,
    input logic dec_in_erase_valid,
    input logic [DEVICE_IDX_W-1:0] dec_in_erase_device,
    input logic dec_valid,
    input logic [LINE_W-1:0] dec_data,
    input dec_status_e dec_status,
    input logic dec_erased,

    // Line leaving the decoder stage, or aborted after a failed replay
    input logic line_valid,
    input dec_status_e line_status,
    input logic line_retry,

    // Results
    input logic rdret_valid,
    input logic rdret_error,
    input logic [LINE_W-1:0] rdret_data,
    input logic mrg_valid,
    input logic wb_valid,
    input logic [LINE_W-1:0] wb_data,
    input line_action_e result_action,
    input logic result_valid
);

  typedef logic [NUM_DEVICES-1:0] device_set_t;

  logic final_error;

  assign final_error = line_status == DEC_ABORTED;

  symbol_t [CODEWORDS-1:0][NUM_DEVICES-1:0] received;
  symbol_t [CODEWORDS-1:0][NUM_DEVICES-1:0] expected;
  device_set_t [CODEWORDS-1:0] mismatch;
  device_set_t erase_set;
  logic within_one;
  logic [BURST_W-1:0] burst_q1;
  logic [BURST_W-1:0] burst_q2;
  logic erase_valid_q1;
  logic erase_valid_q2;
  logic [DEVICE_IDX_W-1:0] erase_device_q1;
  logic [DEVICE_IDX_W-1:0] erase_device_q2;

  // Find the inverse of alpha^2 + alpha for the check-symbol equations
  function automatic symbol_t inverse(symbol_t value);
    inverse = '0;
    for (int candidate = 1; candidate < 256; candidate++) begin
      if (gf_mul(value, symbol_t'(candidate)) == 8'h01) begin
        inverse = symbol_t'(candidate);
      end
    end
  endfunction

  localparam symbol_t ALPHA = 8'h02;
  localparam symbol_t ALPHA_SQUARED = 8'h04;
  localparam symbol_t CHECK_DIVISOR_INV = inverse(ALPHA_SQUARED ^ ALPHA);

  // Delay the decoder input to its output
  always_ff @(posedge clk) begin
    burst_q1 <= dec_in_burst;
    burst_q2 <= burst_q1;
    erase_valid_q1 <= dec_in_valid && dec_in_erase_valid;
    erase_valid_q2 <= erase_valid_q1;
    erase_device_q1 <= dec_in_erase_device;
    erase_device_q2 <= erase_device_q1;
  end

  // Re-encode the returned data by solving both syndrome equations
  // The check symbols p0 (power 1) and p1 (power 0) of data m satisfy
  // A = p0 alpha + p1 and B = p0 alpha^2 + p1, with A and B the sums of the
  // data symbols at alpha and alpha^2. This route shares nothing with the
  // encoder's remainder tables.
  always_comb begin
    within_one = 1'b1;
    for (int d = 0; d < NUM_DEVICES; d++) begin
      erase_set[d] = erase_valid_q2 && erase_device_q2 == DEVICE_IDX_W'(d);
    end
    for (int k = 0; k < CODEWORDS; k++) begin
      symbol_t sum1;
      symbol_t sum2;
      symbol_t check0;
      sum1 = '0;
      sum2 = '0;
      for (int d = 0; d < NUM_DEVICES; d++) begin
        received[k][d] = {
          burst_q2[BEAT_W*(2*k+1)+DEVICE_W*d+:DEVICE_W], burst_q2[BEAT_W*(2*k)+DEVICE_W*d+:DEVICE_W]
        };
      end
      for (int d = 0; d < NUM_DATA_DEVICES; d++) begin
        expected[k][d] = dec_data[SYMBOL_W*(NUM_DATA_DEVICES*k+d)+:SYMBOL_W];
        sum1 ^= gf_mul(expected[k][d], gf_alpha_pow(symbol_power(d)));
        sum2 ^= gf_mul(expected[k][d], gf_alpha_pow(2 * symbol_power(d)));
      end
      check0 = gf_mul(sum1 ^ sum2, CHECK_DIVISOR_INV);
      expected[k][NUM_DATA_DEVICES] = check0;
      expected[k][NUM_DATA_DEVICES+1] = sum1 ^ gf_mul(check0, ALPHA);
      for (int d = 0; d < NUM_DEVICES; d++) begin
        mismatch[k][d] = expected[k][d] != received[k][d];
      end
      if (!$onehot0(mismatch[k])) begin
        within_one = 1'b0;
      end
      if (erase_set != '0 && (mismatch[k] & ~erase_set) != '0) begin
        within_one = 1'b0;
      end
    end
  end

  // No single-device fault returns uncorrected data without an error flag
  // Data given out as good must lie within one symbol of the received word in
  // every codeword. The code has distance 3, so when the fault hit one device
  // that data is the data that was written.
  a_good_data_within_one_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && dec_status != DEC_UNCORR && !final_error |-> within_one);

  a_erasure_mode_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && !final_error |-> dec_erased == (erase_set != '0));

  // Return only lines that decoded, with their data or an error flag
  // A line aborted by a failed replay carries neither, because its port answers
  // SLVERR with zero data by then (checked at the port).
  a_return_follows_decode :
  assert property (@(posedge clk) disable iff (!rst_n) rdret_valid |-> $past(line_valid));

  a_return_good_is_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) rdret_valid && !rdret_error && !$past(
      final_error
  ) |-> $past(
      line_status != DEC_UNCORR
  ) && rdret_data == $past(
      dec_data
  ));

  a_error_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n) rdret_valid && rdret_error |-> rdret_data == '0);

  a_uncorrectable_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) rdret_valid && $past(
      line_status == DEC_UNCORR
  ) |-> rdret_error);

  // Hold back every result of a first uncorrectable read
  a_first_uncorrectable_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_valid && line_status == DEC_UNCORR && !line_retry
      |=> !rdret_valid && !mrg_valid && !wb_valid && result_action == ACTION_RETRY);

  // Re-read once at most, and never after a final error
  a_retry_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_valid && (line_retry || final_error) |=> result_action != ACTION_RETRY);

  // Write back only lines corrected outside a retired device, with their data
  a_write_back_corrected :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> $past(
      line_valid && line_status == DEC_CORR && !dec_erased
  ) && wb_data == $past(
      dec_data
  ));

  a_write_back_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_valid |-> result_valid && result_action == ACTION_WRITE_BACK);

  // Observe the actions
  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && result_action == ACTION_RETRY);

  c_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) wb_valid);

  c_erased_line :
  cover property (@(posedge clk) disable iff (!rst_n) dec_valid && dec_erased);

endmodule

bind mdc_dfi_subch mdc_err_mgr_sva u_err_mgr_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .dec_in_valid       (capture_done),
    .dec_in_burst       (captured_burst),
    .dec_in_erase_valid (erase_valid[decode_rank]),
    .dec_in_erase_device(erase_device[decode_rank]),
    .dec_valid          (read_tag_pop),
    .dec_data           (dec_data),
    .dec_status         (line_status),
    .dec_erased         (dec_erased),
    .line_valid         (read_tag_pop),
    .line_status        (line_status),
    .line_retry         (read_tag_head.retry),
    .rdret_valid        (rdret.valid),
    .rdret_error        (rdret.error),
    .rdret_data         (rdret.data),
    .mrg_valid          (wdb.mrg_valid),
    .wb_valid           (wdb.wb_valid),
    .wb_data            (wdb.wb_data),
    .result_action      (result_action_q),
    .result_valid       (result_valid_q)
);
