// Admission arbiter checks

module mdc_admit_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_SOURCES-1:0] starved_req,
    input logic [NUM_SOURCES-1:0] oldest,
    input logic [NUM_SOURCES-1:0] grant,
    input logic [NUM_SOURCES-1:0][ADMIT_AGE_W-1:0] offer_age
);

  logic [NUM_SOURCES-1:0][ADMIT_AGE_W-1:0] past_age_q;
  logic [NUM_SOURCES-1:0] past_grant_q;
  logic [NUM_SOURCES-1:0] younger_starved;

  // Keep last cycle's ages and grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_age_q   <= '0;
      past_grant_q <= '0;
    end else begin
      past_age_q   <= offer_age;
      past_grant_q <= grant;
    end
  end

  // Find starved offers that the granted one should have waited for
  always_comb begin
    younger_starved = '0;
    for (int winner = 0; winner < NUM_SOURCES; winner++) begin
      for (int other = 0; other < NUM_SOURCES; other++) begin
        if (grant[winner] && starved_req[winner] && starved_req[other] && other != winner
            && !past_grant_q[other]) begin
          younger_starved[other] = past_grant_q[winner]
              || past_age_q[other] > past_age_q[winner]
              || (past_age_q[other] == past_age_q[winner] && other < winner);
        end
      end
    end
  end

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

  // Grant the first class by last cycle's ages
  a_first_class_oldest :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) younger_starved == '0)
  else $error("granted %b ahead of older starved offers %b", grant, younger_starved);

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
    .grant      (grant),
    .offer_age  (offer_age)
);
