// AXI port checks

module mdc_axi_port_sva
  import mdc_pkg::*;
#(
    parameter int AXI_ID_W = 8
) (
    input logic clk,
    input logic rst_n,

    // AXI handshakes
    input logic axi_awvalid,
    input logic axi_awready,
    input logic axi_wvalid,
    input logic axi_wready,
    input logic axi_wlast,
    input logic axi_arvalid,
    input logic axi_arready,
    input logic [AXI_ID_W-1:0] axi_bid,
    input logic [1:0] axi_bresp,
    input logic axi_bvalid,
    input logic axi_bready,
    input logic [AXI_ID_W-1:0] axi_rid,
    input logic [AXI_DATA_W-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,
    input logic axi_rvalid,
    input logic axi_rready,
    input logic replay_failed,

    // Mapper and admission
    input logic map_req_valid,
    input logic map_req_ready,
    input logic map_rsp_valid,
    input logic map_rsp_ready,
    input logic [7:0] map_rsp_tag,
    input logic [7:0] response_tag,
    input logic side_full,
    input logic side_empty,
    input logic stage_room,
    input logic admit0_valid,
    input logic admit0_grant,
    input logic admit1_valid,
    input logic admit1_grant,

    // Queues
    input logic ar_queue_push,
    input logic ar_queue_full,
    input logic write_map_push,
    input logic write_map_full,
    input logic write_fill_last,
    input logic burst_push,
    input logic burst_full,
    input logic order_push,
    input logic order_full,

    // Reorder buffer
    input logic [NUM_SUBCH-1:0] rdret_mine,
    input logic [NUM_SUBCH-1:0] skid_valid,
    input logic line_done,
    input logic cur_last,
    input logic order_empty,
    input logic started,
    input logic head_error,
    input logic cur_valid,
    input logic waiting_in_skid
);

  localparam int OUTSTANDING_W = 10;

  logic [OUTSTANDING_W-1:0] reads_open_q;
  logic [OUTSTANDING_W-1:0] writes_open_q;

  // Count open bursts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
    end else begin
      reads_open_q <= reads_open_q + OUTSTANDING_W'(axi_arvalid && axi_arready) -
          OUTSTANDING_W'(axi_rvalid && axi_rready && axi_rlast);
      writes_open_q <= writes_open_q + OUTSTANDING_W'(axi_awvalid && axi_awready) -
          OUTSTANDING_W'(axi_bvalid && axi_bready);
    end
  end

  // Hold R and B until taken
  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_rvalid && !axi_rready |=> axi_rvalid && $stable(
      {axi_rid, axi_rdata, axi_rresp, axi_rlast}
  ));

  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_bvalid && !axi_bready |=> axi_bvalid && $stable(
      {axi_bid, axi_bresp}
  ));

  // Answer only open bursts
  r_open :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rvalid |-> reads_open_q != '0);

  b_open :
  assert property (@(posedge clk) disable iff (!rst_n) axi_bvalid |-> writes_open_q != '0);

  // Check WLAST against the burst length
  w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wvalid && axi_wready |-> axi_wlast == write_fill_last);

  // Stay quiet in reset
  // The mapper handshake and the offers come from reset registers, so they are quiet from the
  // second cycle of reset on.
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !axi_awready && !axi_wready && !axi_arready);

  reset_quiet_inside :
  assert property (@(posedge clk)
      !rst_n ##1 !rst_n |-> !map_req_valid && !map_rsp_ready && !admit0_valid && !admit1_valid);

  // Keep the mapper in step
  map_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_rsp_valid |-> !side_empty && map_rsp_tag == response_tag);

  map_room :
  assert property (@(posedge clk) disable iff (!rst_n) map_req_valid && map_req_ready |-> !side_full);

  map_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) map_rsp_valid && map_rsp_ready |-> stage_room);

  // Grant only offered lines
  admit0_offered :
  assert property (@(posedge clk) disable iff (!rst_n) admit0_grant |-> admit0_valid);

  admit1_offered :
  assert property (@(posedge clk) disable iff (!rst_n) admit1_grant |-> admit1_valid);

  // Never overflow a queue
  ar_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) ar_queue_push |-> !ar_queue_full);

  write_map_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_map_push |-> !write_map_full);

  burst_room :
  assert property (@(posedge clk) disable iff (!rst_n) burst_push |-> !burst_full);

  order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> !order_full);

  // Land every returned line
  for (genvar bank = 0; bank < NUM_SUBCH; bank++) begin : g_bank
    rdret_lands :
    assert property (@(posedge clk) disable iff (!rst_n) rdret_mine[bank] |-> !skid_valid[bank]);
  end

  // Never let a started burst wait for a slot
  started_has_line :
  assert property (@(posedge clk) disable iff (!rst_n) line_done && !cur_last |-> !order_empty);

  started_has_current :
  assert property (@(posedge clk) disable iff (!rst_n) started && !head_error |-> cur_valid);

  // Answer SLVERR with zero data on every beat presented once the replay has failed
  a_failed_read_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_failed && axi_rvalid && !($past(axi_rvalid) && !$past(axi_rready))
      |-> axi_rresp == RESP_SLVERR && axi_rdata == '0);

  a_failed_write_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_failed && axi_bvalid && !($past(axi_bvalid) && !$past(axi_bready))
      |-> axi_bresp == RESP_SLVERR);

  // Keep waiting lines out of the skid register
  waiting_not_in_skid :
  assert property (@(posedge clk) disable iff (!rst_n) !waiting_in_skid);

