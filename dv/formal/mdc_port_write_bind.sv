// Port write checks in the simulator

module mdc_port_write_check
  import mdc_pkg::*;
#(
    parameter  int AXI_ID_W   = 8,
    parameter  int WR_BURSTS  = 8,
    parameter  int WBUF_DEPTH = 8,
    localparam int WBUF_IDX_W = $clog2(WBUF_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic [AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic awvalid,
    input logic awready,
    input logic wvalid,
    input logic wready,
    input logic [AXI_ID_W-1:0] bid,
    input logic [1:0] bresp,
    input logic bvalid,
    input logic bready,
    input logic two_ranks,
    input logic [4:0] row_bits,
    input logic read_accepted,
    input logic read_split_done,
    input logic line_valid,
    input logic [WBUF_IDX_W-1:0] line_index,
    input logic line_accept,
    input logic [NUM_SUBCH-1:0] free_valid,
    input logic [NUM_SUBCH-1:0][WBUF_IDX_W-1:0] free_index
);

  logic [7:0] lfsr_q;
  logic [AXI_ID_W-1:0] watch_id_q;
  logic [AXI_ID_W-1:0] watch_id;
  logic watch_free;

  // Pick the watched ID and burst with an LFSR
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_q <= 8'h71;
    end else if (awvalid && awready) begin
      lfsr_q <= {lfsr_q[6:0], lfsr_q[7] ^ lfsr_q[5] ^ lfsr_q[4] ^ lfsr_q[3]};
    end
  end

  assign watch_id = (awvalid && awready && lfsr_q[1] && watch_free) ? awid : watch_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_id_q <= '0;
    end else begin
      watch_id_q <= watch_id;
    end
  end

  mdc_port_write_props #(
      .AXI_ID_W  (AXI_ID_W),
      .WR_BURSTS (WR_BURSTS),
      .WBUF_DEPTH(WBUF_DEPTH)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .watch_id(watch_id),
      .choose(lfsr_q[0]),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .two_ranks(two_ranks),
      .row_bits(row_bits),
      .read_accepted(read_accepted),
      .read_split_done(read_split_done),
      .line_valid(line_valid),
      .line_index(line_index),
      .line_accept(line_accept),
      .free_valid(free_valid),
      .free_index(free_index),
      .watch_free(watch_free)
  );

endmodule

bind mdc_port_write mdc_port_write_check #(
    .AXI_ID_W  (AXI_ID_W),
    .WR_BURSTS (WR_BURSTS),
    .WBUF_DEPTH(WBUF_DEPTH)
) u_write_check (
    .clk(clk),
    .rst_n(rst_n),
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
    .free_index(free_index)
);
