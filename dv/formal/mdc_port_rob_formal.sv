// Port reorder buffer proof top

module mdc_port_rob_formal
  import mdc_pkg::*;
#(
    parameter int AXI_ID_W = 1,
    parameter int RD_BURSTS = 4,
    parameter int MAX_LEN = 3,
    parameter int EXPECT_ROB_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [AXI_ID_W-1:0] watch_id,
    input logic choose,
    input logic alloc_valid,
    input logic [SUBCH_SEL_W-1:0] alloc_bank,
    input logic alloc_last,
    input logic burst_push,
    input logic [AXI_ID_W-1:0] burst_id,
    input logic [LINE_OFFSET_W-1:0] burst_offset,
    input logic [2:0] burst_size,
    input logic [7:0] burst_len,
    input logic [1:0] burst_resp,
    input logic [NUM_SUBCH-1:0] rdret_valid,
    input logic [NUM_SUBCH-1:0][PORT_W-1:0] rdret_port,
    input logic [NUM_SUBCH-1:0][ROB_IDX_W-1:0] rdret_slot,
    input logic [NUM_SUBCH-1:0][LINE_W-1:0] rdret_data,
    input logic [NUM_SUBCH-1:0] rdret_error,
    input logic axi_rready
);

  logic [ROB_IDX_W-1:0] alloc_slot;
  logic [NUM_SUBCH-1:0] bank_room;
  logic burst_room;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic busy;

  // Refuse a package that was not cut down
  if (ROB_DEPTH != EXPECT_ROB_DEPTH) begin : g_size
    $error("reorder buffer depth is %0d, expected %0d", ROB_DEPTH, EXPECT_ROB_DEPTH);
  end

  mdc_port_rob #(
      .AXI_ID_W  (AXI_ID_W),
      .PORT_INDEX(0),
      .RD_BURSTS (RD_BURSTS)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_bank(alloc_bank),
      .alloc_last(alloc_last),
      .alloc_slot(alloc_slot),
      .bank_room(bank_room),
      .burst_push(burst_push),
      .burst_id(burst_id),
      .burst_offset(burst_offset),
      .burst_size(burst_size),
      .burst_len(burst_len),
      .burst_resp(burst_resp),
      .burst_room(burst_room),
      .rdret_valid(rdret_valid),
      .rdret_port(rdret_port),
      .rdret_slot(rdret_slot),
      .rdret_data(rdret_data),
      .rdret_error(rdret_error),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .busy(busy)
  );

  mdc_port_rob_props #(
      .AXI_ID_W  (AXI_ID_W),
      .PORT_INDEX(0),
      .RD_BURSTS (RD_BURSTS)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .watch_id(watch_id),
      .choose(choose),
      .alloc_valid(alloc_valid),
      .alloc_bank(alloc_bank),
      .alloc_slot(alloc_slot),
      .bank_room(bank_room),
      .burst_push(burst_push),
      .burst_id(burst_id),
      .burst_len(burst_len),
      .burst_resp(burst_resp),
      .burst_room(burst_room),
      .rdret_valid(rdret_valid),
      .rdret_port(rdret_port),
      .rdret_slot(rdret_slot),
      .rid(axi_rid),
      .rresp(axi_rresp),
      .rlast(axi_rlast),
      .rvalid(axi_rvalid),
      .rready(axi_rready),
      .watch_free()
  );

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Hold the watched ID and keep bursts short and legal
  always_ff @(posedge clk) begin
    if (started_q) begin
      assume (watch_id == $past(watch_id));
    end
  end

  always_comb begin
    assume (burst_len <= 8'(MAX_LEN));
    assume (burst_size <= 3'd5);
  end
`endif

endmodule
