// Timing ready counter

module mdc_timing_counter
  import mdc_pkg::*;
#(
    parameter int WIDTH = TCYC_W
) (
    input logic clk,
    input logic rst_n,
    input logic freeze,
    input logic load,
    input logic [WIDTH-1:0] load_value,
    output logic ready_next
);

  logic [WIDTH-1:0] count_q;
  logic [WIDTH-1:0] count_d;
  logic [WIDTH-1:0] count_down;
  logic take_load;

  // Count down and stop at zero
  assign count_down = (count_q == '0) ? '0 : count_q - 1'b1;

  // Keep the later of the running and the new deadline
  assign take_load  = load && (load_value >= count_q);

  always_comb begin
    count_d = count_q;
    if (!freeze) begin
      count_d = take_load ? load_value : count_down;
    end
  end

  // Predict zero one cycle ahead
  always_comb begin
    if (freeze) begin
      ready_next = (count_q == '0);
    end else begin
      ready_next = (count_q <= WIDTH'(1)) && !(load && (load_value != '0));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

endmodule
