// Admission cover points

module mdc_admit_cover
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_SOURCES-1:0] valid,
    input logic [NUM_SOURCES-1:0] starved,
    input logic [NUM_SOURCES-1:0] urgent,
    input logic [NUM_SOURCES-1:0] grant,
    input logic queue_free
);

  localparam logic [NUM_SOURCES-1:0] PORTS = {1'b0, {NUM_PORTS{1'b1}}};
  localparam logic [NUM_SOURCES-1:0] SCRUB = {1'b1, {NUM_PORTS{1'b0}}};

  logic [NUM_SOURCES-1:0] plain;

  // Offers in no priority class
  assign plain = valid & ~starved & ~urgent;

  // Each class wins against a waiting offer of a lower class
  c_admit_starved_wins :
  cover property (@(posedge clk) disable iff (!rst_n)
      (grant & starved) != '0 && (valid & ~starved) != '0);

  c_admit_urgent_wins :
  cover property (@(posedge clk) disable iff (!rst_n)
      (grant & urgent & ~starved & PORTS) != '0 && (plain & PORTS) != '0);

  c_admit_weighted_wins :
  cover property (@(posedge clk) disable iff (!rst_n)
      (grant & plain & PORTS) != '0 && (plain & SCRUB) != '0);

  c_admit_scrub_wins :
  cover property (@(posedge clk) disable iff (!rst_n) (grant & plain & SCRUB) != '0);

  // A full queue with every port offering
  c_queue_full_all_ports :
  cover property (@(posedge clk) disable iff (!rst_n) !queue_free && (valid & PORTS) == PORTS);

endmodule

bind mdc_admit mdc_admit_cover u_admit_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid     ({scrub.valid, port3.valid, port2.valid, port1.valid, port0.valid}),
    .starved   ({scrub.line.starved, port3.line.starved, port2.line.starved, port1.line.starved,
                 port0.line.starved}),
    .urgent    ({scrub.line.urgent, port3.line.urgent, port2.line.urgent, port1.line.urgent,
                 port0.line.urgent}),
    .grant     ({scrub.grant, port3.grant, port2.grant, port1.grant, port0.grant}),
    .queue_free(queue.free_valid)
);
