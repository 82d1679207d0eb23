// Rolling activation counters

module mdc_refresh_raa
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RAA_W-1:0] manage_threshold,
    input logic [RAA_W-1:0] block_threshold,
    input logic [RAA_W-1:0] decrement,
    input logic [NUM_RANKS-1:0] populated,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] act,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] manage,
    output logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] rfm_req,
    output logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] act_block,
    output logic [NUM_RANKS-1:0] rank_block,
    output logic [NUM_RANKS-1:0][NUM_BANK-1:0] index_block
);

  localparam logic [RAA_W-1:0] COUNT_MAX = '1;
  localparam int LEVEL_W = RAA_W + 1;

  logic [RAA_W-1:0] step;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0][RAA_W-1:0] count_q;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0][RAA_W-1:0] count_d;

  // Counts after an activate and after refresh management
  // They are kept as nets, because synthesis would otherwise fold the late command bits into
  // the carry chain of one adder.
  (* keep *) logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0][RAA_W-1:0] count_plus;
  (* keep *) logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0][RAA_W-1:0] count_less;

  // Threshold levels of the count before this cycle's command
  logic manage_on;
  logic block_on;
  logic [LEVEL_W-1:0] manage_after_act;
  logic [LEVEL_W-1:0] manage_after_rfm;
  logic [LEVEL_W-1:0] block_after_act;
  logic [LEVEL_W-1:0] block_after_rfm;

  // Bank state after this cycle's command, compared ahead
  // The compares are kept as nets so that synthesis does not move them behind the late choice.
  (* keep *) logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] request_if_act;
  (* keep *) logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] request_if_rfm;
  (* keep *) logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] request_if_idle;
  (* keep *) logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] blocked_if_act;
  (* keep *) logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] blocked_if_rfm;
  (* keep *) logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] blocked_if_idle;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] request_d;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] blocked_d;

  // Take off at least one, so that a blocked bank always leaves its block
  assign step = (decrement == '0) ? RAA_W'(1) : decrement;

  // Form the counts that the cycle can leave
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int i = 0; i < BANKS_PER_RANK; i++) begin
        count_plus[r][i] = (count_q[r][i] != COUNT_MAX) ? count_q[r][i] + 1'b1 : count_q[r][i];
        count_less[r][i] = (count_q[r][i] > step) ? count_q[r][i] - step : '0;
      end
    end
  end

  // Count activates and take off the decrement at management
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int i = 0; i < BANKS_PER_RANK; i++) begin
        count_d[r][i] = count_q[r][i];
        if (act[r][i]) begin
          count_d[r][i] = count_plus[r][i];
        end else if (manage[r][i]) begin
          count_d[r][i] = count_less[r][i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // Move each threshold to the stored count
  // A count reaches threshold T after an activate when it is at T - 1, and after refresh
  // management when it is at T + step. Zero turns a threshold off, so T - 1 never wraps in use.
  assign manage_on = manage_threshold != '0;
  assign block_on = block_threshold != '0;
  assign manage_after_act = LEVEL_W'(manage_threshold) - 1'b1;
  assign manage_after_rfm = LEVEL_W'(manage_threshold) + LEVEL_W'(step);
  assign block_after_act = LEVEL_W'(block_threshold) - 1'b1;
  assign block_after_rfm = LEVEL_W'(block_threshold) + LEVEL_W'(step);

  // Compare every stored count three ways
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int i = 0; i < BANKS_PER_RANK; i++) begin
        logic [LEVEL_W-1:0] count;
        count = LEVEL_W'(count_q[r][i]);
        request_if_act[r][i] = count >= manage_after_act;
        request_if_rfm[r][i] = count >= manage_after_rfm;
        request_if_idle[r][i] = count >= LEVEL_W'(manage_threshold);
        blocked_if_act[r][i] = count >= block_after_act;
        blocked_if_rfm[r][i] = count >= block_after_rfm;
        blocked_if_idle[r][i] = count >= LEVEL_W'(block_threshold);
      end
    end
  end

  // Let the command of the cycle choose
  // An absent rank keeps its counts for when it returns, but asks for nothing meanwhile.
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int i = 0; i < BANKS_PER_RANK; i++) begin
        request_d[r][i] = populated[r] && manage_on && (act[r][i] ? request_if_act[r][i]
            : manage[r][i] ? request_if_rfm[r][i] : request_if_idle[r][i]);
        blocked_d[r][i] = populated[r] && block_on && (act[r][i] ? blocked_if_act[r][i]
            : manage[r][i] ? blocked_if_rfm[r][i] : blocked_if_idle[r][i]);
      end
    end
  end

  // Register the requests and blocks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rfm_req   <= '0;
      act_block <= '0;
    end else begin
      rfm_req   <= request_d;
      act_block <= blocked_d;
    end
  end

  // Sum the registered blocks per rank and bank index, a cycle after the blocks
  // The scheduler registers its check for queued hits on a blocked bank, so it sees a new
  // block a cycle late. A sum taken with the block would let the rank or bank index be closed
  // in that cycle, before the hits of the row that the blocking activate opened are seen.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_block  <= '0;
      index_block <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        logic [NUM_BANK-1:0] index_any;
        index_any = '0;
        for (int i = 0; i < BANKS_PER_RANK; i++) begin
          index_any[i%NUM_BANK] = index_any[i%NUM_BANK] || act_block[r][i];
        end
        rank_block[r]  <= index_any != '0;
        index_block[r] <= index_any;
      end
    end
  end

endmodule
