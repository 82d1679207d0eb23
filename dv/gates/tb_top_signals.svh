// Top-level port signals of a testbench

`define AXI_PORT_SIGNALS(p) \
  logic [AXI_ID_W-1:0] p``_axi_awid; \
  logic [AXI_ADDR_W-1:0] p``_axi_awaddr; \
  logic [7:0] p``_axi_awlen; \
  logic [2:0] p``_axi_awsize; \
  logic [1:0] p``_axi_awburst; \
  logic p``_axi_awlock; \
  logic [3:0] p``_axi_awcache; \
  logic [2:0] p``_axi_awprot; \
  logic [3:0] p``_axi_awqos; \
  logic p``_axi_awvalid; \
  logic p``_axi_awready; \
  logic [AXI_DATA_W-1:0] p``_axi_wdata; \
  logic [AXI_STRB_W-1:0] p``_axi_wstrb; \
  logic p``_axi_wlast; \
  logic p``_axi_wvalid; \
  logic p``_axi_wready; \
  logic [AXI_ID_W-1:0] p``_axi_bid; \
  logic [1:0] p``_axi_bresp; \
  logic p``_axi_bvalid; \
  logic p``_axi_bready; \
  logic [AXI_ID_W-1:0] p``_axi_arid; \
  logic [AXI_ADDR_W-1:0] p``_axi_araddr; \
  logic [7:0] p``_axi_arlen; \
  logic [2:0] p``_axi_arsize; \
  logic [1:0] p``_axi_arburst; \
  logic p``_axi_arlock; \
  logic [3:0] p``_axi_arcache; \
  logic [2:0] p``_axi_arprot; \
  logic [3:0] p``_axi_arqos; \
  logic p``_axi_arvalid; \
  logic p``_axi_arready; \
  logic [AXI_ID_W-1:0] p``_axi_rid; \
  logic [AXI_DATA_W-1:0] p``_axi_rdata; \
  logic [1:0] p``_axi_rresp; \
  logic p``_axi_rlast; \
  logic p``_axi_rvalid; \
  logic p``_axi_rready;

  `AXI_PORT_SIGNALS(s0)
  `AXI_PORT_SIGNALS(s1)
  `AXI_PORT_SIGNALS(s2)
  `AXI_PORT_SIGNALS(s3)

  logic [NUM_PORTS-1:0] urgent;
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic fw_irq;
  logic [NUM_PORTS-1:0][FW_ACCESS_W-1:0] fw_default;

  logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][3:0] dfi_cmd_kind;
  logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][RANK_W-1:0] dfi_cmd_rank;
  logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][BG_W-1:0] dfi_cmd_bg;
  logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][BANK_W-1:0] dfi_cmd_bank;
  logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][ROW_W-1:0] dfi_cmd_row;
  logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][DFI_COL_W-1:0] dfi_cmd_col;
  logic [NUM_SUBCH-1:0][NUM_PHASES-1:0] dfi_cmd_ap;
  logic [NUM_SUBCH-1:0][NUM_PHASES-1:0] dfi_cmd_mr_rcd;
  logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][7:0] dfi_cmd_mr_addr;
  logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][7:0] dfi_cmd_mr_data;
  logic [NUM_SUBCH-1:0][NUM_PHASES-1:0] dfi_wrdata_en;
  logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][PHASE_DATA_W-1:0] dfi_wrdata;
  logic [NUM_SUBCH-1:0][NUM_PHASES-1:0] dfi_rddata_en;
  logic [NUM_SUBCH-1:0][NUM_PHASES-1:0] dfi_rddata_valid;
  logic [NUM_SUBCH-1:0][NUM_PHASES-1:0][PHASE_DATA_W-1:0] dfi_rddata;
  logic dfi_reset_n;
  logic dfi_init_start;
  logic dfi_init_complete;
  logic [NUM_PHASES-1:0] dfi_alert_n;

`undef AXI_PORT_SIGNALS
