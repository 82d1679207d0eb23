// DDR5 timing registers

module mdc_regs_timing_file
  import mdc_pkg::*;
  import mdc_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Setup address and the write of the access phase
    input  logic [15:0] addr,
    output logic        hit,
    output logic [31:0] rdata,
    input  logic        write,
    input  logic [31:0] wdata,

    output timing_cyc_t tcyc
);

  localparam int WORD_SHIFT = 2;
  localparam int TIMING_COUNT = ((int'(ADDR_T_MRW) - int'(ADDR_T_CL)) >> WORD_SHIFT) + 1;

  logic [TIMING_COUNT-1:0][TCK_W-1:0] timing_tck;
  logic [TIMING_COUNT-1:0] sel_timing;
  logic [TIMING_COUNT-1:0] selected;
  // Every timing register has the layout of T_CL, and its reserved bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  t_cl_layout_t write_timing;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int timing_slot(input logic [15:0] address);
    return (int'(address) - int'(ADDR_T_CL)) >> WORD_SHIFT;
  endfunction

  // Decode the setup address and return its word
  always_comb begin
    t_cl_layout_t timing_word;
    rdata = '0;
    for (int i = 0; i < TIMING_COUNT; i++) begin
      sel_timing[i] = addr == ADDR_T_CL + 16'(i << WORD_SHIFT);
      timing_word = '0;
      timing_word.value = timing_tck[i];
      if (sel_timing[i]) rdata |= timing_word;
    end
  end

  assign hit = sel_timing != '0;

  // Hold the decode into the access phase, where the APB address is unchanged
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      selected <= '0;
    end else begin
      selected <= sel_timing;
    end
  end

  // Store the written values
  assign write_timing = wdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing_tck[timing_slot(ADDR_T_CL)] <= RESET_T_CL_VALUE;
      timing_tck[timing_slot(ADDR_T_CWL)] <= RESET_T_CWL_VALUE;
      timing_tck[timing_slot(ADDR_T_RCD)] <= RESET_T_RCD_VALUE;
      timing_tck[timing_slot(ADDR_T_RP)] <= RESET_T_RP_VALUE;
      timing_tck[timing_slot(ADDR_T_RAS)] <= RESET_T_RAS_VALUE;
      timing_tck[timing_slot(ADDR_T_RC)] <= RESET_T_RC_VALUE;
      timing_tck[timing_slot(ADDR_T_RRD_S)] <= RESET_T_RRD_S_VALUE;
      timing_tck[timing_slot(ADDR_T_RRD_L)] <= RESET_T_RRD_L_VALUE;
      timing_tck[timing_slot(ADDR_T_FAW)] <= RESET_T_FAW_VALUE;
      timing_tck[timing_slot(ADDR_T_CCD_S)] <= RESET_T_CCD_S_VALUE;
      timing_tck[timing_slot(ADDR_T_CCD_L)] <= RESET_T_CCD_L_VALUE;
      timing_tck[timing_slot(ADDR_T_CCD_L_WR)] <= RESET_T_CCD_L_WR_VALUE;
      timing_tck[timing_slot(ADDR_T_RDWR)] <= RESET_T_RDWR_VALUE;
      timing_tck[timing_slot(ADDR_T_WTR_S)] <= RESET_T_WTR_S_VALUE;
      timing_tck[timing_slot(ADDR_T_WTR_L)] <= RESET_T_WTR_L_VALUE;
      timing_tck[timing_slot(ADDR_T_RTP)] <= RESET_T_RTP_VALUE;
      timing_tck[timing_slot(ADDR_T_WR)] <= RESET_T_WR_VALUE;
      timing_tck[timing_slot(ADDR_T_RTRS)] <= RESET_T_RTRS_VALUE;
      timing_tck[timing_slot(ADDR_T_RFC)] <= RESET_T_RFC_VALUE;
      timing_tck[timing_slot(ADDR_T_RFCSB)] <= RESET_T_RFCSB_VALUE;
      timing_tck[timing_slot(ADDR_T_RFM)] <= RESET_T_RFM_VALUE;
      timing_tck[timing_slot(ADDR_T_RFMSB)] <= RESET_T_RFMSB_VALUE;
      timing_tck[timing_slot(ADDR_T_REFI)] <= RESET_T_REFI_VALUE;
      timing_tck[timing_slot(ADDR_T_MRD)] <= RESET_T_MRD_VALUE;
      timing_tck[timing_slot(ADDR_T_XP)] <= RESET_T_XP_VALUE;
      timing_tck[timing_slot(ADDR_T_XS)] <= RESET_T_XS_VALUE;
      timing_tck[timing_slot(ADDR_T_PD)] <= RESET_T_PD_VALUE;
      timing_tck[timing_slot(ADDR_T_CKSRE)] <= RESET_T_CKSRE_VALUE;
      timing_tck[timing_slot(ADDR_T_REFSBRD)] <= RESET_T_REFSBRD_VALUE;
      timing_tck[timing_slot(ADDR_T_CPDED)] <= RESET_T_CPDED_VALUE;
      timing_tck[timing_slot(ADDR_T_CKSRX)] <= RESET_T_CKSRX_VALUE;
      timing_tck[timing_slot(ADDR_T_MRW)] <= RESET_T_MRW_VALUE;
    end else begin
      for (int i = 0; i < TIMING_COUNT; i++) begin
        if (write && selected[i]) begin
          timing_tck[i] <= write_timing.value;
        end
      end
    end
  end

  // Convert to controller cycles
  mdc_regs_timing u_convert (
      .clk       (clk),
      .rst_n     (rst_n),
      .t_cl      (timing_tck[timing_slot(ADDR_T_CL)]),
      .t_cwl     (timing_tck[timing_slot(ADDR_T_CWL)]),
      .t_rcd     (timing_tck[timing_slot(ADDR_T_RCD)]),
      .t_rp      (timing_tck[timing_slot(ADDR_T_RP)]),
      .t_ras     (timing_tck[timing_slot(ADDR_T_RAS)]),
      .t_rc      (timing_tck[timing_slot(ADDR_T_RC)]),
      .t_rrd_s   (timing_tck[timing_slot(ADDR_T_RRD_S)]),
      .t_rrd_l   (timing_tck[timing_slot(ADDR_T_RRD_L)]),
      .t_faw     (timing_tck[timing_slot(ADDR_T_FAW)]),
      .t_ccd_s   (timing_tck[timing_slot(ADDR_T_CCD_S)]),
      .t_ccd_l   (timing_tck[timing_slot(ADDR_T_CCD_L)]),
      .t_ccd_l_wr(timing_tck[timing_slot(ADDR_T_CCD_L_WR)]),
      .t_rdwr    (timing_tck[timing_slot(ADDR_T_RDWR)]),
      .t_wtr_s   (timing_tck[timing_slot(ADDR_T_WTR_S)]),
      .t_wtr_l   (timing_tck[timing_slot(ADDR_T_WTR_L)]),
      .t_rtp     (timing_tck[timing_slot(ADDR_T_RTP)]),
      .t_wr      (timing_tck[timing_slot(ADDR_T_WR)]),
      .t_rtrs    (timing_tck[timing_slot(ADDR_T_RTRS)]),
      .t_rfc     (timing_tck[timing_slot(ADDR_T_RFC)]),
      .t_rfcsb   (timing_tck[timing_slot(ADDR_T_RFCSB)]),
      .t_rfm     (timing_tck[timing_slot(ADDR_T_RFM)]),
      .t_rfmsb   (timing_tck[timing_slot(ADDR_T_RFMSB)]),
      .t_refi    (timing_tck[timing_slot(ADDR_T_REFI)]),
      .t_mrd     (timing_tck[timing_slot(ADDR_T_MRD)]),
      .t_xp      (timing_tck[timing_slot(ADDR_T_XP)]),
      .t_xs      (timing_tck[timing_slot(ADDR_T_XS)]),
      .t_pd      (timing_tck[timing_slot(ADDR_T_PD)]),
      .t_cksre   (timing_tck[timing_slot(ADDR_T_CKSRE)]),
      .t_refsbrd (timing_tck[timing_slot(ADDR_T_REFSBRD)]),
      .t_cpded   (timing_tck[timing_slot(ADDR_T_CPDED)]),
      .t_cksrx   (timing_tck[timing_slot(ADDR_T_CKSRX)]),
      .t_mrw     (timing_tck[timing_slot(ADDR_T_MRW)]),
      .tcyc      (tcyc)
  );

endmodule
