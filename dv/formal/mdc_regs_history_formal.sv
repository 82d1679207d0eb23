// Register block history equivalence top

module mdc_regs_history_formal
  import mdc_pkg::*;
#(
    // Compare the write fields of the unit windows in every cycle, not only in their access phase
    parameter bit ALL_CYCLES = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    input logic dfi_init_complete,
    input logic idle,
    input logic stopped,
    input logic [NUM_INTERRUPTS-1:0] int_set,
    input logic [NUM_PORTS-1:0][FW_ACCESS_W-1:0] fw_default,
    input fw_refusal_t [NUM_PORTS-1:0][1:0] fw_refusal,
    input logic [NUM_PORTS-1:0] fw_settled,
    input logic [NUM_PORTS-1:0] fw_quiet,
    input logic [NUM_CSR_WINDOWS-1:0] window_hit,
    input logic [NUM_CSR_WINDOWS-1:0] window_hit_static,
    input logic [NUM_CSR_WINDOWS-1:0][31:0] window_rdata,
    input logic [NUM_CSR_WINDOWS-1:0] window_refuse
);

  typedef struct packed {
    logic [31:0] prdata;
    logic pready;
    logic pslverr;
    map_cfg_t map_cfg;
    sched_cfg_t sched_cfg;
    timing_cyc_t tcyc;
    logic dfi_init_start;
    logic dfi_reset_n;
    logic irq;
    logic cfg_refused;
    fw_port_cfg_t [NUM_PORTS-1:0] fw_shadow;
    logic fw_commit;
    logic fw_irq;
  } regs_out_t;

  // Window outputs that hold in every cycle
  typedef struct packed {
    logic [15:0] addr;
    logic access;
    logic [15:0] access_addr;
    logic commit;
    logic enabled;
  } window_out_t;

  // Window outputs that the units read in the access phase only
  typedef struct packed {
    logic write;
    logic [31:0] wdata;
    logic [3:0] strobe;
    logic [31:0] written_ones;
  } window_write_t;

  regs_out_t release_out;
  regs_out_t earlier_out;
  window_out_t [NUM_CSR_WINDOWS-1:0] release_window;
  window_out_t [NUM_CSR_WINDOWS-1:0] earlier_window;
  window_write_t [NUM_CSR_WINDOWS-1:0] release_write;
  window_write_t [NUM_CSR_WINDOWS-1:0] earlier_write;

  mdc_csr_if release_csr[NUM_CSR_WINDOWS] ();
  mdc_csr_if earlier_csr[NUM_CSR_WINDOWS] ();

  // Answer both blocks from the same unit windows
  for (genvar w = 0; w < NUM_CSR_WINDOWS; w++) begin : g_window
    assign release_csr[w].hit = window_hit[w];
    assign release_csr[w].hit_static = window_hit_static[w];
    assign release_csr[w].rdata = window_rdata[w];
    assign release_csr[w].refuse = window_refuse[w];
    assign earlier_csr[w].hit = window_hit[w];
    assign earlier_csr[w].hit_static = window_hit_static[w];
    assign earlier_csr[w].rdata = window_rdata[w];
    assign earlier_csr[w].refuse = window_refuse[w];

    assign release_window[w] = '{
            addr: release_csr[w].addr,
            access : release_csr[w].access,
            access_addr: release_csr[w].access_addr,
            commit: release_csr[w].commit,
            enabled: release_csr[w].enabled
        };
    assign earlier_window[w] = '{
            addr: earlier_csr[w].addr,
            access : earlier_csr[w].access,
            access_addr: earlier_csr[w].access_addr,
            commit: earlier_csr[w].commit,
            enabled: earlier_csr[w].enabled
        };
    assign release_write[w] = '{
            write: release_csr[w].write,
            wdata: release_csr[w].wdata,
            strobe: release_csr[w].strobe,
            written_ones: release_csr[w].written_ones
        };
    assign earlier_write[w] = '{
            write: earlier_csr[w].write,
            wdata: earlier_csr[w].wdata,
            strobe: earlier_csr[w].strobe,
            written_ones: earlier_csr[w].written_ones
        };
  end

  mdc_regs u_release (
      .clk              (clk),
      .rst_n            (rst_n),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (release_out.prdata),
      .pready           (release_out.pready),
      .pslverr          (release_out.pslverr),
      .map_cfg          (release_out.map_cfg),
      .sched_cfg        (release_out.sched_cfg),
      .tcyc             (release_out.tcyc),
      .dfi_init_start   (release_out.dfi_init_start),
      .dfi_reset_n      (release_out.dfi_reset_n),
      .dfi_init_complete(dfi_init_complete),
      .idle             (idle),
      .stopped          (stopped),
      .int_set          (int_set),
      .irq              (release_out.irq),
      .cfg_refused      (release_out.cfg_refused),
      .fw_default       (fw_default),
      .fw_shadow        (release_out.fw_shadow),
      .fw_commit        (release_out.fw_commit),
      .fw_refusal       (fw_refusal),
      .fw_settled       (fw_settled),
      .fw_quiet         (fw_quiet),
      .fw_irq           (release_out.fw_irq),
      .csr              (release_csr)
  );

  mdc_regs_old u_earlier (
      .clk              (clk),
      .rst_n            (rst_n),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (earlier_out.prdata),
      .pready           (earlier_out.pready),
      .pslverr          (earlier_out.pslverr),
      .map_cfg          (earlier_out.map_cfg),
      .sched_cfg        (earlier_out.sched_cfg),
      .tcyc             (earlier_out.tcyc),
      .dfi_init_start   (earlier_out.dfi_init_start),
      .dfi_reset_n      (earlier_out.dfi_reset_n),
      .dfi_init_complete(dfi_init_complete),
      .idle             (idle),
      .stopped          (stopped),
      .int_set          (int_set),
      .irq              (earlier_out.irq),
      .cfg_refused      (earlier_out.cfg_refused),
      .fw_default       (fw_default),
      .fw_shadow        (earlier_out.fw_shadow),
      .fw_commit        (earlier_out.fw_commit),
      .fw_refusal       (fw_refusal),
      .fw_settled       (fw_settled),
      .fw_quiet         (fw_quiet),
      .fw_irq           (earlier_out.fw_irq),
      .csr              (earlier_csr)
  );

