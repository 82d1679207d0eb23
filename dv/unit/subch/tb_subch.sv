// Sub-channel engine unit harness

module tb_subch
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Scheduling configuration
    input logic enable,
    input logic two_ranks,
    input logic auto_precharge,
    input logic [15:0] age_cap,
    input logic [QIDX_W:0] wr_high,
    input logic [QIDX_W:0] wr_low,
    input logic [7:0] rd_batch_max,
    input logic [7:0] wr_batch_max,
    input logic [7:0] batch_min,
    input logic [11:0] batch_cycles_max,
    input logic [QIDX_W:0] occ_cap,
    input logic [NUM_PORTS-1:0][7:0] port_weight,
    input logic refresh_enable,
    input logic refresh_same_bank,
    input logic [3:0] ref_postpone_max,
    input logic [3:0] ref_pullin_max,
    input logic [RAA_W-1:0] raa_manage,
    input logic [RAA_W-1:0] raa_block,
    input logic [RAA_W-1:0] raa_decrement,
    input logic [HAMMER_W-1:0] hammer_sub_cycles,
    input logic [HAMMER_W-1:0] hammer_limit,

    // Timing in controller cycles, packed as timing_cyc_t
    input logic [$bits(timing_cyc_t)-1:0] tcyc_bits,

    // Admission, one lane per port
    input logic [NUM_PORTS-1:0] admit_valid,
    input logic [NUM_PORTS-1:0][1:0] admit_kind,
    input logic [NUM_PORTS-1:0][RANK_W-1:0] admit_rank,
    input logic [NUM_PORTS-1:0][BG_W-1:0] admit_bg,
    input logic [NUM_PORTS-1:0][BANK_W-1:0] admit_bank,
    input logic [NUM_PORTS-1:0][ROW_W-1:0] admit_row,
    input logic [NUM_PORTS-1:0][COL_W-1:0] admit_col,
    input logic [NUM_PORTS-1:0][ROB_IDX_W-1:0] admit_slot,
    input logic [NUM_PORTS-1:0] admit_urgent,
    input logic [NUM_PORTS-1:0][LINE_ADDR_W-1:0] admit_line_addr,
    input logic [NUM_PORTS-1:0][LINE_W-1:0] admit_wdata,
    input logic [NUM_PORTS-1:0][LINE_MASK_W-1:0] admit_wmask,
    output logic [NUM_PORTS-1:0] admit_grant,
    output logic [NUM_PORTS-1:0][NUM_RANKS*NUM_BG-1:0] admit_bg_block,

    // Read return
    output logic rdret_valid,
    output logic [PORT_W-1:0] rdret_port,
    output logic [ROB_IDX_W-1:0] rdret_slot,
    output logic [LINE_W-1:0] rdret_data,
    output logic rdret_error,

    // DFI shaped as the top level, sub-channel B held quiet
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][3:0] dfi_cmd_kind,
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][RANK_W-1:0] dfi_cmd_rank,
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][BG_W-1:0] dfi_cmd_bg,
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][BANK_W-1:0] dfi_cmd_bank,
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][ROW_W-1:0] dfi_cmd_row,
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][DFI_COL_W-1:0] dfi_cmd_col,
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0] dfi_cmd_ap,
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0] dfi_cmd_mr_rcd,
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][7:0] dfi_cmd_mr_addr,
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][7:0] dfi_cmd_mr_data,
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0] dfi_wrdata_en,
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][PHASE_DATA_W-1:0] dfi_wrdata,
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0] dfi_rddata_en,
    input logic [NUM_SUBCH-1:0][NUM_PHASES-1:0] dfi_rddata_valid,
    input logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][PHASE_DATA_W-1:0] dfi_rddata,
    output logic dfi_reset_n,
    output logic dfi_init_start,
    input logic dfi_init_complete,
    input logic [NUM_PHASES-1:0] dfi_alert_n,

    // Replay controls of the data path, as the replay unit drives them after a failing ALERT
    input logic replay_cmd_gate,
    input logic replay_failed,
    input logic replay_rollback_valid,

    // Scheduler and timing hold of a replay whose window holds no command, a cycle ahead as the
    // replay unit gives it to the scheduler
    input logic replay_freeze_next,

    // Power-down timer, shared by both ranks
    input logic [PD_IDLE_W-1:0] pd_idle,

    output logic idle
);

  sched_cfg_t  sched_cfg;
  timing_cyc_t tcyc;
  mdc_admit_if admit[NUM_PORTS] ();
  mdc_rdret_if rdret ();
  mdc_err_if err ();
  mdc_mrw_if mrw ();
  power_state_e [NUM_RANKS-1:0] rank_state;
  logic stopped;
  subch_events_t events;

  // Run without self-refresh or run-time mode-register writes
  assign mrw.valid = 1'b0;
  assign mrw.rank = '0;
  assign mrw.rcd = 1'b0;
  assign mrw.addr = '0;
  assign mrw.data = '0;

  mdc_issue_if sched_issue ();
  mdc_issue_if dfi_issue ();
  mdc_replay_if replay ();

  // Pass the scheduler's commands straight to the data path, acknowledging writes at issue
  // A freeze or a failed replay is driven with an empty window, so no command is discarded
  // and none is taken again.
  assign dfi_issue.col_valid = sched_issue.col_valid;
  assign dfi_issue.col_cmd = sched_issue.col_cmd;
  assign dfi_issue.col_tag = sched_issue.col_tag;
  assign dfi_issue.row_valid = sched_issue.row_valid;
  assign dfi_issue.row_cmd = sched_issue.row_cmd;
  // Register the freeze as the replay unit does. The bench's failed replay raises the command
  // gate and the failed flag together, so the scheduler's ALERT gate stays low.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay.freeze <= 1'b0;
    end else begin
      replay.freeze <= replay_freeze_next;
    end
  end

  assign replay.freeze_next = replay_freeze_next;
  assign replay.alert_next = 1'b0;
  assign replay.wr_ack_valid = sched_issue.col_valid && sched_issue.col_cmd.kind == CMD_WR;
  assign replay.wr_ack_qidx = sched_issue.col_tag.qidx;
  assign replay.cmd_gate = replay_cmd_gate;
  assign replay.failed = replay_failed;
  assign replay.rollback_valid = replay_rollback_valid;
  assign replay.rollback_depth = '0;
  assign replay.started = 1'b0;

  // Run without retired devices or scrub
  assign err.erase_valid = '0;
  assign err.erase_device = '0;
  assign err.scrub_interval = '0;
  assign err.scrub_promote = '0;
  assign err.scrub_row_last = '0;

  // Pack the configuration
  always_comb begin
    sched_cfg = '0;
    sched_cfg.enable = enable;
    sched_cfg.two_ranks = two_ranks;
    sched_cfg.auto_precharge = auto_precharge;
    sched_cfg.age_cap = age_cap;
    sched_cfg.wr_high = wr_high;
    sched_cfg.wr_low = wr_low;
    sched_cfg.rd_batch_max = rd_batch_max;
    sched_cfg.wr_batch_max = wr_batch_max;
    sched_cfg.batch_min = batch_min;
    sched_cfg.batch_cycles_max = batch_cycles_max;
    sched_cfg.occ_cap = occ_cap;
    sched_cfg.port_weight = port_weight;
    sched_cfg.refresh_enable = refresh_enable;
    sched_cfg.refresh_same_bank = refresh_same_bank;
    sched_cfg.ref_postpone_max = ref_postpone_max;
    sched_cfg.ref_pullin_max = ref_pullin_max;
    sched_cfg.raa_manage = raa_manage;
    sched_cfg.raa_block = raa_block;
    sched_cfg.raa_decrement = raa_decrement;
    sched_cfg.hammer_sub_cycles = hammer_sub_cycles;
    sched_cfg.hammer_limit = hammer_limit;
  end

  assign tcyc = timing_cyc_t'(tcyc_bits);

  // Drive the admission lanes
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_admit
    always_comb begin
      admit[port].valid = admit_valid[port];
      admit[port].line = '0;
      admit[port].line.kind = line_kind_e'(admit_kind[port]);
      admit[port].line.loc.subch = '0;
      admit[port].line.loc.rank = admit_rank[port];
      admit[port].line.loc.bg = admit_bg[port];
      admit[port].line.loc.bank = admit_bank[port];
      admit[port].line.loc.row = admit_row[port];
      admit[port].line.loc.col = admit_col[port];
      admit[port].line.port = PORT_W'(port);
      admit[port].line.slot = admit_slot[port];
      admit[port].line.urgent = admit_urgent[port];
      admit[port].line.line_addr = admit_line_addr[port];
      admit[port].wdata = admit_wdata[port];
      admit[port].wmask = admit_wmask[port];
      admit[port].age = '0;
    end

    assign admit_grant[port] = admit[port].grant;
    assign admit_bg_block[port] = admit[port].bg_block;
  end

  mdc_subch #(
      .SUBCH_INDEX(0)
  ) u_subch (
      .clk             (clk),
      .rst_n           (rst_n),
      .sched_cfg       (sched_cfg),
      .tcyc            (tcyc),
      .port0           (admit[0].dst),
      .port1           (admit[1].dst),
      .port2           (admit[2].dst),
      .port3           (admit[3].dst),
      .rdret           (rdret.src),
      .err             (err.subch),
      .sched_issue     (sched_issue.src),
      .dfi_issue       (dfi_issue.dst),
      .replay          (replay.subch),
      .dfi_cmd_kind    (dfi_cmd_kind[0]),
      .dfi_cmd_rank    (dfi_cmd_rank[0]),
      .dfi_cmd_bg      (dfi_cmd_bg[0]),
      .dfi_cmd_bank    (dfi_cmd_bank[0]),
      .dfi_cmd_row     (dfi_cmd_row[0]),
      .dfi_cmd_col     (dfi_cmd_col[0]),
      .dfi_cmd_ap      (dfi_cmd_ap[0]),
      .dfi_cmd_mr_rcd  (dfi_cmd_mr_rcd[0]),
      .dfi_cmd_mr_addr (dfi_cmd_mr_addr[0]),
      .dfi_cmd_mr_data (dfi_cmd_mr_data[0]),
      .dfi_wrdata_en   (dfi_wrdata_en[0]),
      .dfi_wrdata      (dfi_wrdata[0]),
      .dfi_rddata_en   (dfi_rddata_en[0]),
      .dfi_rddata_valid(dfi_rddata_valid[0]),
      .dfi_rddata      (dfi_rddata[0]),
      .idle            (idle),
      .pd_idle         (pd_idle),
      .sr_idle         ('0),
      .mrw             (mrw.dst),
      .rank_state      (rank_state),
      .stopped         (stopped),
      .events          (events)
  );

  // Return read lines
  assign rdret_valid = rdret.valid;
  assign rdret_port = rdret.port;
  assign rdret_slot = rdret.slot;
  assign rdret_data = rdret.data;
  assign rdret_error = rdret.error;

  // Quiet sub-channel B
  assign dfi_cmd_kind[1] = '0;
  assign dfi_cmd_rank[1] = '0;
  assign dfi_cmd_bg[1] = '0;
  assign dfi_cmd_bank[1] = '0;
  assign dfi_cmd_row[1] = '0;
  assign dfi_cmd_col[1] = '0;
  assign dfi_cmd_ap[1] = '0;
  assign dfi_cmd_mr_rcd[1] = '0;
  assign dfi_cmd_mr_addr[1] = '0;
  assign dfi_cmd_mr_data[1] = '0;
  assign dfi_wrdata_en[1] = '0;
  assign dfi_wrdata[1] = '0;
  assign dfi_rddata_en[1] = '0;

  // The device model starts ready, so DRAM reset and init are held released
  assign dfi_reset_n = 1'b1;
  assign dfi_init_start = 1'b1;

endmodule
