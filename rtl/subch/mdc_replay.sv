// ALERT command replay unit

module mdc_replay
  import mdc_pkg::*;
  import mdc_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the read and write latencies matter here.
    input timing_cyc_t tcyc,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [NUM_PHASES-1:0] dfi_alert_n,

    // Scheduler issue and the stream to the data path, per sub-channel
    mdc_issue_if.dst sched_a,
    mdc_issue_if.dst sched_b,
    mdc_issue_if.src dfi_a,
    mdc_issue_if.src dfi_b,
    mdc_replay_if.replay ctrl_a,
    mdc_replay_if.replay ctrl_b,

    mdc_csr_if.unit csr,

    output logic replay_failed,
    output logic fail_set,
    output logic replay_running,
    output logic [REPLAY_TAU_W-1:0] ack_cycles
);

  localparam int TAU_W = REPLAY_TAU_W;
  localparam int ACK_DEPTH = 16;
  localparam int COUNT_W = 32;

  typedef struct packed {
    logic [3:0] limit;
    logic [6:0] latency;
  } cfg_reg_t;

  typedef struct packed {
    logic [7:0] data;
    logic [7:0] addr;
  } clear_reg_t;

  // Registers
  cfg_reg_t cfg_q;
  clear_reg_t clear_q;
  logic [COUNT_W-1:0] alert_count_q;
  logic [COUNT_W-1:0] command_count_q;
  replay_cfg_layout_t cfg_word;
  replay_clear_layout_t clear_word;
  replay_status_layout_t status_word;
  // Reserved bits of a written word are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  replay_cfg_layout_t write_cfg;
  replay_clear_layout_t write_clear;
  /* verilator lint_on UNUSEDSIGNAL */

  // Control outputs
  logic [NUM_SUBCH-1:0] sched_col_valid;
  dfi_cmd_t [NUM_SUBCH-1:0] sched_col_cmd;
  col_tag_t [NUM_SUBCH-1:0] sched_col_tag;
  logic [NUM_SUBCH-1:0] sched_row_valid;
  dfi_cmd_t [NUM_SUBCH-1:0] sched_row_cmd;
  logic [NUM_SUBCH-1:0] out_col_valid;
  dfi_cmd_t [NUM_SUBCH-1:0] out_col_cmd;
  col_tag_t [NUM_SUBCH-1:0] out_col_tag;
  logic [NUM_SUBCH-1:0] out_row_valid;
  dfi_cmd_t [NUM_SUBCH-1:0] out_row_cmd;
  logic cmd_gate;
  logic freeze;
  logic freeze_next;
  logic alert_next;
  logic failed;
  logic rollback_valid;
  logic [REPLAY_HISTORY_W-1:0] rollback_depth;
  logic [TAU_W-1:0] stream_tau;
  logic [TAU_W-1:0] ack_age;
  logic ack_hold;
  logic wr_push_allowed;
  logic active;
  logic [3:0] consecutive;
  logic alert_seen;
  logic [2:0] replayed_now;

  // Write acknowledgements
  logic [NUM_SUBCH-1:0] ack_valid;
  logic [NUM_SUBCH-1:0][QIDX_W-1:0] ack_qidx;
  logic [NUM_SUBCH-1:0] ack_full;
  logic [NUM_SUBCH-1:0] ack_push;

  // Gather the scheduler issue
  always_comb begin
    sched_col_valid = {sched_b.col_valid, sched_a.col_valid};
    sched_col_cmd = {sched_b.col_cmd, sched_a.col_cmd};
    sched_col_tag = {sched_b.col_tag, sched_a.col_tag};
    sched_row_valid = {sched_b.row_valid, sched_a.row_valid};
    sched_row_cmd = {sched_b.row_cmd, sched_a.row_cmd};
  end

  mdc_replay_ctrl #(
      .TAU_W(TAU_W)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .latency        (cfg_q.latency),
      .limit          (cfg_q.limit),
      .clear_addr     (clear_q.addr),
      .clear_data     (clear_q.data),
      .rl_tck         (tcyc.rl_tck),
      .wl_tck         (tcyc.wl_tck),
      .alert_n        (dfi_alert_n),
      .sched_col_valid(sched_col_valid),
      .sched_col_cmd  (sched_col_cmd),
      .sched_col_tag  (sched_col_tag),
      .sched_row_valid(sched_row_valid),
      .sched_row_cmd  (sched_row_cmd),
      .out_col_valid  (out_col_valid),
      .out_col_cmd    (out_col_cmd),
      .out_col_tag    (out_col_tag),
      .out_row_valid  (out_row_valid),
      .out_row_cmd    (out_row_cmd),
      .cmd_gate       (cmd_gate),
      .freeze         (freeze),
      .freeze_next    (freeze_next),
      .alert_next     (alert_next),
      .failed         (failed),
      .fail_set       (fail_set),
      .rollback_valid (rollback_valid),
      .rollback_depth (rollback_depth),
      .stream_tau     (stream_tau),
      .ack_age        (ack_age),
      .ack_hold       (ack_hold),
      .wr_push_allowed(wr_push_allowed),
      .active         (active),
      .consecutive    (consecutive),
      .alert_seen     (alert_seen),
      .replayed_now   (replayed_now)
  );

  // Acknowledge writes per sub-channel
  always_comb begin
    for (int subch = 0; subch < NUM_SUBCH; subch++) begin
      ack_push[subch] = wr_push_allowed && sched_col_valid[subch]
          && sched_col_cmd[subch].kind == CMD_WR;
    end
  end

  for (genvar subch = 0; subch < NUM_SUBCH; subch++) begin : g_ack
    mdc_replay_ack #(
        .DEPTH(ACK_DEPTH),
        .TAU_W(TAU_W)
    ) u_ack (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(ack_push[subch]),
        .push_qidx (sched_col_tag[subch].qidx),
        .push_tau  (stream_tau),
        .stream_tau(stream_tau),
        .ack_age   (ack_age),
        .hold      (ack_hold),
        .ack_valid (ack_valid[subch]),
        .ack_qidx  (ack_qidx[subch]),
        .full      (ack_full[subch])
    );
  end

  // Drive the data paths
  assign dfi_a.col_valid = out_col_valid[0];
  assign dfi_a.col_cmd = out_col_cmd[0];
  assign dfi_a.col_tag = out_col_tag[0];
  assign dfi_a.row_valid = out_row_valid[0];
  assign dfi_a.row_cmd = out_row_cmd[0];
  assign dfi_b.col_valid = out_col_valid[1];
  assign dfi_b.col_cmd = out_col_cmd[1];
  assign dfi_b.col_tag = out_col_tag[1];
  assign dfi_b.row_valid = out_row_valid[1];
  assign dfi_b.row_cmd = out_row_cmd[1];

  // Drive the engine controls
  assign ctrl_a.freeze = freeze;
  assign ctrl_a.freeze_next = freeze_next;
  assign ctrl_a.alert_next = alert_next;
  assign ctrl_a.wr_ack_valid = ack_valid[0];
  assign ctrl_a.wr_ack_qidx = ack_qidx[0];
  assign ctrl_a.cmd_gate = cmd_gate;
  assign ctrl_a.failed = failed;
  assign ctrl_a.rollback_valid = rollback_valid;
  assign ctrl_a.rollback_depth = rollback_depth;
  assign ctrl_a.started = rollback_valid;
  assign ctrl_b.freeze = freeze;
  assign ctrl_b.freeze_next = freeze_next;
  assign ctrl_b.alert_next = alert_next;
  assign ctrl_b.wr_ack_valid = ack_valid[1];
  assign ctrl_b.wr_ack_qidx = ack_qidx[1];
  assign ctrl_b.cmd_gate = cmd_gate;
  assign ctrl_b.failed = failed;
  assign ctrl_b.rollback_valid = rollback_valid;
  assign ctrl_b.rollback_depth = rollback_depth;
  assign ctrl_b.started = rollback_valid;

  assign replay_failed = failed;
  assign replay_running = alert_seen || freeze;
  assign ack_cycles = ack_age;

  // Decode the register window
  always_comb begin
    cfg_word = '0;
    cfg_word.alert_latency = cfg_q.latency;
    cfg_word.alert_limit = cfg_q.limit;
    clear_word = '0;
    clear_word.addr = clear_q.addr;
    clear_word.data = clear_q.data;
    status_word = '0;
    status_word.failed = failed;
    status_word.active = active;
    status_word.consecutive = consecutive;
  end

  always_comb begin
    csr.hit = 1'b1;
    unique case (csr.addr)
      ADDR_REPLAY_CFG: csr.rdata = cfg_word;
      ADDR_REPLAY_CLEAR: csr.rdata = clear_word;
      ADDR_REPLAY_STATUS: csr.rdata = status_word;
      ADDR_REPLAY_ALERTS: csr.rdata = alert_count_q;
      ADDR_REPLAY_COMMANDS: csr.rdata = command_count_q;
      default: begin
        csr.hit = 1'b0;
        csr.rdata = '0;
      end
    endcase
  end

  // Mark the static registers, which the register block refuses while the controller runs
  assign csr.hit_static = csr.addr == ADDR_REPLAY_CFG || csr.addr == ADDR_REPLAY_CLEAR;
  assign csr.refuse = 1'b0;

  assign write_cfg = csr.wdata;
  assign write_clear = csr.wdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q.latency <= RESET_REPLAY_CFG_ALERT_LATENCY;
      cfg_q.limit <= RESET_REPLAY_CFG_ALERT_LIMIT;
      clear_q.addr <= RESET_REPLAY_CLEAR_ADDR;
      clear_q.data <= RESET_REPLAY_CLEAR_DATA;
    end else if (csr.commit && csr.write) begin
      if (csr.access_addr == ADDR_REPLAY_CFG) begin
        cfg_q.latency <= write_cfg.alert_latency;
        cfg_q.limit <= write_cfg.alert_limit;
      end
      if (csr.access_addr == ADDR_REPLAY_CLEAR) begin
        clear_q.addr <= write_clear.addr;
        clear_q.data <= write_clear.data;
      end
    end
  end

  // Count ALERTs and replayed commands, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alert_count_q <= '0;
      command_count_q <= '0;
    end else begin
      if (alert_seen && alert_count_q != '1) begin
        alert_count_q <= alert_count_q + COUNT_W'(1);
      end
      if (command_count_q > ~COUNT_W'(replayed_now)) begin
        command_count_q <= '1;
      end else begin
        command_count_q <= command_count_q + COUNT_W'(replayed_now);
      end
    end
  end

endmodule
