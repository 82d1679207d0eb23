// Scrub and retirement cover points of one sub-channel

module mdc_subch_cover
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic scrub_valid,
    input logic scrub_grant,
    input logic [RANK_W-1:0] scrub_rank,
    input logic line_valid,
    input tag_kind_e line_kind,
    input dec_status_e line_status,
    input logic line_retry,
    input logic [RANK_W-1:0] line_rank,
    input logic [NUM_RANKS-1:0] erase_valid
);

  localparam int COUNT_W = QIDX_W + 1;

  logic [NUM_RANKS-1:0][COUNT_W-1:0] scrub_lines_q;
  logic [NUM_RANKS-1:0] erase_q;
  logic scrub_done;
  logic retired_in_scrub;

  // Count scrub lines of each rank from admission to their final verdict
  // An uncorrectable first read is re-read, so only the second verdict ends the line.
  assign scrub_done = line_valid && line_kind == TAG_SCRUB
      && !(line_status == DEC_UNCORR && !line_retry);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_lines_q <= '0;
      erase_q <= '0;
    end else begin
      erase_q <= erase_valid;
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        logic add;
        logic take;
        add = scrub_valid && scrub_grant && scrub_rank == RANK_W'(rank);
        take = scrub_done && line_rank == RANK_W'(rank) && scrub_lines_q[rank] != '0;
        if (add && !take) begin
          scrub_lines_q[rank] <= scrub_lines_q[rank] + COUNT_W'(1);
        end else if (take && !add) begin
          scrub_lines_q[rank] <= scrub_lines_q[rank] - COUNT_W'(1);
        end
      end
    end
  end

  // Find a retirement while scrub lines of its rank are queued or in flight
  always_comb begin
    retired_in_scrub = 1'b0;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      if (erase_valid[rank] && !erase_q[rank] && scrub_lines_q[rank] != '0) begin
        retired_in_scrub = 1'b1;
      end
    end
  end

  c_retire_during_scrub :
  cover property (@(posedge clk) disable iff (!rst_n) retired_in_scrub);

endmodule

bind mdc_subch mdc_subch_cover u_subch_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .scrub_valid(scrub_if.valid),
    .scrub_grant(scrub_if.grant),
    .scrub_rank (scrub_if.line.loc.rank),
    .line_valid (err.line_valid),
    .line_kind  (err.line.kind),
    .line_status(err.line.status),
    .line_retry (err.line.retry),
    .line_rank  (err.line_loc.rank),
    .erase_valid(err.erase_valid)
);
