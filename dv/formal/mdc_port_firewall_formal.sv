// Port firewall proof top

module mdc_port_firewall_formal
  import mdc_pkg::*;
#(
    parameter int AXI_ID_W = 1,
    parameter int AR_DEPTH = 2,
    parameter int WR_BURSTS = 2,
    parameter int WBUF_DEPTH = 2,
    parameter bit SETTLED_ONLY = 1'b0,
    localparam int WBUF_IDX_W = $clog2(WBUF_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Setting
    input fw_port_cfg_t shadow,
    input logic commit,
    input logic [FW_ACCESS_W-1:0] reset_access,

    // AXI address and write data
    input logic [AXI_ID_W-1:0] axi_arid,
    input logic [AXI_ADDR_W-1:0] axi_araddr,
    input logic [7:0] axi_arlen,
    input logic [2:0] axi_arsize,
    input logic [1:0] axi_arburst,
    input logic axi_ar_nonsecure,
    input logic axi_arvalid,
    input logic [AXI_ID_W-1:0] axi_awid,
    input logic [AXI_ADDR_W-1:0] axi_awaddr,
    input logic [7:0] axi_awlen,
    input logic [2:0] axi_awsize,
    input logic [1:0] axi_awburst,
    input logic axi_aw_nonsecure,
    input logic axi_awvalid,
    input logic [AXI_DATA_W-1:0] axi_wdata,
    input logic [AXI_STRB_W-1:0] axi_wstrb,
    input logic axi_wvalid,
    input logic axi_bready,

    // Capacity, mapper and responses
    input logic two_ranks,
    input logic [4:0] row_bits,
    input logic burst_room,
    input logic read_line_accept,
    input logic write_line_accept,
    input logic read_done,
    input logic write_done
);

  logic axi_arready;
  logic axi_awready;
  logic axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;

  logic ar_fire;
  logic aw_fire;
  logic [FW_PAGE_W-1:0] ar_page;
  logic [FW_PAGE_W-1:0] aw_page;
  logic read_check;
  logic read_refuse;
  logic write_check;
  logic write_refuse;
  fw_refusal_t read_refused;
  fw_refusal_t write_refused;
  fw_refusal_t [1:0] refusal;
  logic settled;
  logic quiet;

  logic read_line_valid;
  logic read_line_queued;
  logic [LINE_ADDR_W-1:0] read_line_addr;
  logic read_line_first;
  logic read_line_last;
  logic verdict_push;
  logic verdict_last;
  logic verdict_drop;
  logic burst_push;
  logic [AXI_ID_W-1:0] burst_id;
  logic [LINE_OFFSET_W-1:0] burst_offset;
  logic [2:0] burst_size;
  logic [7:0] burst_len;
  logic [1:0] burst_resp;
  logic read_accepted;
  logic read_split_done;
  logic read_busy;

  logic write_line_valid;
  logic [LINE_ADDR_W-1:0] write_line_addr;
  logic [WBUF_IDX_W-1:0] write_line_index;
  logic [WBUF_DEPTH-1:0] line_full;
  logic [NUM_SUBCH-1:0][LINE_W-1:0] read_data;
  logic [NUM_SUBCH-1:0][LINE_MASK_W-1:0] read_mask;
  logic write_busy;

  // Take the handshakes and pages once for the firewall and the properties
  assign ar_fire = axi_arvalid && axi_arready;
  assign aw_fire = axi_awvalid && axi_awready;
  assign ar_page = axi_araddr[AXI_ADDR_W-1:FW_PAGE_LSB];
  assign aw_page = axi_awaddr[AXI_ADDR_W-1:FW_PAGE_LSB];

  mdc_port_firewall u_firewall (
      .clk(clk),
      .rst_n(rst_n),
      .shadow(shadow),
      .commit(commit),
      .reset_access(reset_access),
      .read_accept(ar_fire),
      .read_page(ar_page),
      .read_nonsecure(axi_ar_nonsecure),
      .write_accept(aw_fire),
      .write_page(aw_page),
      .write_nonsecure(axi_aw_nonsecure),
      .read_check(read_check),
      .read_refuse(read_refuse),
      .write_check(write_check),
      .write_refuse(write_refuse),
      .read_refused(read_refused),
      .write_refused(write_refused),
      .read_done(read_done),
      .write_done(write_done),
      .refusal(refusal),
      .settled(settled),
      .quiet(quiet)
  );

  mdc_port_read_split #(
      .AXI_ID_W(AXI_ID_W),
      .AR_DEPTH(AR_DEPTH)
  ) u_read_split (
      .clk(clk),
      .rst_n(rst_n),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_ar_nonsecure(axi_ar_nonsecure),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .two_ranks(two_ranks),
      .row_bits(row_bits),
      .fw_refuse(read_refuse),
      .refused(read_refused),
      .line_valid(read_line_valid),
      .line_queued(read_line_queued),
      .line_addr(read_line_addr),
      .line_first(read_line_first),
      .line_last(read_line_last),
      .line_accept(read_line_accept && read_line_valid),
      .verdict_push(verdict_push),
      .verdict_last(verdict_last),
      .verdict_drop(verdict_drop),
      .burst_push(burst_push),
      .burst_id(burst_id),
      .burst_offset(burst_offset),
      .burst_size(burst_size),
      .burst_len(burst_len),
      .burst_resp(burst_resp),
      .burst_room(burst_room),
      .accepted(read_accepted),
      .split_done(read_split_done),
      .busy(read_busy)
  );

  // Staging lines are never freed here, so the write side stalls once both are full.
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
      .axi_aw_nonsecure(axi_aw_nonsecure),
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
      .fw_refuse(write_refuse),
      .refused(write_refused),
      .read_accepted(read_accepted),
      .read_split_done(read_split_done),
      .line_valid(write_line_valid),
      .line_addr(write_line_addr),
      .line_index(write_line_index),
      .line_accept(write_line_accept && write_line_valid),
      .line_full(line_full),
      .free_valid('0),
      .free_index('0),
      .read_index('0),
      .read_data(read_data),
      .read_mask(read_mask),
      .busy(write_busy)
  );

  mdc_port_firewall_props #(
      .SETTLED_ONLY(SETTLED_ONLY)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .shadow(shadow),
      .commit(commit),
      .reset_access(reset_access),
      .settled(commit ? quiet : settled),
      .reads_open(u_firewall.reads_open_q),
      .writes_open(u_firewall.writes_open_q),
      .reads_old(u_firewall.reads_old_q),
      .writes_old(u_firewall.writes_old_q),
      .ar_fire(ar_fire),
      .ar_page(ar_page),
      .ar_nonsecure(axi_ar_nonsecure),
      .aw_fire(aw_fire),
      .aw_page(aw_page),
      .aw_nonsecure(axi_aw_nonsecure),
      .r_last_fire(read_done),
      .b_fire(write_done),
      .take(u_read_split.take),
      .check(u_read_split.check_q),
      .decode_resp(u_read_split.decode_resp),
      .check_resp(burst_resp),
      .line_accept(read_line_accept && read_line_valid),
      .line_first(read_line_first),
      .verdict_push(verdict_push),
      .verdict_drop(verdict_drop),
      .aw_pending(u_write.aw_pending_q),
      .write_decode_resp(u_write.decode_resp),
      .write_resp(u_write.incoming_resp),
      .fill(u_write.fill),
      .w_last_fire(u_write.w_fire && u_write.beat_last)
  );

endmodule
