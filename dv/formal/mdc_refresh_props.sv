// Row-hammer properties

module mdc_refresh_props
  import mdc_pkg::*;
#(
    parameter int TRACK_ACTS = 4,
    parameter int AGE_W = 8,
    parameter bit CHECK_COUNT = 1'b1,
    parameter bit CHECK_RATE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic [RANK_W-1:0] watch_rank,
    input logic [BG_W-1:0] watch_bg,
    input logic [BANK_W-1:0] watch_bank,

    // Thresholds
    input logic enable,
    input logic [RAA_W-1:0] raa_block,
    input logic [HAMMER_W-1:0] sub_cycles,
    input logic [HAMMER_W-1:0] limit,

    // Row commands and blocks
    input logic row_valid,
    input cmd_kind_e row_kind,
    input logic [RANK_W-1:0] row_rank,
    input logic [BG_W-1:0] row_bg,
    input logic [BANK_W-1:0] row_bank,
    input logic bank_blocked,
    input logic group_blocked
);

  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  logic [RAA_W:0] since_rfm_q;
  logic [TRACK_ACTS-1:0][AGE_W-1:0] act_age_q;
  logic bank_act;
  logic group_act;
  logic bank_managed;
  logic [AGE_W-1:0] limit_age;
  logic [HAMMER_W+3:0] window;

  // Decode commands to the watched bank and bank group
  assign group_act = row_valid && row_kind == CMD_ACT && row_rank == watch_rank
      && row_bg == watch_bg;
  assign bank_act = group_act && row_bank == watch_bank;
  assign bank_managed = row_valid && row_rank == watch_rank
      && (row_kind == CMD_RFMAB || (row_kind == CMD_RFMSB && row_bank == watch_bank));

  // Count activates of the bank since its last refresh management
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_rfm_q <= '0;
    end else if (bank_managed) begin
      since_rfm_q <= '0;
    end else if (bank_act && since_rfm_q != '1) begin
      since_rfm_q <= since_rfm_q + 1'b1;
    end
  end

  // Keep the ages of the latest activates of the bank group
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_age_q <= {TRACK_ACTS{AGE_MAX}};
    end else begin
      for (int slot = 0; slot < TRACK_ACTS; slot++) begin
        if (act_age_q[slot] != AGE_MAX) begin
          act_age_q[slot] <= act_age_q[slot] + 1'b1;
        end
      end
      if (group_act) begin
        act_age_q[0] <= AGE_W'(1);
        for (int slot = 1; slot < TRACK_ACTS; slot++) begin
          act_age_q[slot] <= act_age_q[slot-1] == AGE_MAX ? AGE_MAX : act_age_q[slot-1] + 1'b1;
        end
      end
    end
  end

  // An activate may follow the activate LIMIT places before it only after eight whole sub-windows
  assign window = (HAMMER_W + 4)'(sub_cycles) << 3;
  assign limit_age = (limit != '0 && limit <= HAMMER_W'(TRACK_ACTS)) ? act_age_q[limit-1] : AGE_MAX;

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Start in reset
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Keep the scheduler to the blocks
  always_comb begin
    if (!rst_n) begin
      assume (!row_valid);
    end else begin
      assume (!(row_valid && row_kind == CMD_ACT && row_rank == watch_rank && row_bg == watch_bg
          && (group_blocked || (row_bank == watch_bank && bank_blocked))));
    end
  end

  // Check the activate count and rate
  always_comb begin
    if (started_q && rst_n) begin
      if (CHECK_COUNT) begin
        assert (raa_block == '0 || since_rfm_q <= {1'b0, raa_block});
      end
      if (CHECK_RATE) begin
        assert (!(group_act && enable && sub_cycles != '0 && limit != '0)
            || limit_age == AGE_MAX || (HAMMER_W + 4)'(limit_age) > window);
      end
    end
  end

  // Reach the activate threshold and the rate limit
  always_comb begin
    if (started_q && rst_n) begin
      if (CHECK_COUNT) begin
        cover (raa_block > 2 && since_rfm_q == {1'b0, raa_block});
      end
      if (CHECK_RATE) begin
        cover (enable && limit == 2 && sub_cycles == 1 && group_act && limit_age == 9);
      end
    end
  end
`else
  a_act_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_kind == CMD_ACT && row_rank == watch_rank && row_bg == watch_bg
      |-> !group_blocked && !(row_bank == watch_bank && bank_blocked))
  else $fatal(1, "%m failed");

  a_acts_per_rfm :
  assert property (@(posedge clk) disable iff (!rst_n)
      raa_block == '0 || since_rfm_q <= {1'b0, raa_block})
  else $fatal(1, "%m failed");

  a_act_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_act && enable && sub_cycles != '0 && limit != '0 && limit_age != AGE_MAX
      |-> (HAMMER_W + 4)'(limit_age) > window)
  else $fatal(1, "%m failed");
`endif

endmodule
