// Queue progress checks in the simulator

module mdc_progress_check
  import mdc_pkg::*;
  import mdc_sva_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input sched_cfg_t cfg,
    input timing_cyc_t tcyc,
    input logic freeze,
    input logic [PD_IDLE_W-1:0] pd_idle,
    input logic [IDLE_COUNT_W-1:0] sr_idle,
    input logic adm_valid,
    input logic [QIDX_W-1:0] adm_idx,
    input logic col_valid,
    input logic [QIDX_W-1:0] col_idx,
    input logic row_valid,
    input logic dec_valid,
    input logic [QIDX_W-1:0] dec_idx,
    input line_action_e dec_action,
    input logic ack_valid,
    input logic [QIDX_W-1:0] ack_idx,
    input logic out_valid,
    input logic [QIDX_W-1:0] out_idx,
    input logic [QDEPTH-1:0] rmw_read,
    input logic merge_free
);

  localparam int WAIT_W = BOUND_W;

  logic [QDEPTH-1:0] held;
  logic [QDEPTH-1:0] free_now;
  logic [WAIT_W-1:0] bound;
  logic [WAIT_W-1:0] stall_bound;
  logic maintenance;
  logic hold;

  mdc_sva_entry_track u_track (
      .clk(clk),
      .rst_n(rst_n),
      .adm_valid(adm_valid),
      .adm_idx(adm_idx),
      .dec_valid(dec_valid),
      .dec_idx(dec_idx),
      .dec_action(dec_action),
      .ack_valid(ack_valid),
      .ack_idx(ack_idx),
      .out_valid(out_valid),
      .out_idx(out_idx),
      .held(held),
      .free_now(free_now)
  );

  // Compute the bounds from the programmed registers
  // The refresh and limiter terms never count here, because the check holds while either is on.
  assign bound = starved_issue_bound(cfg, tcyc);
  assign stall_bound = starved_stall_bound(cfg, tcyc);

  // Check only without refresh, row-hammer limits, power management and replay
  assign maintenance = refresh_on(cfg) || limiter_on(cfg);
  assign hold = !cfg.enable || maintenance || pd_idle != '0 || sr_idle != '0 || freeze;

  mdc_progress_props #(
      .WAIT_W(WAIT_W)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .age_cap(cfg.age_cap),
      .bound(bound),
      .stall_bound(stall_bound),
      .hold(hold),
      .pause(merge_free ? '0 : rmw_read),
      .adm_valid(adm_valid),
      .adm_idx(adm_idx),
      .col_valid(col_valid),
      .col_idx(col_idx),
      .row_valid(row_valid),
      .held(held),
      .free_now(free_now)
  );

endmodule

bind mdc_subch mdc_progress_check u_progress_check (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(sched_cfg),
    .tcyc(tcyc),
    .freeze(replay.freeze),
    .pd_idle(pd_idle),
    .sr_idle(sr_idle),
    .adm_valid(qadmit_if.valid),
    .adm_idx(qadmit_if.qidx),
    .col_valid(issue_if.col_valid),
    .col_idx(issue_if.col_tag.qidx),
    .row_valid(issue_if.row_valid),
    .dec_valid(dpath_if.dec_valid),
    .dec_idx(dpath_if.dec_tag.qidx),
    .dec_action(dpath_if.dec_action),
    .ack_valid(replay.wr_ack_valid),
    .ack_idx(replay.wr_ack_qidx),
    .out_valid(dpath_if.wr_out_valid),
    .out_idx(dpath_if.wr_out_qidx),
    .rmw_read(qsched_if.rmw_read),
    .merge_free(qsched_if.merge_free_next)
);
