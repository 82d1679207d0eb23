// Timing engine readiness, TIMING_LOOKAHEAD cycles ahead of issue

interface mdc_timing_if;
  import mdc_pkg::*;

  // Per bank, indexed [rank][bg * NUM_BANK + bank]
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_act_ok;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_pre_ok;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_rd_ok;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_wr_ok;

  // Per bank group
  logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_act_ok;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_rd_ok;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_wr_ok;

  // Per rank
  logic [NUM_RANKS-1:0] rank_act_ok;
  logic [NUM_RANKS-1:0] rank_rd_ok;
  logic [NUM_RANKS-1:0] rank_wr_ok;
  logic [NUM_RANKS-1:0] rank_ref_ok;
  logic [NUM_RANKS-1:0] rank_mrw_ok;
  logic [NUM_RANKS-1:0] rank_pd_ok;

  // Same-bank refresh and an activate two cycles after an activate issuing now
  logic [NUM_RANKS-1:0] rank_refsb_ok;
  logic [NUM_RANKS-1:0] rank_act_spaced_ok;

  modport engine(
      output bank_act_ok,
      output bank_pre_ok,
      output bank_rd_ok,
      output bank_wr_ok,
      output bg_act_ok,
      output bg_rd_ok,
      output bg_wr_ok,
      output rank_act_ok,
      output rank_rd_ok,
      output rank_wr_ok,
      output rank_ref_ok,
      output rank_mrw_ok,
      output rank_pd_ok,
      output rank_refsb_ok,
      output rank_act_spaced_ok
  );

  modport sched(
      input bank_act_ok,
      input bank_pre_ok,
      input bank_rd_ok,
      input bank_wr_ok,
      input bg_act_ok,
      input bg_rd_ok,
      input bg_wr_ok,
      input rank_act_ok,
      input rank_rd_ok,
      input rank_wr_ok,
      input rank_ref_ok,
      input rank_mrw_ok,
      input rank_pd_ok,
      input rank_refsb_ok,
      input rank_act_spaced_ok
  );
endinterface
