// Start from X and leave reset

`define AXI_PORT_IDLE(p) \
  p``_axi_awid = '0; \
  p``_axi_awaddr = '0; \
  p``_axi_awlen = '0; \
  p``_axi_awsize = '0; \
  p``_axi_awburst = '0; \
  p``_axi_awlock = 1'b0; \
  p``_axi_awcache = '0; \
  p``_axi_awprot = '0; \
  p``_axi_awqos = '0; \
  p``_axi_awvalid = 1'b0; \
  p``_axi_wdata = '0; \
  p``_axi_wstrb = '0; \
  p``_axi_wlast = 1'b0; \
  p``_axi_wvalid = 1'b0; \
  p``_axi_bready = 1'b1; \
  p``_axi_arid = '0; \
  p``_axi_araddr = '0; \
  p``_axi_arlen = '0; \
  p``_axi_arsize = '0; \
  p``_axi_arburst = '0; \
  p``_axi_arlock = 1'b0; \
  p``_axi_arcache = '0; \
  p``_axi_arprot = '0; \
  p``_axi_arqos = '0; \
  p``_axi_arvalid = 1'b0; \
  p``_axi_rready = 1'b1;

`define AXI_PORT_CONTROL(p) \
  check_control(`"p``_axi_awready`", p``_axi_awready); \
  check_control(`"p``_axi_wready`", p``_axi_wready); \
  check_control(`"p``_axi_bvalid`", p``_axi_bvalid); \
  check_control(`"p``_axi_arready`", p``_axi_arready); \
  check_control(`"p``_axi_rvalid`", p``_axi_rvalid);

`define AXI_PORT_PAYLOAD(p) \
  count_payload(`"p``_axi_bid`", p``_axi_bid); \
  count_payload(`"p``_axi_bresp`", p``_axi_bresp); \
  count_payload(`"p``_axi_rid`", p``_axi_rid); \
  count_payload(`"p``_axi_rdata`", p``_axi_rdata); \
  count_payload(`"p``_axi_rresp`", p``_axi_rresp); \
  count_payload(`"p``_axi_rlast`", p``_axi_rlast);

module tb_xreset;

  import mdc_pkg::*;

  localparam int AXI_ID_W = 8;
  localparam int PERIOD_PS = 1666;
  localparam int RESET_CYCLES = 8;
  localparam int CHECKED_RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;
  localparam int WIDEST = 1024;

  logic clk;
  logic rst_n;

  `include "tb_top_signals.svh"

  int cycle;
  bit enforce;
  int unknown_at_start;
  int payload_at_start;
  int unknown_controls;
  int first_unknown[string];
  int payload_unknown[string];
  int payload_bits;

  mdc_top dut (.*);

  // Clock
  initial begin
    clk = 1'b0;
    forever #(PERIOD_PS * 1ps / 2) clk = ~clk;
  end

  // Record the first cycle at which a control output holds X or Z
  function automatic void check_control(string name, logic [WIDEST-1:0] value);
    if (!$isunknown(value)) begin
      return;
    end
    if (!enforce) begin
      unknown_at_start++;
    end else begin
      unknown_controls++;
      if (!first_unknown.exists(name)) begin
        first_unknown[name] = cycle;
        $error("xreset: %s has %0d unknown bits at cycle %0d", name, $countbits(value, 'x, 'z),
               cycle);
      end
    end
  endfunction

  // Count unknown bits of data outputs, which only their valid qualifies
  function automatic void count_payload(string name, logic [WIDEST-1:0] value);
    int bits;
    bits = $countbits(value, 'x, 'z);
    if (!enforce) begin
      payload_at_start += bits;
      return;
    end
    if (!payload_unknown.exists(name) || bits > payload_unknown[name]) begin
      payload_unknown[name] = bits;
    end
  endfunction

  task automatic check_outputs();
    `AXI_PORT_CONTROL(s0)
    `AXI_PORT_CONTROL(s1)
    `AXI_PORT_CONTROL(s2)
    `AXI_PORT_CONTROL(s3)
    check_control("pready", pready);
    check_control("pslverr", pslverr);
    check_control("irq", irq);
    check_control("fw_irq", fw_irq);
    check_control("dfi_cmd_kind", dfi_cmd_kind);
    check_control("dfi_cmd_rank", dfi_cmd_rank);
    check_control("dfi_cmd_bg", dfi_cmd_bg);
    check_control("dfi_cmd_bank", dfi_cmd_bank);
    check_control("dfi_cmd_row", dfi_cmd_row);
    check_control("dfi_cmd_col", dfi_cmd_col);
    check_control("dfi_cmd_ap", dfi_cmd_ap);
    check_control("dfi_cmd_mr_rcd", dfi_cmd_mr_rcd);
    check_control("dfi_cmd_mr_addr", dfi_cmd_mr_addr);
    check_control("dfi_cmd_mr_data", dfi_cmd_mr_data);
    check_control("dfi_wrdata_en", dfi_wrdata_en);
    check_control("dfi_rddata_en", dfi_rddata_en);
    check_control("dfi_reset_n", dfi_reset_n);
    check_control("dfi_init_start", dfi_init_start);

    `AXI_PORT_PAYLOAD(s0)
    `AXI_PORT_PAYLOAD(s1)
    `AXI_PORT_PAYLOAD(s2)
    `AXI_PORT_PAYLOAD(s3)
    count_payload("prdata", prdata);
    count_payload("dfi_wrdata", dfi_wrdata);
  endtask

  initial begin
    // Park every input at a legal idle value
    rst_n = 1'b0;
    `AXI_PORT_IDLE(s0)
    `AXI_PORT_IDLE(s1)
    `AXI_PORT_IDLE(s2)
    `AXI_PORT_IDLE(s3)
    urgent = '0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    fw_default = '1;
    dfi_rddata_valid = '0;
    dfi_rddata = '0;
    dfi_init_complete = 1'b0;
    dfi_alert_n = '1;
    cycle = 0;
    enforce = 1'b0;
    unknown_at_start = 0;
    payload_at_start = 0;
    unknown_controls = 0;
    $display("xreset: every register starts unknown, reset held for %0d cycles", RESET_CYCLES);

    // Count the unknown outputs after the first edge, then hold reset and check its last cycles
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      enforce = cycle > RESET_CYCLES - CHECKED_RESET_CYCLES;
      if (cycle == 1 || enforce) begin
        check_outputs();
      end
      if (cycle == 1) begin
        $display(
            "xreset: after the first edge %0d control outputs and %0d data output bits are unknown",
            unknown_at_start, payload_at_start);
      end
    end

    // Release reset and stay idle
    rst_n = 1'b1;
    $display("xreset: reset released at cycle %0d", cycle);
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      check_outputs();
    end

    // Report
    payload_bits = 0;
    foreach (payload_unknown[name]) begin
      if (payload_unknown[name] > 0) begin
        $display("xreset: data output %s has up to %0d unknown bits", name, payload_unknown[name]);
        payload_bits += payload_unknown[name];
      end
    end
    if (payload_bits == 0) begin
      $display("xreset: no data output holds an unknown bit");
    end
    $display(
        "xreset: checked %0d cycles (the last %0d of reset and %0d after it), %0d unknown control samples in %0d outputs",
        CHECKED_RESET_CYCLES + IDLE_CYCLES, CHECKED_RESET_CYCLES, IDLE_CYCLES, unknown_controls,
        first_unknown.num());
    if (unknown_controls == 0) begin
      $display("xreset: PASS");
    end else begin
      $error("xreset: FAIL");
    end
    $finish;
  end

endmodule

`undef AXI_PORT_IDLE
`undef AXI_PORT_CONTROL
`undef AXI_PORT_PAYLOAD
