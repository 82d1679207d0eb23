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
  logic [HAMMER_W-1:0] limit_after_act;
  logic [HAMMER_W-1:0] timer_q;
  logic [NUM_RANKS-1:0][NUM_BG-1:0][SUB_WINDOWS-1:0][HAMMER_W-1:0] count_q;
  logic [NUM_RANKS-1:0][NUM_BG-1:0][SUB_WINDOWS-1:0][HAMMER_W-1:0] count_d;
  logic [NUM_RANKS-1:0][NUM_BG-1:0][SUM_W-1:0] sum_q;
  logic [NUM_RANKS-1:0][NUM_BG-1:0][SUM_W-1:0] sum_d;
  logic [NUM_RANKS-1:0][NUM_BG-1:0][SUM_W-1:0] kept_q;
  logic [NUM_RANKS-1:0][NUM_BG-1:0][SUM_W-1:0] kept_d;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] blocked_d;

  // Counts and sums for each outcome of the cycle
  // They are kept as nets, because synthesis would otherwise fold the late activate bit into
  // their carry chains as a carry input.
  (* keep *) logic [NUM_RANKS-1:0][NUM_BG-1:0][HAMMER_W-1:0] current_plus;
  (* keep *) logic [NUM_RANKS-1:0][NUM_BG-1:0][SUM_W-1:0] sum_plus;
  (* keep *) logic [NUM_RANKS-1:0][NUM_BG-1:0][SUM_W-1:0] kept_plus;
  (* keep *) logic [NUM_RANKS-1:0][NUM_BG-1:0][SUM_W-1:0] shifted;
  (* keep *) logic [NUM_RANKS-1:0][NUM_BG-1:0][SUM_W-1:0] shifted_plus;

  // Limit compares for each outcome, kept as nets so that they stay ahead of the late choice
  (* keep *) logic [NUM_RANKS-1:0][NUM_BG-1:0] sum_full;
  (* keep *) logic [NUM_RANKS-1:0][NUM_BG-1:0] sum_full_after_act;
  (* keep *) logic [NUM_RANKS-1:0][NUM_BG-1:0] kept_full;
  (* keep *) logic [NUM_RANKS-1:0][NUM_BG-1:0] kept_full_after_act;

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

  // A sum reaches the limit after an activate when it stands one below it
  assign limit_after_act = limit - 1'b1;

  // Form each count, sum and compare that the cycle can leave
  // Beside the sum of all nine sub-windows, the sum of the eight that a rollover keeps is
  // held, so that no sum is taken apart in the cycle that compares it.
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int g = 0; g < NUM_BG; g++) begin
        current_plus[r][g] = count_q[r][g][0] + 1'b1;
        sum_plus[r][g] = sum_q[r][g] + 1'b1;
        kept_plus[r][g] = kept_q[r][g] + 1'b1;
        shifted[r][g] = kept_q[r][g] - SUM_W'(count_q[r][g][SUB_WINDOWS-2]);
        shifted_plus[r][g] = kept_plus[r][g] - SUM_W'(count_q[r][g][SUB_WINDOWS-2]);

        // Compare the sums ahead, one below the limit where an activate adds one
        sum_full[r][g] = sum_q[r][g] >= SUM_W'(limit);
        sum_full_after_act[r][g] = sum_q[r][g] >= SUM_W'(limit_after_act);
        kept_full[r][g] = kept_q[r][g] >= SUM_W'(limit);
        kept_full_after_act[r][g] = kept_q[r][g] >= SUM_W'(limit_after_act);
      end
    end
  end

  // Count activates in the current sub-window, then open a new one and drop the oldest
  // An activate in the last cycle of a sub-window belongs to that sub-window, so it is
  // added before the shift. The rollover and the late activate bit only choose among
  // sums and compares made from registers.
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int g = 0; g < NUM_BG; g++) begin
        logic counted;
        logic [HAMMER_W-1:0] current;

        // Choose by the rollover and the activate
        counted = act[r][g] && (count_q[r][g][0] != COUNT_MAX);
        current = counted ? current_plus[r][g] : count_q[r][g][0];
        count_d[r][g] = count_q[r][g];
        count_d[r][g][0] = current;
        if (rollover) begin
          count_d[r][g] = {count_q[r][g][SUB_WINDOWS-2:1], current, HAMMER_W'(0)};
          sum_d[r][g] = counted ? kept_plus[r][g] : kept_q[r][g];
          kept_d[r][g] = counted ? shifted_plus[r][g] : shifted[r][g];
          blocked_d[r][g] = active && (counted ? kept_full_after_act[r][g] : kept_full[r][g]);
        end else begin
          sum_d[r][g] = counted ? sum_plus[r][g] : sum_q[r][g];
          kept_d[r][g] = counted ? kept_plus[r][g] : kept_q[r][g];
          blocked_d[r][g] = active && (counted ? sum_full_after_act[r][g] : sum_full[r][g]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      sum_q   <= '0;
      kept_q  <= '0;
    end else begin
      count_q <= count_d;
      sum_q   <= sum_d;
      kept_q  <= kept_d;
    end
  end

  // Block a bank group that has used its activates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_block <= '0;
    end else begin
      act_block <= blocked_d;
    end
  end

endmodule
