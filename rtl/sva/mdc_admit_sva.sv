// Admission arbiter checks

module mdc_admit_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_SOURCES-1:0] starved_req,
    input logic [NUM_SOURCES-1:0] oldest,
    input logic [NUM_SOURCES-1:0] grant
);

  // Grant one source at most
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(grant))
  else $error("admission granted %b", grant);

  // Find exactly one oldest starved offer
  a_oldest_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      starved_req != '0 |-> $onehot(oldest))
  else $error("starved offers %b gave oldest %b", starved_req, oldest);

  // Give a starved class slot to its oldest offer
  a_starved_grant :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      starved_req != '0 |-> grant == oldest)
  else $error("starved offers %b, oldest %b, granted %b", starved_req, oldest, grant);

  // Observe a port and the scrubber in the first class together
  c_scrub_beside_port :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      starved_req[SCRUB_SOURCE] && starved_req[NUM_PORTS-1:0] != '0);

endmodule

bind mdc_admit mdc_admit_sva u_admit_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .starved_req(starved_req),
    .oldest     (oldest),
    .grant      (grant)
);
