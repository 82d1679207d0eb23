// Bank-group activation rate limiter

module mdc_refresh_limiter
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic freeze,
    input logic [HAMMER_W-1:0] sub_cycles,
    input logic [HAMMER_W-1:0] limit,
    input logic [NUM_RANKS-1:0][NUM_BG-1:0] act,
    output logic [NUM_RANKS-1:0][NUM_BG-1:0] act_block
);

  // The current sub-window and the eight before it
  localparam int SUB_WINDOWS = 9;
  localparam int SUM_W = HAMMER_W + 4;
  localparam logic [HAMMER_W-1:0] COUNT_MAX = '1;

  logic active;
  logic rollover;
  logic [HAMMER_W-1:0] timer_q;
  logic [NUM_RANKS-1:0][NUM_BG-1:0][SUB_WINDOWS-1:0][HAMMER_W-1:0] count_q;
  logic [NUM_RANKS-1:0][NUM_BG-1:0][SUB_WINDOWS-1:0][HAMMER_W-1:0] count_d;
  logic [NUM_RANKS-1:0][NUM_BG-1:0][SUM_W-1:0] sum_q;
  logic [NUM_RANKS-1:0][NUM_BG-1:0][SUM_W-1:0] sum_d;

  assign active = run && (sub_cycles != '0) && (limit != '0);

  // Time one sub-window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (!active || (!freeze && timer_q <= HAMMER_W'(1))) begin
      timer_q <= sub_cycles;
    end else if (!freeze) begin
      timer_q <= timer_q - 1'b1;
    end
  end

  // Stop the sub-windows with the timing counters, so that a replayed activate
  // falls in the sub-window of its original
  assign rollover = active && !freeze && (timer_q == HAMMER_W'(1));

  // Count activates in the current sub-window, then open a new one and drop the oldest
  // An activate in the last cycle of a sub-window belongs to that sub-window, so it is
  // added before the shift.
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int g = 0; g < NUM_BG; g++) begin
        logic counted;
        logic [HAMMER_W-1:0] current;
        counted = act[r][g] && (count_q[r][g][0] != COUNT_MAX);
        current = count_q[r][g][0] + HAMMER_W'(counted);
        count_d[r][g] = count_q[r][g];
        count_d[r][g][0] = current;
        sum_d[r][g] = sum_q[r][g] + SUM_W'(counted);
        if (rollover) begin
          count_d[r][g] = {count_q[r][g][SUB_WINDOWS-2:1], current, HAMMER_W'(0)};
          sum_d[r][g]   = sum_q[r][g] + SUM_W'(counted) - SUM_W'(count_q[r][g][SUB_WINDOWS-1]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      sum_q   <= '0;
    end else begin
      count_q <= count_d;
      sum_q   <= sum_d;
    end
  end

  // Block a bank group that has used its activates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_block <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int g = 0; g < NUM_BG; g++) begin
          act_block[r][g] <= active && (sum_d[r][g] >= SUM_W'(limit));
        end
      end
    end
  end

endmodule