endmodule

bind mdc_axi_port mdc_axi_port_sva #(
    .AXI_ID_W(AXI_ID_W)
) u_mdc_axi_port_sva (
    .clk(clk),
    .rst_n(rst_n),
    .axi_awvalid(axi_awvalid),
    .axi_awready(axi_awready),
    .axi_wvalid(axi_wvalid),
    .axi_wready(axi_wready),
    .axi_wlast(axi_wlast),
    .axi_arvalid(axi_arvalid),
    .axi_arready(axi_arready),
    .axi_bid(axi_bid),
    .axi_bresp(axi_bresp),
    .axi_bvalid(axi_bvalid),
    .axi_bready(axi_bready),
    .axi_rid(axi_rid),
    .axi_rdata(axi_rdata),
    .axi_rresp(axi_rresp),
    .axi_rlast(axi_rlast),
    .axi_rvalid(axi_rvalid),
    .axi_rready(axi_rready),
    .replay_failed(replay_failed),
    .map_req_valid(map.req_valid),
    .map_req_ready(map.req_ready),
    .map_rsp_valid(map.rsp_valid),
    .map_rsp_ready(map.rsp_ready),
    .map_rsp_tag(map.rsp_tag),
    .response_tag(response_tag_q),
    .side_full(side_full),
    .side_empty(side_empty),
    .stage_room(stage_room),
    .admit0_valid(admit0.valid),
    .admit0_grant(admit0.grant),
    .admit1_valid(admit1.valid),
    .admit1_grant(admit1.grant),
    .ar_queue_push(u_read_split.queue_push),
    .ar_queue_full(u_read_split.queue_full),
    .write_map_push(u_write.fill && u_write.line_end),
    .write_map_full(u_write.map_full),
    .write_fill_last(u_write.beat_last),
    .burst_push(burst_push),
    .burst_full(u_rob.burst_full),
    .order_push(u_rob.alloc_valid),
    .order_full(u_rob.order_full),
    .rdret_mine(u_rob.mine),
    .skid_valid(u_rob.skid_valid_q),
    .line_done(u_rob.line_done),
    .cur_last(u_rob.cur_last_q),
    .order_empty(u_rob.order_empty),
    .started(u_rob.started_q),
    .head_error(u_rob.head_error),
    .cur_valid(u_rob.cur_valid_q),
    .waiting_in_skid(u_rob.cur_valid_q && !u_rob.cur_avail &&
        u_rob.skid_valid_q[u_rob.cur_bank_q] &&
        u_rob.skid_slot_q[u_rob.cur_bank_q] == u_rob.cur_slot_q)
);
