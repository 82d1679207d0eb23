// Error cover points

module mdc_err_mgr_cover
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_SUBCH-1:0] line_valid,
    input err_line_t [NUM_SUBCH-1:0] line
);

  logic [NUM_SUBCH-1:0] corrected;
  logic [NUM_SUBCH-1:0] first_uncorrectable;
  logic [NUM_SUBCH-1:0] reread_uncorrectable;
  logic [NUM_SUBCH-1:0] poison_returned;

  // Sort the verdicts of both sub-channels
  always_comb begin
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      corrected[subch] = line_valid[subch] && line[subch].status == DEC_CORR;
      first_uncorrectable[subch] = line_valid[subch] && line[subch].status == DEC_UNCORR
          && !line[subch].retry;
      reread_uncorrectable[subch] = line_valid[subch] && line[subch].status == DEC_UNCORR
          && line[subch].retry;
      poison_returned[subch] = reread_uncorrectable[subch] && line[subch].kind == TAG_READ;
    end
  end

  c_correctable :
  cover property (@(posedge clk) disable iff (!rst_n) corrected != '0);

  c_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) first_uncorrectable != '0);

  c_uncorrectable_reread :
  cover property (@(posedge clk) disable iff (!rst_n) reread_uncorrectable != '0);

  c_poison_returned :
  cover property (@(posedge clk) disable iff (!rst_n) poison_returned != '0);

endmodule

bind mdc_err_mgr mdc_err_mgr_cover u_err_mgr_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .line_valid({err_b.line_valid, err_a.line_valid}),
    .line      ({err_b.line, err_a.line})
);
