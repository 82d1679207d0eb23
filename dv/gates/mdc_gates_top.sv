// Netlist wrapper for the top-level tests

// The flat netlist holds about a million nets at its top. A wrapper with the same
// ports keeps them out of the testbench's name lookups, which would otherwise
// list every one of them.

`define GATES_AXI_PORT(p) \
    input logic [AXI_ID_W-1:0] p``_axi_awid, \
    input logic [AXI_ADDR_W-1:0] p``_axi_awaddr, \
    input logic [7:0] p``_axi_awlen, \
    input logic [2:0] p``_axi_awsize, \
    input logic [1:0] p``_axi_awburst, \
    input logic p``_axi_awlock, \
    input logic [3:0] p``_axi_awcache, \
    input logic [2:0] p``_axi_awprot, \
    input logic [3:0] p``_axi_awqos, \
    input logic p``_axi_awvalid, \
    output logic p``_axi_awready, \
    input logic [AXI_DATA_W-1:0] p``_axi_wdata, \
    input logic [AXI_STRB_W-1:0] p``_axi_wstrb, \
    input logic p``_axi_wlast, \
    input logic p``_axi_wvalid, \
    output logic p``_axi_wready, \
    output logic [AXI_ID_W-1:0] p``_axi_bid, \
    output logic [1:0] p``_axi_bresp, \
    output logic p``_axi_bvalid, \
    input logic p``_axi_bready, \
    input logic [AXI_ID_W-1:0] p``_axi_arid, \
    input logic [AXI_ADDR_W-1:0] p``_axi_araddr, \
    input logic [7:0] p``_axi_arlen, \
    input logic [2:0] p``_axi_arsize, \
    input logic [1:0] p``_axi_arburst, \
    input logic p``_axi_arlock, \
    input logic [3:0] p``_axi_arcache, \
    input logic [2:0] p``_axi_arprot, \
    input logic [3:0] p``_axi_arqos, \
    input logic p``_axi_arvalid, \
    output logic p``_axi_arready, \
    output logic [AXI_ID_W-1:0] p``_axi_rid, \
    output logic [AXI_DATA_W-1:0] p``_axi_rdata, \
    output logic [1:0] p``_axi_rresp, \
    output logic p``_axi_rlast, \
    output logic p``_axi_rvalid, \
    input logic p``_axi_rready,

module mdc_gates_top
  import mdc_pkg::*;
#(
    parameter int AXI_ID_W = 8
) (
    input logic clk,
    input logic rst_n,

    `GATES_AXI_PORT(s0)
    `GATES_AXI_PORT(s1)
    `GATES_AXI_PORT(s2)
    `GATES_AXI_PORT(s3)

    input logic [NUM_PORTS-1:0] urgent,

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
    output logic irq,
    output logic fw_irq,
    input logic [NUM_PORTS-1:0][FW_ACCESS_W-1:0] fw_default,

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
    input logic [NUM_PHASES-1:0] dfi_alert_n
);

  mdc_top u_netlist (.*);

endmodule

`undef GATES_AXI_PORT
