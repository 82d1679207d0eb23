// Queue age matrix and age counters

module mdc_txq_age
  import mdc_pkg::*;
#(
    parameter int AGE_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [AGE_W-1:0] age_cap,

    // Entry written by admission
    input logic admit_valid,
    input logic [QIDX_W-1:0] admit_idx,
    input logic admit_starved,

    output logic [QDEPTH-1:0][QDEPTH-1:0] older,
    output logic [QDEPTH-1:0] starved_next
);

  logic [QDEPTH-1:0][AGE_W-1:0] age_left_q;

  // Keep one flop per pair of entries
  for (genvar first = 0; first < QDEPTH; first++) begin : g_row
    assign older[first][first] = 1'b0;
    for (genvar second = first + 1; second < QDEPTH; second++) begin : g_pair
      logic first_older_q;

      // Make every admitted entry the youngest
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          first_older_q <= 1'b1;
        end else if (admit_valid && admit_idx == QIDX_W'(second)) begin
          first_older_q <= 1'b1;
        end else if (admit_valid && admit_idx == QIDX_W'(first)) begin
          first_older_q <= 1'b0;
        end
      end

      assign older[first][second] = first_older_q;
      assign older[second][first] = !first_older_q;
    end
  end

  // Count down to the age cap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_left_q <= '0;
    end else begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (admit_valid && admit_idx == QIDX_W'(entry)) begin
          age_left_q[entry] <= admit_starved ? '0 : age_cap;
        end else if (age_left_q[entry] != '0) begin
          age_left_q[entry] <= age_left_q[entry] - AGE_W'(1);
        end
      end
    end
  end

  // Find the entries whose count is zero in the next cycle
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if (admit_valid && admit_idx == QIDX_W'(entry)) begin
        starved_next[entry] = admit_starved || age_cap == '0;
      end else begin
        starved_next[entry] = age_left_q[entry] <= AGE_W'(1);
      end
    end
  end

endmodule
