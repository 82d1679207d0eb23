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

  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  logic [QDEPTH-1:0][AGE_W-1:0] age_q;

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

  // Count each entry's age up from its admission
  // An entry admitted starved starts at the largest age, so every cap passes it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= '0;
    end else begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (admit_valid && admit_idx == QIDX_W'(entry)) begin
          age_q[entry] <= admit_starved ? AGE_MAX : AGE_W'(1);
        end else if (age_q[entry] != AGE_MAX) begin
          age_q[entry] <= age_q[entry] + AGE_W'(1);
        end
      end
    end
  end

  // Compare the age of the next cycle with the present cap
  // The age saturates at the largest cap, which only a larger age passes, so
  // the compare is made one cycle ahead.
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if (admit_valid && admit_idx == QIDX_W'(entry)) begin
        starved_next[entry] = admit_starved || age_cap == '0;
      end else begin
        starved_next[entry] = age_q[entry] >= age_cap;
      end
    end
  end

endmodule
