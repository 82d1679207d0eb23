// Replay unit harness

module tb_replay
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [TCK_W-1:0] rl_tck,
    input logic [TCK_W-1:0] wl_tck,
    input logic [NUM_PHASES-1:0] dfi_alert_n,

    // Scheduler issue, packed per sub-channel
    input logic [NUM_SUBCH-1:0] sched_col_valid,
    input logic [NUM_SUBCH-1:0][$bits(dfi_cmd_t)-1:0] sched_col_cmd,
    input logic [NUM_SUBCH-1:0][$bits(col_tag_t)-1:0] sched_col_tag,
    input logic [NUM_SUBCH-1:0] sched_row_valid,
    input logic [NUM_SUBCH-1:0][$bits(dfi_cmd_t)-1:0] sched_row_cmd,

    // Stream to the data paths
    output logic [NUM_SUBCH-1:0] out_col_valid,
    output logic [NUM_SUBCH-1:0][$bits(dfi_cmd_t)-1:0] out_col_cmd,
    output logic [NUM_SUBCH-1:0][$bits(col_tag_t)-1:0] out_col_tag,
    output logic [NUM_SUBCH-1:0] out_row_valid,
    output logic [NUM_SUBCH-1:0][$bits(dfi_cmd_t)-1:0] out_row_cmd,

    // Engine controls
    output logic [NUM_SUBCH-1:0] freeze,
    output logic [NUM_SUBCH-1:0] cmd_gate,
    output logic [NUM_SUBCH-1:0] failed,
    output logic [NUM_SUBCH-1:0] rollback_valid,
    output logic [NUM_SUBCH-1:0][REPLAY_HISTORY_W-1:0] rollback_depth,
    output logic [NUM_SUBCH-1:0] wr_ack_valid,
    output logic [NUM_SUBCH-1:0][QIDX_W-1:0] wr_ack_qidx,
    output logic replay_failed,
    output logic fail_set,

    // Register window
    input logic [15:0] csr_addr,
    output logic csr_hit,
    output logic csr_hit_static,
    output logic [31:0] csr_rdata,
    input logic csr_access,
    input logic csr_write,
    input logic [31:0] csr_wdata,
    output logic csr_refuse,
    input logic csr_commit,
    input logic csr_enabled
);

  timing_cyc_t tcyc;
  mdc_issue_if sched_if[NUM_SUBCH] ();
  mdc_issue_if dfi_if[NUM_SUBCH] ();
  mdc_replay_if ctrl_if[NUM_SUBCH] ();
  mdc_csr_if csr ();

  // Drive the latencies
  always_comb begin
    tcyc = '0;
    tcyc.rl_tck = rl_tck;
    tcyc.wl_tck = wl_tck;
  end

  // Drive the scheduler side
  for (genvar subch = 0; subch < NUM_SUBCH; subch++) begin : g_subch
    assign sched_if[subch].col_valid = sched_col_valid[subch];
    assign sched_if[subch].col_cmd = dfi_cmd_t'(sched_col_cmd[subch]);
    assign sched_if[subch].col_tag = col_tag_t'(sched_col_tag[subch]);
    assign sched_if[subch].row_valid = sched_row_valid[subch];
    assign sched_if[subch].row_cmd = dfi_cmd_t'(sched_row_cmd[subch]);

    assign out_col_valid[subch] = dfi_if[subch].col_valid;
    assign out_col_cmd[subch] = dfi_if[subch].col_cmd;
    assign out_col_tag[subch] = dfi_if[subch].col_tag;
    assign out_row_valid[subch] = dfi_if[subch].row_valid;
    assign out_row_cmd[subch] = dfi_if[subch].row_cmd;

    assign freeze[subch] = ctrl_if[subch].freeze;
    assign cmd_gate[subch] = ctrl_if[subch].cmd_gate;
    assign failed[subch] = ctrl_if[subch].failed;
    assign rollback_valid[subch] = ctrl_if[subch].rollback_valid;
    assign rollback_depth[subch] = ctrl_if[subch].rollback_depth;
    assign wr_ack_valid[subch] = ctrl_if[subch].wr_ack_valid;
    assign wr_ack_qidx[subch] = ctrl_if[subch].wr_ack_valid ? ctrl_if[subch].wr_ack_qidx : '0;
  end

  // Drive the register window
  assign csr.addr = csr_addr;
  assign csr.access = csr_access;
  assign csr.write = csr_write;
  assign csr.access_addr = csr_addr;
  assign csr.wdata = csr_wdata;
  assign csr.commit = csr_commit;
  assign csr.enabled = csr_enabled;
  assign csr_hit = csr.hit;
  assign csr_hit_static = csr.hit_static;
  assign csr_rdata = csr.rdata;
  assign csr_refuse = csr.refuse;

  mdc_replay u_replay (
      .clk          (clk),
      .rst_n        (rst_n),
      .tcyc         (tcyc),
      .dfi_alert_n  (dfi_alert_n),
      .sched_a      (sched_if[0]),
      .sched_b      (sched_if[1]),
      .dfi_a        (dfi_if[0]),
      .dfi_b        (dfi_if[1]),
      .ctrl_a       (ctrl_if[0]),
      .ctrl_b       (ctrl_if[1]),
      .csr          (csr),
      .replay_failed(replay_failed),
      .fail_set     (fail_set)
  );

endmodule