`ifdef FORMAL
  typedef struct packed {
    logic [15:0] paddr;
    logic pwrite;
    logic [3:0] pstrb;
    logic [2:0] pprot;
  } apb_control_t;

  logic started_q = 1'b0;
  logic reset_done_q = 1'b0;
  logic psel_q;
  logic penable_q;
  logic pready_q;
  apb_control_t control;
  apb_control_t control_q;
  logic [31:0] pwdata_q;
  logic setup_q;
  logic waiting_q;

  assign control = '{paddr: paddr, pwrite: pwrite, pstrb: pstrb, pprot: pprot};

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      reset_done_q <= 1'b1;
    end
    psel_q <= psel;
    penable_q <= penable;
    pready_q <= release_out.pready;
    control_q <= control;
    pwdata_q <= pwdata;
  end

  assign setup_q   = psel_q && !penable_q;
  assign waiting_q = psel_q && penable_q && !pready_q;

  // Start in reset, and keep the requester to the APB4 rules
  // PENABLE rises only after a setup cycle and falls after the cycle that
  // completes with PREADY. The controls hold from the setup phase until the
  // access phase ends, the write data only in a write, and a read strobes no lane.
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
      assume (!penable);
    end
    assume (!penable || psel);
    assume (pwrite || pstrb == '0);
    if (started_q) begin
      assume (!penable || setup_q || waiting_q);
      if (setup_q || waiting_q) begin
        assume (psel && penable);
        assume (control == control_q);
        assume (!pwrite || pwdata == pwdata_q);
      end
    end
  end

  // Compare every output from the cycle after the first reset cycle
  always_comb begin
    if (reset_done_q) begin
      assert (release_out.prdata == earlier_out.prdata);
      assert (release_out.pready == earlier_out.pready);
      assert (release_out.pslverr == earlier_out.pslverr);
      assert (release_out.map_cfg == earlier_out.map_cfg);
      assert (release_out.sched_cfg == earlier_out.sched_cfg);
      assert (release_out.tcyc == earlier_out.tcyc);
      assert (release_out.dfi_init_start == earlier_out.dfi_init_start);
      assert (release_out.dfi_reset_n == earlier_out.dfi_reset_n);
      assert (release_out.irq == earlier_out.irq);
      assert (release_out.cfg_refused == earlier_out.cfg_refused);
      assert (release_out.fw_shadow == earlier_out.fw_shadow);
      assert (release_out.fw_commit == earlier_out.fw_commit);
      assert (release_out.fw_irq == earlier_out.fw_irq);
      for (int w = 0; w < NUM_CSR_WINDOWS; w++) begin
        assert (release_window[w] == earlier_window[w]);
        if (ALL_CYCLES || release_window[w].access) begin
          assert (release_write[w] == earlier_write[w]);
        end
      end
    end
  end

  // Check that both blocks hold the same state and that the release holds the controls of
  // the setup phase, which makes the comparison inductive
  always_comb begin
    if (reset_done_q) begin
      // Compare the register block's own state
      assert (u_release.ready_q == u_earlier.ready_q);
      assert (u_release.addr_q == u_earlier.addr_q);
      assert (u_release.mapped_q == u_earlier.mapped_q);
      assert (u_release.static_q == u_earlier.static_q);
      assert (u_release.secure_q == u_earlier.secure_q);
      assert (u_release.locked_q == u_earlier.locked_q);
      assert (u_release.selected == u_earlier.selected);
      assert (u_release.held_word == u_earlier.held_word);
      assert (u_release.ctrl_enable == u_earlier.ctrl_enable);
      assert (u_release.ctrl_init_start == u_earlier.ctrl_init_start);
      assert (u_release.ctrl_dram_reset_n == u_earlier.ctrl_dram_reset_n);
      assert (u_release.int_status == u_earlier.int_status);
      assert (u_release.int_enable == u_earlier.int_enable);
      assert (u_release.two_ranks == u_earlier.two_ranks);
      assert (u_release.row_bits == u_earlier.row_bits);
      assert (u_release.auto_precharge == u_earlier.auto_precharge);
      assert (u_release.age_cap == u_earlier.age_cap);
      assert (u_release.wr_high == u_earlier.wr_high);
      assert (u_release.wr_low == u_earlier.wr_low);
      assert (u_release.batch_min == u_earlier.batch_min);
      assert (u_release.rd_batch_max == u_earlier.rd_batch_max);
      assert (u_release.wr_batch_max == u_earlier.wr_batch_max);
      assert (u_release.batch_cycles_max == u_earlier.batch_cycles_max);
      assert (u_release.occ_cap == u_earlier.occ_cap);
      assert (u_release.port_weight == u_earlier.port_weight);
      assert (u_release.refresh_enable == u_earlier.refresh_enable);
      assert (u_release.refresh_same_bank == u_earlier.refresh_same_bank);
      assert (u_release.ref_postpone_max == u_earlier.ref_postpone_max);
      assert (u_release.ref_pullin_max == u_earlier.ref_pullin_max);
      assert (u_release.raa_manage == u_earlier.raa_manage);
      assert (u_release.raa_block == u_earlier.raa_block);
      assert (u_release.raa_decrement == u_earlier.raa_decrement);
      assert (u_release.hammer_sub_cycles == u_earlier.hammer_sub_cycles);
      assert (u_release.hammer_limit == u_earlier.hammer_limit);
      assert (u_release.stopping == u_earlier.stopping);
      assert (u_release.running == u_earlier.running);

      // Compare the timing registers and their conversion
      assert (u_release.u_timing.selected == u_earlier.u_timing.selected);
      assert (u_release.u_timing.timing_tck == u_earlier.u_timing.timing_tck);
      assert (u_release.u_timing.u_convert.tck_sum_q == u_earlier.u_timing.u_convert.tck_sum_q);
      assert (u_release.u_timing.u_convert.refi_q == u_earlier.u_timing.u_convert.refi_q);
      assert (u_release.u_timing.u_convert.rl_q == u_earlier.u_timing.u_convert.rl_q);
      assert (u_release.u_timing.u_convert.wl_q == u_earlier.u_timing.u_convert.wl_q);
      assert (u_release.u_timing.u_convert.tcyc == u_earlier.u_timing.u_convert.tcyc);

      // Compare the region and fold registers and the region check
      assert (u_release.u_map.selected == u_earlier.u_map.selected);
      assert (u_release.u_map.fold_mask == u_earlier.u_map.fold_mask);
      assert (u_release.u_map.region_base_high == u_earlier.u_map.region_base_high);
      assert (u_release.u_map.region_base_low == u_earlier.u_map.region_base_low);
      assert (u_release.u_map.region_enable == u_earlier.u_map.region_enable);
      assert (u_release.u_map.region_end == u_earlier.u_map.region_end);
      assert (u_release.u_map.region_pitch == u_earlier.u_map.region_pitch);
      assert (u_release.u_map.region_size == u_earlier.u_map.region_size);
      assert (u_release.u_map.region_tile_h == u_earlier.u_map.region_tile_h);
      assert (u_release.u_map.region_tile_w == u_earlier.u_map.region_tile_w);
      assert (u_release.u_map.region_tiled == u_earlier.u_map.region_tiled);
      assert (u_release.u_map.u_region_check.accepted == u_earlier.u_map.u_region_check.accepted);
      assert (u_release.u_map.u_region_check.cfg_err == u_earlier.u_map.u_region_check.cfg_err);
      assert (u_release.u_map.u_region_check.count == u_earlier.u_map.u_region_check.count);
      assert (u_release.u_map.u_region_check.current == u_earlier.u_map.u_region_check.current);
      assert (u_release.u_map.u_region_check.passed == u_earlier.u_map.u_region_check.passed);
      assert (u_release.u_map.u_region_check.pending == u_earlier.u_map.u_region_check.pending);
      assert (u_release.u_map.u_region_check.ready == u_earlier.u_map.u_region_check.ready);
      assert (u_release.u_map.u_region_check.recip == u_earlier.u_map.u_region_check.recip);
      assert (u_release.u_map.u_region_check.recip_dividend
          == u_earlier.u_map.u_region_check.recip_dividend);
      assert (u_release.u_map.u_region_check.recip_remainder
          == u_earlier.u_map.u_region_check.recip_remainder);
      assert (u_release.u_map.u_region_check.refused == u_earlier.u_map.u_region_check.refused);
      assert (u_release.u_map.u_region_check.rows_dividend
          == u_earlier.u_map.u_region_check.rows_dividend);
      assert (u_release.u_map.u_region_check.rows_remainder
          == u_earlier.u_map.u_region_check.rows_remainder);
      assert (u_release.u_map.u_region_check.state == u_earlier.u_map.u_region_check.state);

      // Compare the firewall registers
      assert (u_release.u_firewall.commit_q == u_earlier.u_firewall.commit_q);
      assert (u_release.u_firewall.count_q == u_earlier.u_firewall.count_q);
      assert (u_release.u_firewall.global_lock_q == u_earlier.u_firewall.global_lock_q);
      assert (u_release.u_firewall.int_enable_q == u_earlier.u_firewall.int_enable_q);
      assert (u_release.u_firewall.int_status_q == u_earlier.u_firewall.int_status_q);
      assert (u_release.u_firewall.record_overflow_q == u_earlier.u_firewall.record_overflow_q);
      assert (u_release.u_firewall.record_port_q == u_earlier.u_firewall.record_port_q);
      assert (u_release.u_firewall.record_q == u_earlier.u_firewall.record_q);
      assert (u_release.u_firewall.refusal_q == u_earlier.u_firewall.refusal_q);
      assert (u_release.u_firewall.shadow == u_earlier.u_firewall.shadow);
      assert (u_release.u_firewall.window_lock_q == u_earlier.u_firewall.window_lock_q);

      // Compare the captured controls with the setup phase
      if (u_release.ready_q && (setup_q || waiting_q)) begin
        assert (u_release.write_q == control_q.pwrite);
        assert (u_release.strobe_q == control_q.pstrb);
        assert (u_release.nonsecure_q == control_q.pprot[1]);
        assert (!control_q.pwrite || u_release.wdata_q == pwdata_q);
      end
    end
  end

  // Show committed and refused writes, a window read and a write held for a wait state
  logic release_access;

  assign release_access = psel && penable && release_out.pready;

  always_comb begin
    if (reset_done_q && rst_n) begin
      cover (release_access && pwrite && !release_out.pslverr && paddr == mdc_reg_pkg::ADDR_SCHED);
      cover (release_out.fw_commit);
      cover (release_access && pwrite && release_out.pslverr && paddr == mdc_reg_pkg::ADDR_CTRL);
      cover (release_access && !pwrite && release_window[0].access && !release_out.pslverr);
      cover (release_access && pwrite && waiting_q);
    end
  end
`endif

endmodule
