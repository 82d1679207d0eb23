// Oldest candidate by age matrix

module mdc_sched_oldest
  import mdc_pkg::*;
(
    input logic [QDEPTH-1:0] candidate,
    input logic [QDEPTH-1:0][QDEPTH-1:0] older,
    output logic [QDEPTH-1:0] oldest,
    output logic any
);

  // Keep a candidate that no other candidate is older than
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      logic beaten;
      beaten = 1'b0;
      for (int other = 0; other < QDEPTH; other++) begin
        beaten = beaten | (candidate[other] & older[other][entry]);
      end
      oldest[entry] = candidate[entry] && !beaten;
    end
  end

  assign any = candidate != '0;

endmodule
