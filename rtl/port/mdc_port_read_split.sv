// Port read burst splitter

module mdc_port_read_split
  import mdc_pkg::*;
#(
    parameter int AXI_ID_W = 8,
    parameter int AR_DEPTH = 4,
    localparam int PAGE_LINE_W = 6
) (
    input logic clk,
    input logic rst_n,

    // AXI read address
    input logic [AXI_ID_W-1:0] axi_arid,
    input logic [AXI_ADDR_W-1:0] axi_araddr,
    input logic [7:0] axi_arlen,
    input logic [2:0] axi_arsize,
    input logic [1:0] axi_arburst,
    input logic axi_arvalid,
    output logic axi_arready,

    // Capacity
    input logic two_ranks,
    input logic [4:0] row_bits,

    // Lines toward the mapper
    output logic line_valid,
    output logic [LINE_ADDR_W-1:0] line_addr,
    output logic line_last,
    input logic line_accept,

    // Bursts toward the read return
    output logic burst_push,
    output logic [AXI_ID_W-1:0] burst_id,
    output logic [LINE_OFFSET_W-1:0] burst_offset,
    output logic [2:0] burst_size,
    output logic [7:0] burst_len,
    output logic [1:0] burst_resp,
    input logic burst_room,

    // Status
    output logic accepted,
    output logic split_done,
    output logic busy
);

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } ar_entry_t;

  ar_entry_t incoming;
  ar_entry_t queued;
  ar_entry_t next_burst;
  logic queue_empty;
  logic queue_full;
  logic queue_push;
  logic queue_pop;

  logic [1:0] next_resp;
  logic [PAGE_LINE_W-1:0] next_last_line;
  logic next_valid;
  logic take;
  logic take_lines;
  logic [LINE_ADDR_W-1:0] next_line_addr;

  logic active_q;
  logic [LINE_ADDR_W-1:0] line_q;
  logic [PAGE_LINE_W-1:0] last_line_q;

  // Accept AR into the queue
  assign incoming = '{
          id: axi_arid,
          addr: axi_araddr,
          len: axi_arlen,
          size: axi_arsize,
          burst: axi_arburst
      };
  assign axi_arready = rst_n && !queue_full;
  assign accepted = axi_arvalid && axi_arready;

  // Bypass the empty queue
  // An AR that finds the queue empty and the splitter idle is split in the cycle it is accepted.
  assign next_burst = queue_empty ? incoming : queued;
  assign next_valid = !active_q && (queue_empty ? accepted : 1'b1);
  assign take = next_valid && burst_room;
  assign queue_pop = take && !queue_empty;
  assign queue_push = accepted && !(take && queue_empty);

  mdc_port_fifo #(
      .WIDTH($bits(ar_entry_t)),
      .DEPTH(AR_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(queue_push),
      .push_data(incoming),
      .pop(queue_pop),
      .pop_data(queued),
      .empty(queue_empty),
      .full(queue_full)
  );

  // Decode the next burst
  mdc_port_decode u_decode (
      .addr(next_burst.addr),
      .len(next_burst.len),
      .size(next_burst.size),
      .burst(next_burst.burst),
      .two_ranks(two_ranks),
      .row_bits(row_bits),
      .resp(next_resp),
      .last_line(next_last_line)
  );

  // Record the burst for the read return
  assign burst_push = take;
  assign burst_id = next_burst.id;
  assign burst_offset = next_burst.addr[LINE_OFFSET_W-1:0];
  assign burst_size = next_burst.size;
  assign burst_len = next_burst.len;
  assign burst_resp = next_resp;

  // Offer one line per cycle
  assign take_lines = take && (next_resp == RESP_OKAY);
  assign next_line_addr = next_burst.addr[AXI_ADDR_W-1:LINE_OFFSET_W];
  assign line_valid = active_q || take_lines;
  assign line_addr = active_q ? line_q : next_line_addr;
  always_comb begin
    if (active_q) begin
      line_last = (line_q[PAGE_LINE_W-1:0] == last_line_q);
    end else begin
      line_last = (next_line_addr[PAGE_LINE_W-1:0] == next_last_line);
    end
  end

  // Step through the lines of the burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      line_q <= '0;
      last_line_q <= '0;
    end else if (active_q) begin
      if (line_accept && line_last) begin
        active_q <= 1'b0;
      end
      if (line_accept) begin
        line_q[PAGE_LINE_W-1:0] <= line_q[PAGE_LINE_W-1:0] + 1'b1;
      end
    end else if (take_lines && !(line_accept && line_last)) begin
      active_q <= 1'b1;
      line_q <= next_line_addr;
      last_line_q <= next_last_line;
      if (line_accept) begin
        line_q[PAGE_LINE_W-1:0] <= next_line_addr[PAGE_LINE_W-1:0] + 1'b1;
      end
    end
  end

  // Report progress to the write side
  assign split_done = (take && !take_lines) || (line_valid && line_accept && line_last);
  assign busy = active_q || !queue_empty;

endmodule
