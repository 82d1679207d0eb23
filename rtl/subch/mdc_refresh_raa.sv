// Rolling activation counters

module mdc_refresh_raa
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RAA_W-1:0] manage_threshold,
    input logic [RAA_W-1:0] block_threshold,
    input logic [RAA_W-1:0] decrement,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] act,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] manage,
    output logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] rfm_req,
    output logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] act_block,
    output logic [NUM_RANKS-1:0] rank_block,
    output logic [NUM_RANKS-1:0][NUM_BANK-1:0] index_block
);

  localparam logic [RAA_W-1:0] COUNT_MAX = '1;

  logic [RAA_W-1:0] step;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0][RAA_W-1:0] count_q;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0][RAA_W-1:0] count_d;

  // Take off at least one, so that a blocked bank always leaves its block
  assign step = (decrement == '0) ? RAA_W'(1) : decrement;

  // Count activates and take off the decrement at management
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int i = 0; i < BANKS_PER_RANK; i++) begin
        count_d[r][i] = count_q[r][i];
        if (act[r][i] && (count_q[r][i] != COUNT_MAX)) begin
          count_d[r][i] = count_q[r][i] + 1'b1;
        end else if (manage[r][i]) begin
          count_d[r][i] = (count_q[r][i] > step) ? count_q[r][i] - step : '0;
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

  // Compare with the thresholds; zero turns a threshold off
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rfm_req <= '0;
      act_block <= '0;
      rank_block <= '0;
      index_block <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        logic [NUM_BANK-1:0] index_any;
        index_any = '0;
        for (int i = 0; i < BANKS_PER_RANK; i++) begin
          logic blocked;
          blocked = (block_threshold != '0) && (count_d[r][i] >= block_threshold);
          rfm_req[r][i] <= (manage_threshold != '0) && (count_d[r][i] >= manage_threshold);
          act_block[r][i] <= blocked;
          index_any[i%NUM_BANK] = index_any[i%NUM_BANK] || blocked;
        end
        rank_block[r]  <= index_any != '0;
        index_block[r] <= index_any;
      end
    end
  end

endmodule
