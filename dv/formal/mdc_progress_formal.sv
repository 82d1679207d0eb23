// Queue progress proof top

module mdc_progress_formal
  import mdc_pkg::*;
  import mdc_sva_pkg::*;
#(
    parameter int EXPECT_QDEPTH = 4,
    parameter int TIMING = 1,
    parameter int AGE_CAP = 3,
    parameter int BATCH_MIN = 1,
    parameter int CYCLES_MAX = 2,
    parameter int DATA_LATENCY = 4,
    parameter int PIPELINE = 10
) (
    input logic clk,
    input logic rst_n,
    input logic grant,
    input line_req_t grant_line
);

  localparam int WAIT_W = 8;
  localparam logic [TCYC_W-1:0] T = TCYC_W'(TIMING);

  // Issue bound of the specification with every timing value equal: closing the
  // row, precharge to activate, the four-activate window, activate to column,
  // two turnarounds and column spacings, one batch and the command pipeline
  localparam int BOUND = 8 * TIMING + CYCLES_MAX + PIPELINE;

  // Longest silent bus while the oldest entry waits: the same terms without the batch
  localparam int STALL_BOUND = 8 * TIMING + PIPELINE;

  if (QDEPTH != EXPECT_QDEPTH) begin : g_size
    $error("queue depth is %0d, expected %0d", QDEPTH, EXPECT_QDEPTH);
  end

  mdc_wdb_if wdb ();
  mdc_issue_if issue ();
  mdc_dpath_if dpath ();
  mdc_qadmit_if admit ();
  mdc_qsched_if sched ();
  mdc_timing_if timing ();
  mdc_refresh_if refresh ();
  mdc_power_if power ();

  sched_cfg_t cfg;
  timing_cyc_t tcyc;
  logic idle;
  logic [NUM_RANKS-1:0] rank_idle;
  dram_loc_t verdict_loc;
  logic ack_valid;
  logic [QIDX_W-1:0] ack_idx;
  logic [QDEPTH-1:0][7:0] left_q;
  logic [QDEPTH-1:0] write_q;
  logic [QDEPTH-1:0] merge_q;
  logic [QDEPTH-1:0] done;
  logic [QDEPTH-1:0] held;
  logic [QDEPTH-1:0] free_now;
  col_tag_t dec_tag;

  // Program small registers with refresh, row-hammer and power off
  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.age_cap = 16'(AGE_CAP);
    cfg.wr_high = (QIDX_W + 1)'(QDEPTH);
    cfg.wr_low = '0;
    cfg.rd_batch_max = 8'd4;
    cfg.wr_batch_max = 8'd4;
    cfg.batch_min = 8'(BATCH_MIN);
    cfg.batch_cycles_max = 12'(CYCLES_MAX);
    cfg.occ_cap = (QIDX_W + 1)'(QDEPTH);
    cfg.port_weight = '1;
    tcyc = '0;
    tcyc.act_to_col = T;
    tcyc.act_to_pre = T;
    tcyc.act_to_act_bank = T;
    tcyc.pre_to_act = T;
    tcyc.act_to_act_s = T;
    tcyc.act_to_act_l = T;
    tcyc.faw = T;
    tcyc.rd_to_rd_s = T;
    tcyc.rd_to_rd_l = T;
    tcyc.wr_to_wr_s = T;
    tcyc.wr_to_wr_l = T;
    tcyc.rd_to_wr = T;
    tcyc.wr_to_rd_s = T;
    tcyc.wr_to_rd_l = T;
    tcyc.rd_to_rd_rank = T;
    tcyc.wr_to_wr_rank = T;
    tcyc.wr_to_rd_rank = T;
    tcyc.rd_to_pre = T;
    tcyc.wr_to_pre = T;
    tcyc.rda_to_act = T;
    tcyc.wra_to_act = T;
    tcyc.refab_to_any = T;
    tcyc.refsb_to_any = T;
    tcyc.rfmab_to_any = T;
    tcyc.rfmsb_to_any = T;
    tcyc.refsb_to_other = T;
    tcyc.mrw_to_any = T;
    tcyc.pd_exit = T;
    tcyc.sr_exit = T;
    tcyc.pd_min = T;
    tcyc.sr_min = T;
    tcyc.refi = REFI_W'(1000);
  end

  assign refresh.ref_due = '0;
  assign refresh.ref_pullin = '0;
  assign refresh.ref_force = '0;
  assign refresh.sb_pullin = '0;
  assign refresh.sb_force = '0;
  assign refresh.rfm_req = '0;
  assign refresh.bank_act_block = '0;
  assign refresh.bg_act_block = '0;
  assign refresh.rank_act_block = '0;
  assign refresh.index_act_block = '0;
  assign power.rank_hold = '0;
  assign power.inject_valid = 1'b0;
  assign power.inject_cmd = '0;
  assign power.parking = 1'b0;

  // Register the granted line as the admission stage does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit.valid <= 1'b0;
    end else begin
      admit.valid <= grant;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      admit.line <= grant_line;
      admit.qidx <= admit.free_idx;
    end
  end

  assign admit.grant   = grant;
  assign admit.wdata   = '0;
  assign admit.wmask   = '0;
  assign wdb.adm_ready = 1'b1;

  // Answer every column command after a fixed latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_q  <= '0;
      write_q <= '0;
      merge_q <= '0;
    end else begin
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (left_q[entry] != '0) begin
          left_q[entry] <= left_q[entry] - 1'b1;
        end
        if (issue.col_valid && issue.col_tag.qidx == QIDX_W'(entry)) begin
          left_q[entry]  <= 8'(DATA_LATENCY);
          write_q[entry] <= issue.col_tag.kind == TAG_WRITE;
          merge_q[entry] <= issue.col_tag.kind == TAG_RMW_READ;
        end
      end
    end
  end

  always_comb begin
    dpath.dec_valid = 1'b0;
    dec_tag = '0;
    dpath.dec_action = ACTION_FREE;
    ack_valid = 1'b0;
    ack_idx = '0;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      done[entry] = left_q[entry] == 8'd1;
      if (done[entry] && !write_q[entry]) begin
        dpath.dec_valid = 1'b1;
        dec_tag.qidx = QIDX_W'(entry);
        dpath.dec_action = merge_q[entry] ? ACTION_MERGE : ACTION_FREE;
      end
      if (done[entry] && write_q[entry]) begin
        ack_valid = 1'b1;
        ack_idx   = QIDX_W'(entry);
      end
    end
    dpath.dec_tag = dec_tag;
    dpath.wr_out_valid = ack_valid;
    dpath.wr_out_qidx = ack_idx;
  end

  mdc_txq u_txq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .wdb(wdb),
      .issue(issue),
      .dpath(dpath),
      .wr_ack_valid(ack_valid),
      .wr_ack_qidx(ack_idx),
      .idle(idle),
      .rank_idle(rank_idle),
      .verdict_loc(verdict_loc),
      .admit(admit),
      .sched(sched)
  );

  mdc_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tcyc(tcyc),
      .timing(timing),
      .refresh(refresh),
      .issue(issue),
      .queue(sched),
      .power(power),
      .freeze_next(1'b0),
      .alert_next(1'b0)
  );

  mdc_timing u_timing (
      .clk(clk),
      .rst_n(rst_n),
      .tcyc(tcyc),
      .freeze(1'b0),
      .issue(issue),
      .ok(timing)
  );

  mdc_sva_entry_track u_track (
      .clk(clk),
      .rst_n(rst_n),
      .adm_valid(admit.valid),
      .adm_idx(admit.qidx),
      .dec_valid(dpath.dec_valid),
      .dec_idx(dpath.dec_tag.qidx),
      .dec_action(dpath.dec_action),
      .ack_valid(ack_valid),
      .ack_idx(ack_idx),
      .out_valid(dpath.wr_out_valid),
      .out_idx(dpath.wr_out_qidx),
      .held(held),
      .free_now(free_now)
  );

  mdc_progress_props #(
      .WAIT_W(WAIT_W)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .age_cap(16'(AGE_CAP)),
      .bound(WAIT_W'(BOUND)),
      .stall_bound(WAIT_W'(STALL_BOUND)),
      .hold(1'b0),
      .pause('0),
      .adm_valid(admit.valid),
      .adm_idx(admit.qidx),
      .col_valid(issue.col_valid),
      .col_idx(issue.col_tag.qidx),
      .row_valid(issue.row_valid),
      .held(held),
      .free_now(free_now)
  );

`ifdef FORMAL
  logic started_q = 1'b0;

  // Tie the checkers' shared bounds to the closed forms above
  // The shared stall bound also allows one self-refresh exit, which cannot happen here.
  always_comb begin
    assert (starved_issue_bound(cfg, tcyc) == BOUND_W'(BOUND));
    assert (starved_stall_bound(cfg, tcyc) == BOUND_W'(STALL_BOUND + TIMING));
  end

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Start in reset, grant only into a free entry, and keep lines in one rank
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!grant);
    end else if (grant) begin
      assume (admit.free_valid);
    end
    assume (grant_line.loc.rank == '0 && grant_line.loc.bg < 2 && grant_line.loc.bank < 2);
    assume (grant_line.loc.row[ROW_W-1:1] == '0 && grant_line.loc.col[COL_W-1:1] == '0);
    assume (!grant_line.starved && !grant_line.urgent);
  end
`endif

endmodule
