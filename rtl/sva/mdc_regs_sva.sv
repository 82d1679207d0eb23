// Register block checker

module mdc_regs_sva
  import mdc_pkg::*;
  import mdc_reg_pkg::*;
  import mdc_sva_pkg::REGION_CHECK_BOUND;
(
    input logic clk,
    input logic rst_n,
    input logic [15:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    input logic pready,
    input logic pslverr,
    input logic [31:0] prdata,
    input logic static_q,
    input logic mapped_q,
    input logic ctrl_enable,
    input logic div_busy,
    input logic dfi_init_complete,
    input logic [NUM_INTERRUPTS-1:0] int_status,
    input logic [NUM_INTERRUPTS-1:0] int_enable,
    input logic irq,
    input logic cfg_refused,
    input map_cfg_t map_cfg,
    input logic sched_enable
);

  localparam int PRODUCT_W = RECIP_W + PITCH_W;
  localparam logic [15:0] REGION_STRIDE = ADDR_REGION1_CFG - ADDR_REGION0_CFG;
  localparam int SINCE_W = $clog2(REGION_CHECK_BOUND + 2);

  logic [NUM_REGIONS-1:0] region_cfg_hit;
  logic check_write;
  logic [SINCE_W-1:0] since_write_q;
  logic [SINCE_W-1:0] since_write;

  // Decode an acting REGIONn_CFG write
  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_cfg_hit
    assign region_cfg_hit[r] = paddr == ADDR_REGION0_CFG + 16'(r) * REGION_STRIDE;
  end

  assign check_write = psel && penable && pready && pwrite && !pslverr && region_cfg_hit != '0
      && (pstrb & LANES_REGION0_CFG) != '0;

  // Count cycles since the last acting REGIONn_CFG write
  // The count starts saturated, so a busy check with no write since reset fails.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_write_q <= '1;
    end else if (check_write) begin
      since_write_q <= SINCE_W'(1);
    end else if (since_write_q != '1) begin
      since_write_q <= since_write_q + 1'b1;
    end
  end

  assign since_write = check_write ? '0 : since_write_q;

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready)
  else $error("pready high in reset");

  // The block takes the write controls and data in the setup phase, so the requester must hold
  // them through the access phase, as APB4 requires
  a_setup_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && $past(psel && !penable) |-> $stable({paddr, pwrite, pwdata, pstrb, pprot}))
  else $error("APB address, write, data, strobes or protection changed after the setup phase");

  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && $past(rst_n) |-> pready)
  else $error("access phase with pready low");

  a_error_in_access_only :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else $error("pslverr outside an access phase");

  a_unmapped_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready && !mapped_q |-> pslverr && prdata == '0)
  else $error("unmapped access not refused");

  a_static_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready && pwrite && static_q && ctrl_enable |-> pslverr)
  else $error("static write accepted while enabled");

  a_map_stable_while_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_enable && $past(
      ctrl_enable
  ) |-> $stable(
      map_cfg
  ))
  else $error("mapping changed while enabled");

  a_no_check_while_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_enable |-> !div_busy)
  else $error("region check running while enabled");

  a_check_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      div_busy |-> since_write <= SINCE_W'(REGION_CHECK_BOUND))
  else $error("region checks busy %0d cycles after the last REGIONn_CFG write", since_write);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == ((int_status & int_enable) != '0))
  else $error("irq does not match the enabled status bits");

  a_cfg_err_set :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_refused |=> int_status[INT_CFG_ERR])
  else $error("refused region setting did not set INT_STATUS.CFG_ERR");

  a_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_enable == $past(ctrl_enable && dfi_init_complete))
  else $error("scheduling enable does not match CTRL.ENABLE and init complete");

  // Note when writes to static registers were already refused
  logic locked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked <= 1'b0;
    end else begin
      locked <= ctrl_enable;
    end
  end

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_region
    logic enable;
    logic tiled;
    logic [PITCH_W-1:0] pitch;
    logic [RECIP_W-1:0] recip;
    logic [PRODUCT_W-1:0] reach;
    logic [PRODUCT_W-1:0] short_reach;
    logic [LINE_ADDR_W:0] end_sum;

    assign enable = map_cfg.region[r].enable;
    assign tiled = map_cfg.region[r].tiled;
    assign pitch = map_cfg.region[r].pitch;
    assign recip = map_cfg.region[r].recip;
    assign reach = PRODUCT_W'(recip) * PRODUCT_W'(pitch);
    assign short_reach = PRODUCT_W'(recip - 1'b1) * PRODUCT_W'(pitch);
    assign end_sum = (LINE_ADDR_W + 1)'(map_cfg.region[r].base)
        + (LINE_ADDR_W + 1)'(map_cfg.region[r].size);

    // The reciprocal is the smallest value whose product with the pitch reaches 2^37.
    a_reciprocal :
    assert property (@(posedge clk) disable iff (!rst_n)
        enable && tiled |->
        reach >= (PRODUCT_W'(1) << RECIP_SHIFT) && short_reach < (PRODUCT_W'(1) << RECIP_SHIFT))
    else $error("region %0d reciprocal %0h wrong for pitch %0d", r, recip, pitch);

    // Check the registered region end once the static registers are locked
    a_region_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        enable && locked |-> map_cfg.region_end[r] == end_sum)
    else $error("region %0d end does not match its base and size", r);
  end

endmodule

bind mdc_regs mdc_regs_sva u_regs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pprot(pprot),
    .pready(pready),
    .pslverr(pslverr),
    .prdata(prdata),
    .static_q(static_q),
    .mapped_q(mapped_q),
    .ctrl_enable(ctrl_enable),
    .div_busy(div_busy),
    .dfi_init_complete(dfi_init_complete),
    .int_status(int_status),
    .int_enable(int_enable),
    .irq(irq),
    .cfg_refused(cfg_refused),
    .map_cfg(map_cfg),
    .sched_enable(sched_cfg.enable)
);
