// Timing conversion to controller cycles

module mdc_regs_timing
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DDR5 parameters in tCK
    input logic [TCK_W-1:0] t_cl,
    input logic [TCK_W-1:0] t_cwl,
    input logic [TCK_W-1:0] t_rcd,
    input logic [TCK_W-1:0] t_rp,
    input logic [TCK_W-1:0] t_ras,
    input logic [TCK_W-1:0] t_rc,
    input logic [TCK_W-1:0] t_rrd_s,
    input logic [TCK_W-1:0] t_rrd_l,
    input logic [TCK_W-1:0] t_faw,
    input logic [TCK_W-1:0] t_ccd_s,
    input logic [TCK_W-1:0] t_ccd_l,
    input logic [TCK_W-1:0] t_ccd_l_wr,
    input logic [TCK_W-1:0] t_rdwr,
    input logic [TCK_W-1:0] t_wtr_s,
    input logic [TCK_W-1:0] t_wtr_l,
    input logic [TCK_W-1:0] t_rtp,
    input logic [TCK_W-1:0] t_wr,
    input logic [TCK_W-1:0] t_rtrs,
    input logic [TCK_W-1:0] t_rfc,
    input logic [TCK_W-1:0] t_rfcsb,
    input logic [TCK_W-1:0] t_rfm,
    input logic [TCK_W-1:0] t_rfmsb,
    input logic [TCK_W-1:0] t_refi,
    input logic [TCK_W-1:0] t_mrd,
    input logic [TCK_W-1:0] t_xp,
    input logic [TCK_W-1:0] t_xs,
    input logic [TCK_W-1:0] t_pd,
    input logic [TCK_W-1:0] t_cksre,
    input logic [TCK_W-1:0] t_refsbrd,
    input logic [TCK_W-1:0] t_cpded,
    input logic [TCK_W-1:0] t_cksrx,
    input logic [TCK_W-1:0] t_mrw,

    output timing_cyc_t tcyc
);

  // Sums of up to four parameters and small constants, in two's complement
  localparam int SUM_W = TCK_W + 3;
  localparam int PHASES_LOG2 = 2;
  localparam int ROUND_UP = NUM_PHASES - 1;
  localparam int BURST_TCK = BURST_BEATS / 2;
  localparam int ROW_AFTER_COL_TCK = ROW_PHASE - COL_PHASE;
  localparam logic [TCYC_W-1:0] COL_GAP_MIN = TCYC_W'(BURST_CYCLES);

  typedef enum logic [5:0] {
    CONV_ACT_TO_COL,
    CONV_ACT_TO_PRE,
    CONV_ACT_TO_ACT_BANK,
    CONV_PRE_TO_ACT,
    CONV_ACT_TO_ACT_S,
    CONV_ACT_TO_ACT_L,
    CONV_FAW,
    CONV_RD_TO_RD_S,
    CONV_RD_TO_RD_L,
    CONV_WR_TO_WR_S,
    CONV_WR_TO_WR_L,
    CONV_RD_TO_WR,
    CONV_WR_TO_RD_S,
    CONV_WR_TO_RD_L,
    CONV_RD_TO_RD_RANK,
    CONV_WR_TO_WR_RANK,
    CONV_WR_TO_RD_RANK,
    CONV_RD_TO_PRE,
    CONV_WR_TO_PRE,
    CONV_RDA_TO_ACT,
    CONV_WRA_TO_ACT,
    CONV_REFAB_TO_ANY,
    CONV_REFSB_TO_ANY,
    CONV_RFMAB_TO_ANY,
    CONV_RFMSB_TO_ANY,
    CONV_REFSB_TO_OTHER,
    CONV_MRW_TO_ANY,
    CONV_PD_EXIT,
    CONV_SR_EXIT,
    CONV_PD_MIN,
    CONV_SR_MIN,
    CONV_CPDED,
    CONV_MRW_TO_MRW,
    CONV_COUNT
  } conversion_e;

  localparam int NUM_CONV = int'(CONV_COUNT);

  logic signed [SUM_W-1:0] cl;
  logic signed [SUM_W-1:0] write_end;
  logic signed [SUM_W-1:0] burst;
  logic [NUM_CONV-1:0][SUM_W-1:0] tck_sum;
  logic [NUM_CONV-1:0][TCYC_W-1:0] minimum;
  logic [NUM_CONV-1:0][SUM_W-1:0] tck_sum_q;
  logic [NUM_CONV-1:0][TCYC_W-1:0] cycles;
  logic [REFI_W-1:0] refi_q;
  logic [TCK_W-1:0] rl_q;
  logic [TCK_W-1:0] wl_q;

  function automatic logic signed [SUM_W-1:0] widen(input logic [TCK_W-1:0] value);
    return SUM_W'(value);
  endfunction

  // Rounding up is monotonic, so the larger of two rounded rules is the rounded larger rule
  function automatic logic [TCYC_W-1:0] later(input logic [TCYC_W-1:0] first,
                                              input logic [TCYC_W-1:0] second);
    return (first > second) ? first : second;
  endfunction

  // Form each distance in tCK, rounded up to whole cycles later
  assign cl = widen(t_cl);
  assign burst = SUM_W'(BURST_TCK);
  assign write_end = widen(t_cwl) + burst;

  always_comb begin
    tck_sum[CONV_ACT_TO_COL] = widen(t_rcd) + SUM_W'(ROW_AFTER_COL_TCK);
    tck_sum[CONV_ACT_TO_PRE] = widen(t_ras);
    tck_sum[CONV_ACT_TO_ACT_BANK] = widen(t_rc);
    tck_sum[CONV_PRE_TO_ACT] = widen(t_rp);
    tck_sum[CONV_ACT_TO_ACT_S] = widen(t_rrd_s);
    tck_sum[CONV_ACT_TO_ACT_L] = widen(t_rrd_l);
    tck_sum[CONV_FAW] = widen(t_faw);
    tck_sum[CONV_RD_TO_RD_S] = widen(t_ccd_s);
    tck_sum[CONV_RD_TO_RD_L] = widen(t_ccd_l);
    tck_sum[CONV_WR_TO_WR_S] = widen(t_ccd_s);
    tck_sum[CONV_WR_TO_WR_L] = widen(t_ccd_l_wr);
    tck_sum[CONV_RD_TO_WR] = widen(t_rdwr);
    tck_sum[CONV_WR_TO_RD_S] = write_end + widen(t_wtr_s);
    tck_sum[CONV_WR_TO_RD_L] = write_end + widen(t_wtr_l);
    tck_sum[CONV_RD_TO_RD_RANK] = burst + widen(t_rtrs);
    tck_sum[CONV_WR_TO_WR_RANK] = burst + widen(t_rtrs);
    tck_sum[CONV_WR_TO_RD_RANK] = write_end + widen(t_rtrs) - cl;
    tck_sum[CONV_RD_TO_PRE] = widen(t_rtp) - SUM_W'(ROW_AFTER_COL_TCK);
    tck_sum[CONV_WR_TO_PRE] = write_end + widen(t_wr) - SUM_W'(ROW_AFTER_COL_TCK);
    tck_sum[CONV_RDA_TO_ACT] = widen(t_rtp) + widen(t_rp) - SUM_W'(ROW_AFTER_COL_TCK);
    tck_sum[CONV_WRA_TO_ACT] = write_end + widen(t_wr) + widen(t_rp) - SUM_W'(ROW_AFTER_COL_TCK);
    tck_sum[CONV_REFAB_TO_ANY] = widen(t_rfc);
    tck_sum[CONV_REFSB_TO_ANY] = widen(t_rfcsb);
    tck_sum[CONV_RFMAB_TO_ANY] = widen(t_rfm);
    tck_sum[CONV_RFMSB_TO_ANY] = widen(t_rfmsb);
    tck_sum[CONV_REFSB_TO_OTHER] = widen(t_refsbrd);
    tck_sum[CONV_MRW_TO_ANY] = widen(t_mrd);
    tck_sum[CONV_PD_EXIT] = widen(t_xp);
    tck_sum[CONV_SR_EXIT] = widen(t_xs);
    tck_sum[CONV_PD_MIN] = widen(t_pd);
    tck_sum[CONV_SR_MIN] = widen(t_cksre) + widen(t_cksrx);
    tck_sum[CONV_CPDED] = widen(t_cpded);
    tck_sum[CONV_MRW_TO_MRW] = widen(t_mrw);
  end

  // Keep column-to-column distances at one burst or more
  always_comb begin
    minimum = '0;
    minimum[CONV_RD_TO_RD_S] = COL_GAP_MIN;
    minimum[CONV_RD_TO_RD_L] = COL_GAP_MIN;
    minimum[CONV_WR_TO_WR_S] = COL_GAP_MIN;
    minimum[CONV_WR_TO_WR_L] = COL_GAP_MIN;
    minimum[CONV_RD_TO_WR] = COL_GAP_MIN;
    minimum[CONV_RD_TO_RD_RANK] = COL_GAP_MIN;
    minimum[CONV_WR_TO_WR_RANK] = COL_GAP_MIN;
    minimum[CONV_WR_TO_RD_RANK] = COL_GAP_MIN;
  end

  // Register the sums with the rounding term added
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tck_sum_q <= '0;
      refi_q <= '0;
      rl_q <= '0;
      wl_q <= '0;
    end else begin
      for (int i = 0; i < NUM_CONV; i++) begin
        tck_sum_q[i] <= tck_sum[i] + SUM_W'(ROUND_UP);
      end
      refi_q <= REFI_W'(t_refi >> PHASES_LOG2);
      rl_q   <= t_cl;
      wl_q   <= t_cwl;
    end
  end

  // Divide by four, clamp below at the minimum and above at the counter width
  always_comb begin
    for (int i = 0; i < NUM_CONV; i++) begin
      logic signed [SUM_W-1:0] quotient;
      quotient = $signed(tck_sum_q[i]) >>> PHASES_LOG2;
      if (quotient[SUM_W-1] || quotient < SUM_W'(minimum[i])) begin
        cycles[i] = minimum[i];
      end else if (quotient > SUM_W'({TCYC_W{1'b1}})) begin
        cycles[i] = {TCYC_W{1'b1}};
      end else begin
        cycles[i] = TCYC_W'(quotient);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tcyc <= '0;
    end else begin
      tcyc.act_to_col <= cycles[CONV_ACT_TO_COL];
      tcyc.act_to_pre <= cycles[CONV_ACT_TO_PRE];
      tcyc.act_to_act_bank <= cycles[CONV_ACT_TO_ACT_BANK];
      tcyc.pre_to_act <= cycles[CONV_PRE_TO_ACT];
      tcyc.act_to_act_s <= cycles[CONV_ACT_TO_ACT_S];
      tcyc.act_to_act_l <= cycles[CONV_ACT_TO_ACT_L];
      tcyc.faw <= cycles[CONV_FAW];
      tcyc.rd_to_rd_s <= cycles[CONV_RD_TO_RD_S];
      tcyc.rd_to_rd_l <= cycles[CONV_RD_TO_RD_L];
      tcyc.wr_to_wr_s <= cycles[CONV_WR_TO_WR_S];
      tcyc.wr_to_wr_l <= cycles[CONV_WR_TO_WR_L];
      tcyc.rd_to_wr <= cycles[CONV_RD_TO_WR];
      tcyc.wr_to_rd_s <= cycles[CONV_WR_TO_RD_S];
      tcyc.wr_to_rd_l <= cycles[CONV_WR_TO_RD_L];
      tcyc.rd_to_rd_rank <= cycles[CONV_RD_TO_RD_RANK];
      tcyc.wr_to_wr_rank <= cycles[CONV_WR_TO_WR_RANK];
      tcyc.wr_to_rd_rank <= cycles[CONV_WR_TO_RD_RANK];
      tcyc.rd_to_pre <= cycles[CONV_RD_TO_PRE];
      tcyc.wr_to_pre <= cycles[CONV_WR_TO_PRE];
      tcyc.rda_to_act <= cycles[CONV_RDA_TO_ACT];
      tcyc.wra_to_act <= cycles[CONV_WRA_TO_ACT];
      tcyc.refab_to_any <= cycles[CONV_REFAB_TO_ANY];
      tcyc.refsb_to_any <= cycles[CONV_REFSB_TO_ANY];
      tcyc.rfmab_to_any <= cycles[CONV_RFMAB_TO_ANY];
      tcyc.rfmsb_to_any <= cycles[CONV_RFMSB_TO_ANY];
      tcyc.refsb_to_other <= cycles[CONV_REFSB_TO_OTHER];
      tcyc.mrw_to_any <= later(cycles[CONV_MRW_TO_ANY], cycles[CONV_MRW_TO_MRW]);
      tcyc.pd_exit <= cycles[CONV_PD_EXIT];
      tcyc.sr_exit <= cycles[CONV_SR_EXIT];
      tcyc.pd_min <= later(cycles[CONV_PD_MIN], cycles[CONV_CPDED]);
      tcyc.sr_min <= later(cycles[CONV_SR_MIN], cycles[CONV_CPDED]);
      tcyc.refi <= refi_q;
      tcyc.rl_tck <= rl_q;
      tcyc.wl_tck <= wl_q;
    end
  end

endmodule
