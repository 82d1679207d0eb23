// Mordent-DMC top level

module mdc_top
  import mdc_pkg::*;
#(
    parameter int AXI_ID_W = 8
) (
    input logic clk,
    input logic rst_n,

    // AXI4 slave 0
    input logic [AXI_ID_W-1:0] s0_axi_awid,
    input logic [AXI_ADDR_W-1:0] s0_axi_awaddr,
    input logic [7:0] s0_axi_awlen,
    input logic [2:0] s0_axi_awsize,
    input logic [1:0] s0_axi_awburst,
    input logic s0_axi_awlock,
    input logic [3:0] s0_axi_awcache,
    input logic [2:0] s0_axi_awprot,
    input logic [3:0] s0_axi_awqos,
    input logic s0_axi_awvalid,
    output logic s0_axi_awready,
    input logic [AXI_DATA_W-1:0] s0_axi_wdata,
    input logic [AXI_STRB_W-1:0] s0_axi_wstrb,
    input logic s0_axi_wlast,
    input logic s0_axi_wvalid,
    output logic s0_axi_wready,
    output logic [AXI_ID_W-1:0] s0_axi_bid,
    output logic [1:0] s0_axi_bresp,
    output logic s0_axi_bvalid,
    input logic s0_axi_bready,
    input logic [AXI_ID_W-1:0] s0_axi_arid,
    input logic [AXI_ADDR_W-1:0] s0_axi_araddr,
    input logic [7:0] s0_axi_arlen,
    input logic [2:0] s0_axi_arsize,
    input logic [1:0] s0_axi_arburst,
    input logic s0_axi_arlock,
    input logic [3:0] s0_axi_arcache,
    input logic [2:0] s0_axi_arprot,
    input logic [3:0] s0_axi_arqos,
    input logic s0_axi_arvalid,
    output logic s0_axi_arready,
    output logic [AXI_ID_W-1:0] s0_axi_rid,
    output logic [AXI_DATA_W-1:0] s0_axi_rdata,
    output logic [1:0] s0_axi_rresp,
    output logic s0_axi_rlast,
    output logic s0_axi_rvalid,
    input logic s0_axi_rready,
    // AXI4 slave 1
    input logic [AXI_ID_W-1:0] s1_axi_awid,
    input logic [AXI_ADDR_W-1:0] s1_axi_awaddr,
    input logic [7:0] s1_axi_awlen,
    input logic [2:0] s1_axi_awsize,
    input logic [1:0] s1_axi_awburst,
    input logic s1_axi_awlock,
    input logic [3:0] s1_axi_awcache,
    input logic [2:0] s1_axi_awprot,
    input logic [3:0] s1_axi_awqos,
    input logic s1_axi_awvalid,
    output logic s1_axi_awready,
    input logic [AXI_DATA_W-1:0] s1_axi_wdata,
    input logic [AXI_STRB_W-1:0] s1_axi_wstrb,
    input logic s1_axi_wlast,
    input logic s1_axi_wvalid,
    output logic s1_axi_wready,
    output logic [AXI_ID_W-1:0] s1_axi_bid,
    output logic [1:0] s1_axi_bresp,
    output logic s1_axi_bvalid,
    input logic s1_axi_bready,
    input logic [AXI_ID_W-1:0] s1_axi_arid,
    input logic [AXI_ADDR_W-1:0] s1_axi_araddr,
    input logic [7:0] s1_axi_arlen,
    input logic [2:0] s1_axi_arsize,
    input logic [1:0] s1_axi_arburst,
    input logic s1_axi_arlock,
    input logic [3:0] s1_axi_arcache,
    input logic [2:0] s1_axi_arprot,
    input logic [3:0] s1_axi_arqos,
    input logic s1_axi_arvalid,
    output logic s1_axi_arready,
    output logic [AXI_ID_W-1:0] s1_axi_rid,
    output logic [AXI_DATA_W-1:0] s1_axi_rdata,
    output logic [1:0] s1_axi_rresp,
    output logic s1_axi_rlast,
    output logic s1_axi_rvalid,
    input logic s1_axi_rready,
    // AXI4 slave 2
    input logic [AXI_ID_W-1:0] s2_axi_awid,
    input logic [AXI_ADDR_W-1:0] s2_axi_awaddr,
    input logic [7:0] s2_axi_awlen,
    input logic [2:0] s2_axi_awsize,
    input logic [1:0] s2_axi_awburst,
    input logic s2_axi_awlock,
    input logic [3:0] s2_axi_awcache,
    input logic [2:0] s2_axi_awprot,
    input logic [3:0] s2_axi_awqos,
    input logic s2_axi_awvalid,
    output logic s2_axi_awready,
    input logic [AXI_DATA_W-1:0] s2_axi_wdata,
    input logic [AXI_STRB_W-1:0] s2_axi_wstrb,
    input logic s2_axi_wlast,
    input logic s2_axi_wvalid,
    output logic s2_axi_wready,
    output logic [AXI_ID_W-1:0] s2_axi_bid,
    output logic [1:0] s2_axi_bresp,
    output logic s2_axi_bvalid,
    input logic s2_axi_bready,
    input logic [AXI_ID_W-1:0] s2_axi_arid,
    input logic [AXI_ADDR_W-1:0] s2_axi_araddr,
    input logic [7:0] s2_axi_arlen,
    input logic [2:0] s2_axi_arsize,
    input logic [1:0] s2_axi_arburst,
    input logic s2_axi_arlock,
    input logic [3:0] s2_axi_arcache,
    input logic [2:0] s2_axi_arprot,
    input logic [3:0] s2_axi_arqos,
    input logic s2_axi_arvalid,
    output logic s2_axi_arready,
    output logic [AXI_ID_W-1:0] s2_axi_rid,
    output logic [AXI_DATA_W-1:0] s2_axi_rdata,
    output logic [1:0] s2_axi_rresp,
    output logic s2_axi_rlast,
    output logic s2_axi_rvalid,
    input logic s2_axi_rready,
    // AXI4 slave 3
    input logic [AXI_ID_W-1:0] s3_axi_awid,
    input logic [AXI_ADDR_W-1:0] s3_axi_awaddr,
    input logic [7:0] s3_axi_awlen,
    input logic [2:0] s3_axi_awsize,
    input logic [1:0] s3_axi_awburst,
    input logic s3_axi_awlock,
    input logic [3:0] s3_axi_awcache,
    input logic [2:0] s3_axi_awprot,
    input logic [3:0] s3_axi_awqos,
    input logic s3_axi_awvalid,
    output logic s3_axi_awready,
    input logic [AXI_DATA_W-1:0] s3_axi_wdata,
    input logic [AXI_STRB_W-1:0] s3_axi_wstrb,
    input logic s3_axi_wlast,
    input logic s3_axi_wvalid,
    output logic s3_axi_wready,
    output logic [AXI_ID_W-1:0] s3_axi_bid,
    output logic [1:0] s3_axi_bresp,
    output logic s3_axi_bvalid,
    input logic s3_axi_bready,
    input logic [AXI_ID_W-1:0] s3_axi_arid,
    input logic [AXI_ADDR_W-1:0] s3_axi_araddr,
    input logic [7:0] s3_axi_arlen,
    input logic [2:0] s3_axi_arsize,
    input logic [1:0] s3_axi_arburst,
    input logic s3_axi_arlock,
    input logic [3:0] s3_axi_arcache,
    input logic [2:0] s3_axi_arprot,
    input logic [3:0] s3_axi_arqos,
    input logic s3_axi_arvalid,
    output logic s3_axi_arready,
    output logic [AXI_ID_W-1:0] s3_axi_rid,
    output logic [AXI_DATA_W-1:0] s3_axi_rdata,
    output logic [1:0] s3_axi_rresp,
    output logic s3_axi_rlast,
    output logic s3_axi_rvalid,
    input logic s3_axi_rready,

    // Display-deadline urgency per port
    input logic [NUM_PORTS-1:0] urgent,

    // APB4 register slave
    input logic [15:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    // Interrupts
    output logic irq,
    output logic fw_irq,

    // Firewall access bits at reset, per port
    input logic [NUM_PORTS-1:0][FW_ACCESS_W-1:0] fw_default,

    // DFI command, per sub-channel and phase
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

    // DFI write data, per sub-channel and phase
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0] dfi_wrdata_en,
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][PHASE_DATA_W-1:0] dfi_wrdata,

    // DFI read data, per sub-channel and phase
    output logic [NUM_SUBCH-1:0][NUM_PHASES-1:0] dfi_rddata_en,
    input logic [NUM_SUBCH-1:0][NUM_PHASES-1:0] dfi_rddata_valid,
    input logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][PHASE_DATA_W-1:0] dfi_rddata,

    // DFI control
    output logic dfi_reset_n,
    output logic dfi_init_start,
    input logic dfi_init_complete,
    input logic [NUM_PHASES-1:0] dfi_alert_n
);

  logic rst_sync_n;
  map_cfg_t map_cfg;
  sched_cfg_t sched_cfg;
  timing_cyc_t tcyc;
  logic [NUM_PORTS-1:0] port_idle;
  logic [NUM_SUBCH-1:0] subch_idle;
  logic [NUM_SUBCH-1:0] subch_stopped;
  logic block_idle;
  logic [NUM_INTERRUPTS-1:0] int_set;
  logic cfg_refused;

  // Firewall setting and refusals
  fw_port_cfg_t [NUM_PORTS-1:0] fw_shadow;
  logic fw_commit;
  fw_refusal_t [NUM_PORTS-1:0][1:0] fw_refusal;
  logic [NUM_PORTS-1:0] fw_settled;
  logic [NUM_PORTS-1:0] fw_quiet;

  mdc_map_if map_if[NUM_PORTS] ();
  mdc_admit_if admit_a_if[NUM_PORTS] ();
  mdc_admit_if admit_b_if[NUM_PORTS] ();
  mdc_rdret_if rdret_if[NUM_SUBCH] ();
  mdc_err_if err_if[NUM_SUBCH] ();
  mdc_csr_if csr_if[NUM_CSR_WINDOWS] ();

  // ALERT replay between the schedulers and the DFI data paths
  mdc_issue_if sched_issue_if[NUM_SUBCH] ();
  mdc_issue_if dfi_issue_if[NUM_SUBCH] ();
  mdc_replay_if replay_if[NUM_SUBCH] ();
  logic replay_failed;
  logic replay_fail_set;
  logic replay_running;
  logic [REPLAY_TAU_W-1:0] replay_ack_cycles;
  logic command_shown;

  // Power management and initialization
  sched_cfg_t subch_cfg;
  logic sched_go;
  logic dram_reset_level;
  logic regs_dram_reset_n;
  logic [PD_IDLE_W-1:0] pd_idle;
  logic [IDLE_COUNT_W-1:0] sr_idle;
  power_state_e [NUM_SUBCH-1:0][NUM_RANKS-1:0] rank_state;
  mdc_mrw_if mrw_if[NUM_SUBCH] ();

  // Performance counter events
  subch_events_t [NUM_SUBCH-1:0] subch_events;
  logic [NUM_PORTS-1:0][NUM_SUBCH-1:0] read_lines;
  logic [NUM_PORTS-1:0][NUM_SUBCH-1:0] write_lines;
  logic [NUM_PORTS-1:0] ar_fire;
  logic [NUM_PORTS-1:0] r_fire;
  logic [NUM_PORTS-1:0] r_last;

  // Reset synchronizer
  mdc_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  // Registers
  mdc_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .map_cfg          (map_cfg),
      .sched_cfg        (sched_cfg),
      .tcyc             (tcyc),
      .dfi_init_start   (dfi_init_start),
      .dfi_reset_n      (regs_dram_reset_n),
      .dfi_init_complete(dfi_init_complete),
      .idle             (block_idle),
      .stopped          (&subch_stopped),
      .int_set          (int_set),
      .irq              (irq),
      .cfg_refused      (cfg_refused),
      .fw_default       (fw_default),
      .fw_shadow        (fw_shadow),
      .fw_commit        (fw_commit),
      .fw_refusal       (fw_refusal),
      .fw_settled       (fw_settled),
      .fw_quiet         (fw_quiet),
      .fw_irq           (fw_irq),
      .csr              (csr_if)
  );

  assign block_idle = (&port_idle) && (&subch_idle);

  // Interrupt events
  logic err_int_corr;
  logic err_int_uncorr;
  logic err_int_poison;
  logic err_int_dev_marked;
  logic err_int_dev_retired;
  logic err_int_dev_candidate;
  logic err_int_log_ovf;

  assign int_set[INT_CFG_ERR] = cfg_refused;
  assign int_set[INT_CORR] = err_int_corr;
  assign int_set[INT_UNCORR] = err_int_uncorr;
  assign int_set[INT_POISON] = err_int_poison;
  assign int_set[INT_DEV_MARKED] = err_int_dev_marked;
  assign int_set[INT_DEV_RETIRED] = err_int_dev_retired;
  assign int_set[INT_LOG_OVF] = err_int_log_ovf;
  assign int_set[INT_REPLAY_FAIL] = replay_fail_set;
  assign int_set[INT_DEV_CANDIDATE] = err_int_dev_candidate;

  // Error manager of both sub-channels
  mdc_err_mgr u_err_mgr (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .row_bits         (map_cfg.row_bits),
      .err_a            (err_if[0]),
      .err_b            (err_if[1]),
      .csr              (csr_if[CSR_WINDOW_ERROR]),
      .int_corr         (err_int_corr),
      .int_uncorr       (err_int_uncorr),
      .int_poison       (err_int_poison),
      .int_dev_marked   (err_int_dev_marked),
      .int_dev_retired  (err_int_dev_retired),
      .int_dev_candidate(err_int_dev_candidate),
      .int_log_ovf      (err_int_log_ovf)
  );
  // Initialization sequencer, run-time mode-register writes and power registers
  mdc_init_seq u_init_seq (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .csr              (csr_if[CSR_WINDOW_POWER]),
      .dfi_init_complete(dfi_init_complete),
      .two_ranks        (sched_cfg.two_ranks),
      .rank_state       (rank_state),
      .replay_freeze    (replay_if[0].freeze),
      .replay_running   (replay_running),
      .replay_failed    (replay_failed),
      .ack_cycles       (replay_ack_cycles),
      .command_shown    (command_shown),
      .mrw_a            (mrw_if[0]),
      .mrw_b            (mrw_if[1]),
      .sched_go         (sched_go),
      .dram_reset_level (dram_reset_level),
      .pd_idle          (pd_idle),
      .sr_idle          (sr_idle)
  );

  // Tell the sequencer when a command goes to either DFI
  assign command_shown = dfi_issue_if[0].col_valid || dfi_issue_if[0].row_valid
      || dfi_issue_if[1].col_valid || dfi_issue_if[1].row_valid;

  // Hold the sub-channels until the command list is done or skipped
  always_comb begin
    subch_cfg = sched_cfg;
    subch_cfg.enable = sched_cfg.enable && sched_go;
  end

  assign dfi_reset_n = regs_dram_reset_n && dram_reset_level;

  // Performance counters
  mdc_perf u_perf (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .csr         (csr_if[CSR_WINDOW_PERF]),
      .subch_events(subch_events),
      .read_lines  (read_lines),
      .write_lines (write_lines),
      .ar_fire     (ar_fire),
      .r_fire      (r_fire),
      .r_last      (r_last)
  );

  // Collect admitted lines per port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_lines
    assign read_lines[port][0] = admit_a_if[port].valid && admit_a_if[port].grant
        && admit_a_if[port].line.kind == LINE_READ;
    assign read_lines[port][1] = admit_b_if[port].valid && admit_b_if[port].grant
        && admit_b_if[port].line.kind == LINE_READ;
    assign write_lines[port][0] = admit_a_if[port].valid && admit_a_if[port].grant
        && (admit_a_if[port].line.kind == LINE_WRITE || admit_a_if[port].line.kind == LINE_RMW);
    assign write_lines[port][1] = admit_b_if[port].valid && admit_b_if[port].grant
        && (admit_b_if[port].line.kind == LINE_WRITE || admit_b_if[port].line.kind == LINE_RMW);
  end

  // Collect read handshakes per port
  assign ar_fire = {
    s3_axi_arvalid && s3_axi_arready,
    s2_axi_arvalid && s2_axi_arready,
    s1_axi_arvalid && s1_axi_arready,
    s0_axi_arvalid && s0_axi_arready
  };
  assign r_fire = {
    s3_axi_rvalid && s3_axi_rready,
    s2_axi_rvalid && s2_axi_rready,
    s1_axi_rvalid && s1_axi_rready,
    s0_axi_rvalid && s0_axi_rready
  };
  assign r_last = {s3_axi_rlast, s2_axi_rlast, s1_axi_rlast, s0_axi_rlast};

  // Mappers, one per port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_map
    mdc_addr_map u_map (
        .clk  (clk),
        .rst_n(rst_sync_n),
        .cfg  (map_cfg),
        .map  (map_if[port])
    );
  end

  // Port 0 front end
  mdc_axi_port #(
      .AXI_ID_W  (AXI_ID_W),
      .PORT_INDEX(0)
  ) u_port0 (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .axi_awid    (s0_axi_awid),
      .axi_awaddr  (s0_axi_awaddr),
      .axi_awlen   (s0_axi_awlen),
      .axi_awsize  (s0_axi_awsize),
      .axi_awburst (s0_axi_awburst),
      .axi_awlock  (s0_axi_awlock),
      .axi_awcache (s0_axi_awcache),
      .axi_awprot  (s0_axi_awprot),
      .axi_awqos   (s0_axi_awqos),
      .axi_awvalid (s0_axi_awvalid),
      .axi_awready (s0_axi_awready),
      .axi_wdata   (s0_axi_wdata),
      .axi_wstrb   (s0_axi_wstrb),
      .axi_wlast   (s0_axi_wlast),
      .axi_wvalid  (s0_axi_wvalid),
      .axi_wready  (s0_axi_wready),
      .axi_bid     (s0_axi_bid),
      .axi_bresp   (s0_axi_bresp),
      .axi_bvalid  (s0_axi_bvalid),
      .axi_bready  (s0_axi_bready),
      .axi_arid    (s0_axi_arid),
      .axi_araddr  (s0_axi_araddr),
      .axi_arlen   (s0_axi_arlen),
      .axi_arsize  (s0_axi_arsize),
      .axi_arburst (s0_axi_arburst),
      .axi_arlock  (s0_axi_arlock),
      .axi_arcache (s0_axi_arcache),
      .axi_arprot  (s0_axi_arprot),
      .axi_arqos   (s0_axi_arqos),
      .axi_arvalid (s0_axi_arvalid),
      .axi_arready (s0_axi_arready),
      .axi_rid     (s0_axi_rid),
      .axi_rdata   (s0_axi_rdata),
      .axi_rresp   (s0_axi_rresp),
      .axi_rlast   (s0_axi_rlast),
      .axi_rvalid  (s0_axi_rvalid),
      .axi_rready  (s0_axi_rready),
      .urgent   (urgent[0]),
      .map_cfg  (map_cfg),
      .sched_cfg(sched_cfg),
      .map      (map_if[0]),
      .admit0   (admit_a_if[0]),
      .admit1   (admit_b_if[0]),
      .rdret0   (rdret_if[0]),
      .rdret1   (rdret_if[1]),
      .replay_failed(replay_failed),
      .fw_shadow(fw_shadow[0]),
      .fw_commit(fw_commit),
      .fw_reset_access(fw_default[0]),
      .fw_refusal(fw_refusal[0]),
      .fw_settled(fw_settled[0]),
      .fw_quiet(fw_quiet[0]),
      .idle     (port_idle[0])
  );

  // Port 1 front end
  mdc_axi_port #(
      .AXI_ID_W  (AXI_ID_W),
      .PORT_INDEX(1)
  ) u_port1 (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .axi_awid    (s1_axi_awid),
      .axi_awaddr  (s1_axi_awaddr),
      .axi_awlen   (s1_axi_awlen),
      .axi_awsize  (s1_axi_awsize),
      .axi_awburst (s1_axi_awburst),
      .axi_awlock  (s1_axi_awlock),
      .axi_awcache (s1_axi_awcache),
      .axi_awprot  (s1_axi_awprot),
      .axi_awqos   (s1_axi_awqos),
      .axi_awvalid (s1_axi_awvalid),
      .axi_awready (s1_axi_awready),
      .axi_wdata   (s1_axi_wdata),
      .axi_wstrb   (s1_axi_wstrb),
      .axi_wlast   (s1_axi_wlast),
      .axi_wvalid  (s1_axi_wvalid),
      .axi_wready  (s1_axi_wready),
      .axi_bid     (s1_axi_bid),
      .axi_bresp   (s1_axi_bresp),
      .axi_bvalid  (s1_axi_bvalid),
      .axi_bready  (s1_axi_bready),
      .axi_arid    (s1_axi_arid),
      .axi_araddr  (s1_axi_araddr),
      .axi_arlen   (s1_axi_arlen),
      .axi_arsize  (s1_axi_arsize),
      .axi_arburst (s1_axi_arburst),
      .axi_arlock  (s1_axi_arlock),
      .axi_arcache (s1_axi_arcache),
      .axi_arprot  (s1_axi_arprot),
      .axi_arqos   (s1_axi_arqos),
      .axi_arvalid (s1_axi_arvalid),
      .axi_arready (s1_axi_arready),
      .axi_rid     (s1_axi_rid),
      .axi_rdata   (s1_axi_rdata),
      .axi_rresp   (s1_axi_rresp),
      .axi_rlast   (s1_axi_rlast),
      .axi_rvalid  (s1_axi_rvalid),
      .axi_rready  (s1_axi_rready),
      .urgent   (urgent[1]),
      .map_cfg  (map_cfg),
      .sched_cfg(sched_cfg),
      .map      (map_if[1]),
      .admit0   (admit_a_if[1]),
      .admit1   (admit_b_if[1]),
      .rdret0   (rdret_if[0]),
      .rdret1   (rdret_if[1]),
      .replay_failed(replay_failed),
      .fw_shadow(fw_shadow[1]),
      .fw_commit(fw_commit),
      .fw_reset_access(fw_default[1]),
      .fw_refusal(fw_refusal[1]),
      .fw_settled(fw_settled[1]),
      .fw_quiet(fw_quiet[1]),
      .idle     (port_idle[1])
  );

  // Port 2 front end
  mdc_axi_port #(
      .AXI_ID_W  (AXI_ID_W),
      .PORT_INDEX(2)
  ) u_port2 (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .axi_awid    (s2_axi_awid),
      .axi_awaddr  (s2_axi_awaddr),
      .axi_awlen   (s2_axi_awlen),
      .axi_awsize  (s2_axi_awsize),
      .axi_awburst (s2_axi_awburst),
      .axi_awlock  (s2_axi_awlock),
      .axi_awcache (s2_axi_awcache),
      .axi_awprot  (s2_axi_awprot),
      .axi_awqos   (s2_axi_awqos),
      .axi_awvalid (s2_axi_awvalid),
      .axi_awready (s2_axi_awready),
      .axi_wdata   (s2_axi_wdata),
      .axi_wstrb   (s2_axi_wstrb),
      .axi_wlast   (s2_axi_wlast),
      .axi_wvalid  (s2_axi_wvalid),
      .axi_wready  (s2_axi_wready),
      .axi_bid     (s2_axi_bid),
      .axi_bresp   (s2_axi_bresp),
      .axi_bvalid  (s2_axi_bvalid),
      .axi_bready  (s2_axi_bready),
      .axi_arid    (s2_axi_arid),
      .axi_araddr  (s2_axi_araddr),
      .axi_arlen   (s2_axi_arlen),
      .axi_arsize  (s2_axi_arsize),
      .axi_arburst (s2_axi_arburst),
      .axi_arlock  (s2_axi_arlock),
      .axi_arcache (s2_axi_arcache),
      .axi_arprot  (s2_axi_arprot),
      .axi_arqos   (s2_axi_arqos),
      .axi_arvalid (s2_axi_arvalid),
      .axi_arready (s2_axi_arready),
      .axi_rid     (s2_axi_rid),
      .axi_rdata   (s2_axi_rdata),
      .axi_rresp   (s2_axi_rresp),
      .axi_rlast   (s2_axi_rlast),
      .axi_rvalid  (s2_axi_rvalid),
      .axi_rready  (s2_axi_rready),
      .urgent   (urgent[2]),
      .map_cfg  (map_cfg),
      .sched_cfg(sched_cfg),
      .map      (map_if[2]),
      .admit0   (admit_a_if[2]),
      .admit1   (admit_b_if[2]),
      .rdret0   (rdret_if[0]),
      .rdret1   (rdret_if[1]),
      .replay_failed(replay_failed),
      .fw_shadow(fw_shadow[2]),
      .fw_commit(fw_commit),
      .fw_reset_access(fw_default[2]),
      .fw_refusal(fw_refusal[2]),
      .fw_settled(fw_settled[2]),
      .fw_quiet(fw_quiet[2]),
      .idle     (port_idle[2])
  );

  // Port 3 front end
  mdc_axi_port #(
      .AXI_ID_W  (AXI_ID_W),
      .PORT_INDEX(3)
  ) u_port3 (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .axi_awid    (s3_axi_awid),
      .axi_awaddr  (s3_axi_awaddr),
      .axi_awlen   (s3_axi_awlen),
      .axi_awsize  (s3_axi_awsize),
      .axi_awburst (s3_axi_awburst),
      .axi_awlock  (s3_axi_awlock),
      .axi_awcache (s3_axi_awcache),
      .axi_awprot  (s3_axi_awprot),
      .axi_awqos   (s3_axi_awqos),
      .axi_awvalid (s3_axi_awvalid),
      .axi_awready (s3_axi_awready),
      .axi_wdata   (s3_axi_wdata),
      .axi_wstrb   (s3_axi_wstrb),
      .axi_wlast   (s3_axi_wlast),
      .axi_wvalid  (s3_axi_wvalid),
      .axi_wready  (s3_axi_wready),
      .axi_bid     (s3_axi_bid),
      .axi_bresp   (s3_axi_bresp),
      .axi_bvalid  (s3_axi_bvalid),
      .axi_bready  (s3_axi_bready),
      .axi_arid    (s3_axi_arid),
      .axi_araddr  (s3_axi_araddr),
      .axi_arlen   (s3_axi_arlen),
      .axi_arsize  (s3_axi_arsize),
      .axi_arburst (s3_axi_arburst),
      .axi_arlock  (s3_axi_arlock),
      .axi_arcache (s3_axi_arcache),
      .axi_arprot  (s3_axi_arprot),
      .axi_arqos   (s3_axi_arqos),
      .axi_arvalid (s3_axi_arvalid),
      .axi_arready (s3_axi_arready),
      .axi_rid     (s3_axi_rid),
      .axi_rdata   (s3_axi_rdata),
      .axi_rresp   (s3_axi_rresp),
      .axi_rlast   (s3_axi_rlast),
      .axi_rvalid  (s3_axi_rvalid),
      .axi_rready  (s3_axi_rready),
      .urgent   (urgent[3]),
      .map_cfg  (map_cfg),
      .sched_cfg(sched_cfg),
      .map      (map_if[3]),
      .admit0   (admit_a_if[3]),
      .admit1   (admit_b_if[3]),
      .rdret0   (rdret_if[0]),
      .rdret1   (rdret_if[1]),
      .replay_failed(replay_failed),
      .fw_shadow(fw_shadow[3]),
      .fw_commit(fw_commit),
      .fw_reset_access(fw_default[3]),
      .fw_refusal(fw_refusal[3]),
      .fw_settled(fw_settled[3]),
      .fw_quiet(fw_quiet[3]),
      .idle     (port_idle[3])
  );
  // Sub-channel A engine
  mdc_subch #(
      .SUBCH_INDEX(0)
  ) u_subch_a (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .sched_cfg       (subch_cfg),
      .tcyc            (tcyc),
      .port0           (admit_a_if[0]),
      .port1           (admit_a_if[1]),
      .port2           (admit_a_if[2]),
      .port3           (admit_a_if[3]),
      .rdret           (rdret_if[0]),
      .sched_issue     (sched_issue_if[0]),
      .dfi_issue       (dfi_issue_if[0]),
      .replay          (replay_if[0]),
      .err             (err_if[0]),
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
      .idle            (subch_idle[0]),
      .pd_idle         (pd_idle),
      .sr_idle         (sr_idle),
      .mrw             (mrw_if[0]),
      .rank_state      (rank_state[0]),
      .stopped         (subch_stopped[0]),
      .events          (subch_events[0])
  );

  // Sub-channel B engine
  mdc_subch #(
      .SUBCH_INDEX(1)
  ) u_subch_b (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .sched_cfg       (subch_cfg),
      .tcyc            (tcyc),
      .port0           (admit_b_if[0]),
      .port1           (admit_b_if[1]),
      .port2           (admit_b_if[2]),
      .port3           (admit_b_if[3]),
      .rdret           (rdret_if[1]),
      .sched_issue     (sched_issue_if[1]),
      .dfi_issue       (dfi_issue_if[1]),
      .replay          (replay_if[1]),
      .err             (err_if[1]),
      .dfi_cmd_kind    (dfi_cmd_kind[1]),
      .dfi_cmd_rank    (dfi_cmd_rank[1]),
      .dfi_cmd_bg      (dfi_cmd_bg[1]),
      .dfi_cmd_bank    (dfi_cmd_bank[1]),
      .dfi_cmd_row     (dfi_cmd_row[1]),
      .dfi_cmd_col     (dfi_cmd_col[1]),
      .dfi_cmd_ap      (dfi_cmd_ap[1]),
      .dfi_cmd_mr_rcd  (dfi_cmd_mr_rcd[1]),
      .dfi_cmd_mr_addr (dfi_cmd_mr_addr[1]),
      .dfi_cmd_mr_data (dfi_cmd_mr_data[1]),
      .dfi_wrdata_en   (dfi_wrdata_en[1]),
      .dfi_wrdata      (dfi_wrdata[1]),
      .dfi_rddata_en   (dfi_rddata_en[1]),
      .dfi_rddata_valid(dfi_rddata_valid[1]),
      .dfi_rddata      (dfi_rddata[1]),
      .idle            (subch_idle[1]),
      .pd_idle         (pd_idle),
      .sr_idle         (sr_idle),
      .mrw             (mrw_if[1]),
      .rank_state      (rank_state[1]),
      .stopped         (subch_stopped[1]),
      .events          (subch_events[1])
  );

  // ALERT replay
  mdc_replay u_replay (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .tcyc         (tcyc),
      .dfi_alert_n  (dfi_alert_n),
      .sched_a      (sched_issue_if[0]),
      .sched_b      (sched_issue_if[1]),
      .dfi_a        (dfi_issue_if[0]),
      .dfi_b        (dfi_issue_if[1]),
      .ctrl_a       (replay_if[0]),
      .ctrl_b       (replay_if[1]),
      .csr          (csr_if[CSR_WINDOW_REPLAY]),
      .replay_failed(replay_failed),
      .fail_set      (replay_fail_set),
      .replay_running(replay_running),
      .ack_cycles    (replay_ack_cycles)
  );

endmodule
