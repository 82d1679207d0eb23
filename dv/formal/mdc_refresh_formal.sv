// Row-hammer proof top

module mdc_refresh_formal
  import mdc_pkg::*;
#(
    parameter int MAX_BLOCK = 15,
    parameter int MAX_SUB_CYCLES = 3,
    parameter int MAX_LIMIT = 3,
    parameter int WATCH_RANK = 1,
    parameter int WATCH_BG = 5,
    parameter int WATCH_BANK = 2,
    parameter bit CHECK_COUNT = 1'b1,
    parameter bit CHECK_RATE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input sched_cfg_t cfg,
    input timing_cyc_t tcyc,
    input logic started,
    input logic freeze,
    input logic row_valid,
    input dfi_cmd_t row_cmd
);

  mdc_issue_if issue ();
  mdc_refresh_if req ();

  localparam logic [RANK_W-1:0] RANK = RANK_W'(WATCH_RANK);
  localparam logic [BG_W-1:0] BG = BG_W'(WATCH_BG);
  localparam logic [BANK_W-1:0] BANK = BANK_W'(WATCH_BANK);

  assign issue.col_valid = 1'b0;
  assign issue.col_cmd   = '0;
  assign issue.col_tag   = '0;
  assign issue.row_valid = row_valid;
  assign issue.row_cmd   = row_cmd;

  mdc_refresh u_refresh (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tcyc(tcyc),
      .started(started),
      .freeze(freeze),
      .issue(issue),
      .req(req)
  );

  mdc_refresh_props #(
      .TRACK_ACTS(MAX_LIMIT),
      .AGE_W(6),
      .CHECK_COUNT(CHECK_COUNT),
      .CHECK_RATE(CHECK_RATE)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .watch_rank(RANK),
      .watch_bg(BG),
      .watch_bank(BANK),
      .enable(cfg.enable),
      .raa_block(cfg.raa_block),
      .sub_cycles(cfg.hammer_sub_cycles),
      .limit(cfg.hammer_limit),
      .row_valid(row_valid),
      .row_kind(row_cmd.kind),
      .row_rank(row_cmd.rank),
      .row_bg(row_cmd.bg),
      .row_bank(row_cmd.bank),
      .bank_blocked(req.bank_act_block[WATCH_RANK][WATCH_BG*NUM_BANK+WATCH_BANK]),
      .group_blocked(req.bg_act_block[WATCH_RANK][WATCH_BG])
  );

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Hold the registers and keep the thresholds small
  always_ff @(posedge clk) begin
    if (started_q) begin
      assume (cfg == $past(cfg));
      assume (tcyc == $past(tcyc));
    end
  end

  always_comb begin
    assume (cfg.raa_block <= RAA_W'(MAX_BLOCK));
    assume (cfg.raa_manage <= RAA_W'(MAX_BLOCK));
    assume (cfg.raa_decrement <= RAA_W'(MAX_BLOCK));
    assume (cfg.hammer_sub_cycles <= HAMMER_W'(MAX_SUB_CYCLES));
    assume (cfg.hammer_limit <= HAMMER_W'(MAX_LIMIT));
  end

  // Send no command to an absent rank, as the address mapper never maps one there
  always_comb begin
    assume (!row_valid || cfg.two_ranks || row_cmd.rank == '0);
  end

  // Check that the request and block flops hold the levels of the stored counts
  // They are loaded from compares made a cycle ahead, so this shows that the command
  // between the compare and the flop is counted.
  localparam int WATCH_INDEX = WATCH_BG * NUM_BANK + WATCH_BANK;
  localparam int SUM_W = HAMMER_W + 4;

  logic [RAA_W-1:0] watch_count;
  logic limiter_active;
  logic [SUM_W-1:0] watch_sum;
  logic [SUM_W-1:0] watch_kept;
  logic [HAMMER_W-1:0] watch_oldest;

  assign watch_count = u_refresh.u_raa.count_q[WATCH_RANK][WATCH_INDEX];
  assign limiter_active = u_refresh.u_limiter.active;
  assign watch_sum = u_refresh.u_limiter.sum_q[WATCH_RANK][WATCH_BG];
  assign watch_kept = u_refresh.u_limiter.kept_q[WATCH_RANK][WATCH_BG];
  assign watch_oldest = u_refresh.u_limiter.count_q[WATCH_RANK][WATCH_BG][8];

  always_comb begin
    if (started_q && rst_n) begin
      if (CHECK_COUNT) begin
        assert (req.bank_act_block[WATCH_RANK][WATCH_INDEX]
            == (cfg.raa_block != '0 && watch_count >= cfg.raa_block));
        assert (req.rfm_req[WATCH_RANK][WATCH_INDEX]
            == (cfg.raa_manage != '0 && watch_count >= cfg.raa_manage));
      end
      if (CHECK_RATE) begin
        assert (watch_kept == watch_sum - SUM_W'(watch_oldest));
        assert (req.bg_act_block[WATCH_RANK][WATCH_BG]
            == (limiter_active && watch_sum >= SUM_W'(cfg.hammer_limit)));
      end
    end
  end
`endif

endmodule
