// Trigger register checker

module mdc_trigger_sva
  import mdc_pkg::*;
  import mdc_reg_pkg::*;
  import mdc_sva_pkg::REGION_CHECK_BOUND;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input logic [15:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr,

    // Interrupt
    input logic irq,

    // Mode-register write requests of the sequencer
    input logic [NUM_SUBCH-1:0] mrw_valid,
    input logic [NUM_SUBCH-1:0] mrw_done,
    input logic [NUM_SUBCH-1:0][RANK_W-1:0] mrw_rank,
    input logic [NUM_SUBCH-1:0] mrw_rcd,
    input logic [NUM_SUBCH-1:0][7:0] mrw_addr,
    input logic [NUM_SUBCH-1:0][7:0] mrw_data,

    // Retired device per sub-channel and rank
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] erase_valid,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][DEVICE_IDX_W-1:0] erase_device,

    // Region settings and verdicts. Only the fields that a check writes are compared.
    /* verilator lint_off UNUSEDSIGNAL */
    input map_cfg_t map_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic cfg_refused,

    // Register windows of the units
    input logic [NUM_CSR_WINDOWS-1:0] csr_access,
    input logic [NUM_CSR_WINDOWS-1:0] csr_write,
    input logic [NUM_CSR_WINDOWS-1:0] csr_commit,
    input logic [NUM_CSR_WINDOWS-1:0][15:0] csr_access_addr,
    input logic [NUM_CSR_WINDOWS-1:0][3:0] csr_strobe,
    input logic [NUM_CSR_WINDOWS-1:0][31:0] csr_written_ones
);

  localparam int LANES = 4;
  localparam logic [15:0] REGION_STRIDE = ADDR_REGION1_CFG - ADDR_REGION0_CFG;

  // A verdict shows in the cycle after its check ends
  localparam int CHECK_BOUND = REGION_CHECK_BOUND + 1;
  localparam int CHECK_W = $clog2(CHECK_BOUND + 1);

  // Follow the synchronized reset that the block's registers use
  // With the raw input, the live value in disable iff ends one edge before the block's
  // registers leave reset, so a one-edge pulse let checks run on state not yet cleared.
  logic in_reset;

  assign in_reset = !rst_n;

  // Decode the APB write of this cycle
  logic write_phase;
  logic accepted;
  logic [31:0] lane_mask;
  logic [31:0] ones;

  assign write_phase = psel && penable && pready && pwrite;
  assign accepted = write_phase && !pslverr;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_mask[8*lane+:8] = {8{pstrb[lane]}};
  end

  assign ones = pwdata & lane_mask;

  // Interrupt status and enable
  logic [NUM_INTERRUPTS-1:0] int_enable_q;
  logic [NUM_INTERRUPTS-1:0] enable_merged;
  logic clear_write;
  logic enable_write;

  assign enable_merged = (int_enable_q & ~lane_mask[NUM_INTERRUPTS-1:0]) | ones[NUM_INTERRUPTS-1:0];
  assign enable_write = accepted && paddr == ADDR_INT_ENABLE && (pstrb & LANES_INT_ENABLE) != '0;

  // Only a 1 written in a strobed lane to an enabled bit can lower irq
  assign clear_write = accepted && paddr == ADDR_INT_STATUS
      && (ones[NUM_INTERRUPTS-1:0] & int_enable_q) != '0;

  always_ff @(posedge clk) begin
    if (in_reset) begin
      int_enable_q <= RESET_INT_ENABLE[NUM_INTERRUPTS-1:0];
    end else if (accepted && paddr == ADDR_INT_ENABLE) begin
      int_enable_q <= enable_merged;
    end
  end

  a_irq_falls_on_clear :
  assert property (@(posedge clk) disable iff (in_reset) $fell(
      irq
  ) |-> $past(
      clear_write || enable_write
  ))
  else
    $error("irq fell without a strobed INT_STATUS clear of an enabled bit or an INT_ENABLE write");

  // Command list start and run-time MRW
  /* verilator lint_off UNUSEDSIGNAL */
  init_ctrl_layout_t init_ones;
  /* verilator lint_on UNUSEDSIGNAL */
  mrw_cmd_layout_t mrw_held_q;
  mrw_cmd_layout_t mrw_merged;
  logic mrw_act;
  logic list_write;
  logic list_active_q;

  assign init_ones = ones;
  assign mrw_merged = (mrw_held_q & ~lane_mask) | ones;
  assign mrw_act = accepted && paddr == ADDR_MRW_CMD && (pstrb & LANES_MRW_CMD) != '0;
  assign list_write = accepted && paddr >= ADDR_SEQ0_ENTRY && paddr <= ADDR_SEQ63_ENTRY;

  // Keep the held MRW_CMD fields as the strobed lanes leave them
  always_ff @(posedge clk) begin
    if (in_reset) begin
      mrw_held_q <= RESET_MRW_CMD;
    end else if (accepted && paddr == ADDR_MRW_CMD) begin
      mrw_held_q <= mrw_merged;
    end
  end

  // Note a running list. An accepted list, INIT_CTRL or MRW_CMD write shows that none runs.
  always_ff @(posedge clk) begin
    if (in_reset) begin
      list_active_q <= 1'b0;
    end else if (accepted && paddr == ADDR_INIT_CTRL) begin
      list_active_q <= init_ones.start;
    end else if (mrw_act || list_write) begin
      list_active_q <= 1'b0;
    end
  end

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_mrw
    logic [1:0] credit_q;
    logic valid_q;
    logic done_q;
    logic start;
    logic [RANK_W-1:0] expected_rank;

    // Count the requests that the last accepted MRW_CMD owes this sub-channel
    always_ff @(posedge clk) begin
      if (in_reset) begin
        credit_q <= '0;
        valid_q  <= 1'b0;
        done_q   <= 1'b0;
      end else begin
        valid_q <= mrw_valid[s];
        done_q  <= mrw_done[s];
        if (mrw_act) begin
          credit_q <= mrw_merged.subch[s] ? 2'(mrw_merged.ranks[0]) + 2'(mrw_merged.ranks[1]) : 2'd0;
        end else if (mrw_valid[s] && mrw_done[s] && credit_q != '0 && !list_active_q) begin
          credit_q <= credit_q - 1'b1;
        end
      end
    end

    assign start = mrw_valid[s] && (!valid_q || done_q);
    // Rank 0 goes first, so a single request left is for the highest selected rank
    assign expected_rank = credit_q == 2'd2 || !mrw_held_q.ranks[1] ? RANK_W'(0) : RANK_W'(1);

    a_mrw_from_trigger :
    assert property (@(posedge clk) disable iff (in_reset) start |-> list_active_q || credit_q != '0)
    else $error("sub-channel %0d MRW request without a started list or an acting MRW_CMD write", s);

    a_mrw_held_fields :
    assert property (@(posedge clk) disable iff (in_reset)
        start && !list_active_q && credit_q != '0 |->
        mrw_addr[s] == mrw_held_q.addr && mrw_data[s] == mrw_held_q.data && mrw_rcd[s] == mrw_held_q.rcd
        && mrw_rank[s] == expected_rank)
    else $error("sub-channel %0d MRW request does not carry the held MRW_CMD fields", s);
  end

  // Software retirement
  retire_layout_t retire_held_q;
  retire_layout_t retire_merged;
  /* verilator lint_off UNUSEDSIGNAL */
  err_ctrl_layout_t err_ctrl_ones;
  /* verilator lint_on UNUSEDSIGNAL */
  logic retire_act;
  logic auto_retire_seen_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] retire_acted_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] erase_valid_q;

  assign retire_merged = (retire_held_q & ~lane_mask) | ones;
  assign retire_act = accepted && paddr == ADDR_RETIRE && (pstrb & LANES_RETIRE) != '0;
  assign err_ctrl_ones = ones;

  always_ff @(posedge clk) begin
    if (in_reset) begin
      retire_held_q <= RESET_RETIRE;
    end else if (accepted && paddr == ADDR_RETIRE) begin
      retire_held_q <= retire_merged;
    end
  end

  // Automatic retirement can act without a write, so stop checking rises once it was enabled
  always_ff @(posedge clk) begin
    if (in_reset) begin
      auto_retire_seen_q <= 1'b0;
    end else if (accepted && paddr == ADDR_ERR_CTRL && err_ctrl_ones.auto_retire) begin
      auto_retire_seen_q <= 1'b1;
    end
  end

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_retire_subch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      logic retire_here;
      logic retire_rose;

      assign retire_here = retire_act && retire_merged.subch == 1'(s) && retire_merged.rank == 1'(r);

      // Register the acting write and the retirement flag in the checker
      // Every term of the checks below is then a flop of the same edge. The coverage simulator
      // gave $past of the APB inputs and $rose of the flag from different cycles, so the exact
      // check fired there although the write had acted.
      always_ff @(posedge clk) begin
        if (in_reset) begin
          retire_acted_q[s][r] <= 1'b0;
          erase_valid_q[s][r]  <= 1'b0;
        end else begin
          retire_acted_q[s][r] <= retire_here;
          erase_valid_q[s][r]  <= erase_valid[s][r];
        end
      end

      assign retire_rose = erase_valid[s][r] && !erase_valid_q[s][r];

      a_retire_from_trigger :
      assert property (@(posedge clk) disable iff (in_reset)
          retire_rose |-> auto_retire_seen_q || retire_acted_q[s][r])
      else
        $error(
            "sub-channel %0d rank %0d retired outside the cycle after an acting RETIRE write", s, r
        );

      a_retire_follows_write :
      assert property (@(posedge clk) disable iff (in_reset)
          retire_acted_q[s][r] |-> erase_valid[s][r] && erase_device[s][r] == retire_held_q.device)
      else
        $error(
            "sub-channel %0d rank %0d did not retire the held RETIRE.DEVICE in the cycle after the write",
            s,
            r
        );

      a_retire_holds :
      assert property (@(posedge clk) disable iff (in_reset) erase_valid_q[s][r] |-> erase_valid[s][r])
      else $error("sub-channel %0d rank %0d retirement dropped outside reset", s, r);
    end
  end

  // Region checks
  logic [NUM_REGIONS-1:0][CHECK_W-1:0] check_window_q;
  logic [NUM_REGIONS-1:0] check_write;
  logic any_check;
  logic any_check_write;

  assign any_check = check_window_q != '0;
  assign any_check_write = check_write != '0;

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_region
    assign check_write[r] = accepted && paddr == ADDR_REGION0_CFG + 16'(r) * REGION_STRIDE
        && pstrb != '0;

    // Open a window for the verdict of each acting REGIONn_CFG write
    // Every later acting write of any region reopens a window that is still open,
    // because the check it adds can run ahead of this region's own.
    always_ff @(posedge clk) begin
      if (in_reset) begin
        check_window_q[r] <= '0;
      end else if (check_write[r] || (any_check_write && check_window_q[r] != '0)) begin
        check_window_q[r] <= CHECK_W'(CHECK_BOUND);
      end else if (check_window_q[r] != '0) begin
        check_window_q[r] <= check_window_q[r] - 1'b1;
      end
    end

    a_region_from_trigger :
    assert property (@(posedge clk) disable iff (in_reset) $changed(
        {map_cfg.region[r].enable, map_cfg.region[r].tiled, map_cfg.region[r].pitch}
    ) |-> check_window_q[r] != '0)
    else $error("region %0d setting changed without an acting REGIONn_CFG write", r);
  end

  a_verdict_from_trigger :
  assert property (@(posedge clk) disable iff (in_reset) cfg_refused |-> any_check)
  else $error("region setting refused without an acting REGIONn_CFG write");

  // Writes as the units see them
  for (genvar w = 0; w < NUM_CSR_WINDOWS; w++) begin : g_window
    a_window_write :
    assert property (@(posedge clk) disable iff (in_reset)
        csr_access[w] && csr_write[w] |->
        write_phase && csr_access_addr[w] == paddr && csr_strobe[w] == pstrb
        && csr_written_ones[w] == ones)
    else $error("window %0d write does not match the APB access phase", w);

    a_window_commit :
    assert property (@(posedge clk) disable iff (in_reset)
        csr_commit[w] && csr_write[w] |-> csr_access[w] && !pslverr)
    else $error("window %0d committed a write outside an accepted access", w);
  end

endmodule

bind mdc_top mdc_trigger_sva u_trigger_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .mrw_valid({mrw_if[1].valid, mrw_if[0].valid}),
    .mrw_done({mrw_if[1].done, mrw_if[0].done}),
    .mrw_rank({mrw_if[1].rank, mrw_if[0].rank}),
    .mrw_rcd({mrw_if[1].rcd, mrw_if[0].rcd}),
    .mrw_addr({mrw_if[1].addr, mrw_if[0].addr}),
    .mrw_data({mrw_if[1].data, mrw_if[0].data}),
    .erase_valid({err_if[1].erase_valid, err_if[0].erase_valid}),
    .erase_device({err_if[1].erase_device, err_if[0].erase_device}),
    .map_cfg(u_regs.map_cfg),
    .cfg_refused(u_regs.cfg_refused),
    .csr_access({csr_if[3].access, csr_if[2].access, csr_if[1].access, csr_if[0].access}),
    .csr_write({csr_if[3].write, csr_if[2].write, csr_if[1].write, csr_if[0].write}),
    .csr_commit({csr_if[3].commit, csr_if[2].commit, csr_if[1].commit, csr_if[0].commit}),
    .csr_access_addr({
      csr_if[3].access_addr, csr_if[2].access_addr, csr_if[1].access_addr, csr_if[0].access_addr
    }),
    .csr_strobe({csr_if[3].strobe, csr_if[2].strobe, csr_if[1].strobe, csr_if[0].strobe}),
    .csr_written_ones({
      csr_if[3].written_ones, csr_if[2].written_ones, csr_if[1].written_ones, csr_if[0].written_ones
    })
);
