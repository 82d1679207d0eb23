// Port write proof top

module mdc_port_write_formal
  import mdc_pkg::*;
#(
    parameter int AXI_ID_W = 1,
    parameter int WR_BURSTS = 2,
    parameter int WBUF_DEPTH = 2,
    parameter int MAX_LEN = 3,
    parameter bit CHECK_ORDER = 1'b1,
    localparam int WBUF_IDX_W = $clog2(WBUF_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic [AXI_ID_W-1:0] watch_id,
    input logic choose,
    input logic [AXI_ID_W-1:0] axi_awid,
    input logic [AXI_ADDR_W-1:0] axi_awaddr,
    input logic [7:0] axi_awlen,
    input logic [2:0] axi_awsize,
    input logic [1:0] axi_awburst,
    input logic axi_awvalid,
    input logic [AXI_DATA_W-1:0] axi_wdata,
    input logic [AXI_STRB_W-1:0] axi_wstrb,
    input logic axi_wvalid,
    input logic axi_bready,
    input logic two_ranks,
    input logic [4:0] row_bits,
    input logic read_accepted,
    input logic read_split_done,
    input logic line_accept,
    input logic [NUM_SUBCH-1:0] free_valid,
    input logic [NUM_SUBCH-1:0][WBUF_IDX_W-1:0] free_index,
    input logic [NUM_SUBCH-1:0][WBUF_IDX_W-1:0] read_index
);

  logic axi_awready;
  logic axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic line_valid;
  logic [LINE_ADDR_W-1:0] line_addr;
  logic [WBUF_IDX_W-1:0] line_index;
  logic [WBUF_DEPTH-1:0] line_full;
  logic [NUM_SUBCH-1:0][LINE_W-1:0] read_data;
  logic [NUM_SUBCH-1:0][LINE_MASK_W-1:0] read_mask;
  logic busy;
  fw_refusal_t refused;

  mdc_port_write #(
      .AXI_ID_W  (AXI_ID_W),
      .WR_BURSTS (WR_BURSTS),
      .WBUF_DEPTH(WBUF_DEPTH)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_aw_nonsecure(1'b0),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .two_ranks(two_ranks),
      .row_bits(row_bits),
      .fw_refuse(1'b0),
      .refused(refused),
      .read_accepted(read_accepted),
      .read_split_done(read_split_done),
      .line_valid(line_valid),
      .line_addr(line_addr),
      .line_index(line_index),
      .line_accept(line_accept),
      .line_full(line_full),
      .free_valid(free_valid),
      .free_index(free_index),
      .read_index(read_index),
      .read_data(read_data),
      .read_mask(read_mask),
      .busy(busy)
  );

  mdc_port_write_props #(
      .CHECK_ORDER(CHECK_ORDER),
      .AXI_ID_W(AXI_ID_W),
      .WR_BURSTS(WR_BURSTS),
      .WBUF_DEPTH(WBUF_DEPTH)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .watch_id(watch_id),
      .choose(choose),
      .awid(axi_awid),
      .awaddr(axi_awaddr),
      .awlen(axi_awlen),
      .awsize(axi_awsize),
      .awburst(axi_awburst),
      .awvalid(axi_awvalid),
      .awready(axi_awready),
      .wvalid(axi_wvalid),
      .wready(axi_wready),
      .bid(axi_bid),
      .bresp(axi_bresp),
      .bvalid(axi_bvalid),
      .bready(axi_bready),
      .two_ranks(two_ranks),
      .row_bits(row_bits),
      .read_accepted(read_accepted),
      .read_split_done(read_split_done),
      .line_valid(line_valid),
      .line_index(line_index),
      .line_accept(line_accept),
      .free_valid(free_valid),
      .free_index(free_index),
      .watch_free()
  );

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Hold the geometry and the watched ID, and keep bursts short
  always_ff @(posedge clk) begin
    if (started_q) begin
      assume (two_ranks == $past(two_ranks));
      assume (row_bits == $past(row_bits));
      assume (watch_id == $past(watch_id));
    end
  end

  // Use the top address bit alone above the page, so that a burst can still be
  // outside the capacity
  always_comb begin
    assume (axi_awlen <= 8'(MAX_LEN));
    assume (axi_awaddr[AXI_ADDR_W-2:12] == '0);
  end
`endif

endmodule
