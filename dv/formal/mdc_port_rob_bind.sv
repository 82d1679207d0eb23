// Port reorder buffer checks in the simulator

module mdc_port_rob_check
  import mdc_pkg::*;
#(
    parameter int AXI_ID_W   = 8,
    parameter int PORT_INDEX = 0,
    parameter int RD_BURSTS  = 32
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_valid,
    input logic [SUBCH_SEL_W-1:0] alloc_bank,
    input logic [ROB_IDX_W-1:0] alloc_slot,
    input logic [NUM_SUBCH-1:0] bank_room,
    input logic burst_push,
    input logic [AXI_ID_W-1:0] burst_id,
    input logic [7:0] burst_len,
    input logic [1:0] burst_resp,
    input logic burst_room,
    input logic [NUM_SUBCH-1:0] rdret_valid,
    input logic [NUM_SUBCH-1:0][PORT_W-1:0] rdret_port,
    input logic [NUM_SUBCH-1:0][ROB_IDX_W-1:0] rdret_slot,
    input logic [AXI_ID_W-1:0] rid,
    input logic [1:0] rresp,
    input logic rlast,
    input logic rvalid,
    input logic rready
);

  logic [7:0] lfsr_q;
  logic [AXI_ID_W-1:0] watch_id_q;
  logic [AXI_ID_W-1:0] watch_id;
  logic watch_free;

  // Pick the watched ID and burst with an LFSR
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_q <= 8'h3c ^ 8'(PORT_INDEX);
    end else if (burst_push) begin
      lfsr_q <= {lfsr_q[6:0], lfsr_q[7] ^ lfsr_q[5] ^ lfsr_q[4] ^ lfsr_q[3]};
    end
  end

  assign watch_id = (burst_push && lfsr_q[1] && watch_free) ? burst_id : watch_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_id_q <= '0;
    end else begin
      watch_id_q <= watch_id;
    end
  end

  mdc_port_rob_props #(
      .AXI_ID_W  (AXI_ID_W),
      .PORT_INDEX(PORT_INDEX),
      .RD_BURSTS (RD_BURSTS)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .watch_id(watch_id),
      .choose(lfsr_q[0]),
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
      .rid(rid),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready),
      .watch_free(watch_free)
  );

endmodule

bind mdc_port_rob mdc_port_rob_check #(
    .AXI_ID_W  (AXI_ID_W),
    .PORT_INDEX(PORT_INDEX),
    .RD_BURSTS (RD_BURSTS)
) u_rob_check (
    .clk(clk),
    .rst_n(rst_n),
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
    .rready(axi_rready)
);
