// Starved request issue bound unit harness

module tb_progress_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic checks_on,
    input logic enable,
    input logic [15:0] age_cap,
    input logic [11:0] cycles_max,
    input logic freeze,
    input logic [PD_IDLE_W-1:0] pd_idle,
    input logic [IDLE_COUNT_W-1:0] sr_idle,
    input logic adm_valid,
    input logic [QIDX_W-1:0] adm_idx,
    input logic col_valid,
    input logic [QIDX_W-1:0] col_idx,
    input logic dec_valid,
    input logic [QIDX_W-1:0] dec_idx,
    input logic [1:0] dec_action_code,
    input logic [QIDX_W-1:0] watch_idx,
    output logic [mdc_sva_pkg::BOUND_W-1:0] waited,
    output logic [mdc_sva_pkg::BOUND_W-1:0] bound
);

  sched_cfg_t   cfg;
  timing_cyc_t  tcyc;
  line_action_e dec_action;

  assign dec_action = line_action_e'(dec_action_code);

  // Leave every timing term at 0, so that the bound is the pipeline and CYCLES_MAX
  always_comb begin
    cfg = '0;
    cfg.enable = enable;
    cfg.age_cap = age_cap;
    cfg.batch_cycles_max = cycles_max;
    tcyc = '0;
  end

  mdc_sched_progress_sva u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tcyc(tcyc),
      .freeze(freeze),
      .alert(1'b0),
      .sched_freeze(freeze),
      .sched_alert(1'b0),
      .pd_idle(pd_idle),
      .sr_idle(sr_idle),
      .adm_valid(adm_valid),
      .adm_idx(adm_idx),
      .col_valid(col_valid),
      .col_idx(col_idx),
      .row_valid(1'b0),
      .dec_valid(dec_valid),
      .dec_idx(dec_idx),
      .dec_action(dec_action),
      .ack_valid(1'b0),
      .ack_idx('0),
      .out_valid(1'b0),
      .out_idx('0),
      .rmw_read('0),
      .merge_free(1'b1),
      .col_read('0),
      .col_write('0),
      .starved('0),
      .ref_force('0),
      .sb_force('0),
      .bank_act_block('0),
      .bg_act_block('0),
      .rank_hold('0),
      .self_refresh('0),
      .debt('{default: '0})
  );

  // Show the count and the bound that a_starved_issues compares
  assign waited = u_checker.wait_q[watch_idx];
  assign bound  = u_checker.bound;

  // Silence the checker's assertions while a case breaks the bound on purpose
  always @(checks_on) begin
    if (checks_on) $asserton(0, u_checker);
    else $assertoff(0, u_checker);
  end

endmodule
