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
    input logic axi_ar_nonsecure,
    input logic axi_arvalid,
    output logic axi_arready,

    // Capacity
    input logic two_ranks,
    input logic [4:0] row_bits,

    // Firewall verdict of the AR accepted in the previous cycle
    input logic fw_refuse,
    output fw_refusal_t refused,

    // Lines toward the mapper
    output logic line_valid,
    output logic line_queued,
    output logic [LINE_ADDR_W-1:0] line_addr,
    output logic line_first,
    output logic line_last,
    input logic line_accept,

    // Outcome of a first line, one cycle after it was sent
    output logic verdict_push,
    output logic verdict_last,
    output logic verdict_drop,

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

  localparam logic [2:0] MAX_SIZE = 3'd5;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic nonsecure;
  } ar_entry_t;

  ar_entry_t incoming;
  ar_entry_t queued;
  ar_entry_t next_burst;
  logic queue_empty;
  logic queue_full;
  logic queue_push;
  logic queue_pop;

  logic next_valid;
  logic take;
  logic next_short;
  logic [LINE_ADDR_W-1:0] next_line_addr;

  // Firewall verdicts of queued bursts
  logic queued_q;
  logic verdict_head;
  // The AR queue bounds the verdicts, and every pop has a verdict, so only the checker reads these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic verdict_empty;
  logic verdict_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Burst under decode
  logic check_q;
  ar_entry_t check_burst_q;
  logic check_short_q;
  logic check_sent_q;
  logic check_from_queue_q;
  logic [1:0] decode_resp;
  logic check_refuse;
  logic check_refused;
  logic [1:0] check_resp;
  logic [PAGE_LINE_W-1:0] check_last_line;
  logic check_okay;
  logic check_single;
  logic [LINE_ADDR_W-1:0] check_line_addr;

  logic active_q;
  logic [LINE_ADDR_W-1:0] line_q;
  logic [PAGE_LINE_W-1:0] last_line_q;

  // Accept AR into the queue
  assign incoming = '{
          id: axi_arid,
          addr: axi_araddr,
          len: axi_arlen,
          size: axi_arsize,
          burst: axi_arburst,
          nonsecure: axi_ar_nonsecure
      };
  assign axi_arready = rst_n && !queue_full;
  assign accepted = axi_arvalid && axi_arready;

  // Bypass the empty queue
  // An AR that finds the queue empty and the splitter idle sends its first line to the mapper in the
  // cycle it is accepted. The burst is decoded in the next cycle, so no decode result gates the
  // mapper request. A first line of an error burst is dropped at the mapper's output.
  assign next_burst = queue_empty ? incoming : queued;
  assign next_valid = !active_q && (!check_q || (check_short_q && check_sent_q)) &&
      (queue_empty ? accepted : 1'b1);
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

  // Spot bursts that end at their first line
  // One beat never leaves its line, and an unsupported kind is an error, so neither sends a second
  // line. The next burst may then start while this one is decoded.
  assign next_short = (next_burst.len == '0) || (next_burst.burst != BURST_INCR) ||
      (next_burst.size > MAX_SIZE);

  // Hold the taken burst for its decode
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q <= 1'b0;
      check_burst_q <= '0;
      check_short_q <= 1'b0;
      check_sent_q <= 1'b0;
      check_from_queue_q <= 1'b0;
    end else begin
      check_q <= take;
      if (take) begin
        check_burst_q <= next_burst;
        check_short_q <= next_short;
        check_sent_q <= line_accept;
        check_from_queue_q <= !queue_empty;
      end
    end
  end

  // Keep the verdict of each queued AR until its decode
  // The firewall checks every AR in the cycle after its handshake. A burst that went straight to
  // the decode meets its verdict there, and a queued one finds it in this FIFO.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q <= 1'b0;
    end else begin
      queued_q <= queue_push;
    end
  end

  mdc_port_fifo #(
      .WIDTH(1),
      .DEPTH(2 * AR_DEPTH)
  ) u_verdict (
      .clk(clk),
      .rst_n(rst_n),
      .push(queued_q),
      .push_data(fw_refuse),
      .pop(check_q && check_from_queue_q),
      .pop_data(verdict_head),
      .empty(verdict_empty),
      .full(verdict_full)
  );

  // Decode the burst a cycle after it was taken
  mdc_port_decode u_decode (
      .addr(check_burst_q.addr),
      .len(check_burst_q.len),
      .size(check_burst_q.size),
      .burst(check_burst_q.burst),
      .two_ranks(two_ranks),
      .row_bits(row_bits),
      .resp(decode_resp),
      .last_line(check_last_line)
  );

  // Answer DECERR for a refusal unless the burst is illegal
  assign check_refuse = check_from_queue_q ? verdict_head : fw_refuse;
  assign check_refused = check_refuse && (decode_resp != RESP_SLVERR);
  assign check_resp = check_refused ? RESP_DECERR : decode_resp;

  assign refused = '{
          valid: check_q && check_refused,
          write: 1'b0,
          nonsecure: check_burst_q.nonsecure,
          id: 8'(check_burst_q.id),
          addr: check_burst_q.addr
      };

  assign check_okay = (check_resp == RESP_OKAY);
  assign check_line_addr = check_burst_q.addr[AXI_ADDR_W-1:LINE_OFFSET_W];
  assign check_single = (check_line_addr[PAGE_LINE_W-1:0] == check_last_line);

  // Record the burst for the read return
  assign burst_push = check_q;
  assign burst_id = check_burst_q.id;
  assign burst_offset = check_burst_q.addr[LINE_OFFSET_W-1:0];
  assign burst_size = check_burst_q.size;
  assign burst_len = check_burst_q.len;
  assign burst_resp = check_resp;

  // Report the first line's outcome
  assign verdict_push = check_q && check_sent_q;
  assign verdict_last = check_single;
  assign verdict_drop = !check_okay;

  // Offer one line per cycle
  assign next_line_addr = next_burst.addr[AXI_ADDR_W-1:LINE_OFFSET_W];
  assign line_valid = active_q || take;
  assign line_queued = active_q || (take && !queue_empty);
  assign line_addr = active_q ? line_q : next_line_addr;
  assign line_first = !active_q;
  assign line_last = active_q && (line_q[PAGE_LINE_W-1:0] == last_line_q);

  // Step through the remaining lines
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
    end else if (check_q) begin
      active_q <= check_okay && !(check_sent_q && check_single);
      line_q <= check_line_addr;
      last_line_q <= check_last_line;
      if (check_sent_q) begin
        line_q[PAGE_LINE_W-1:0] <= check_line_addr[PAGE_LINE_W-1:0] + 1'b1;
      end
    end
  end

  // Report progress to the write side
  // Reporting a cycle late only holds back younger writes for that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_done <= 1'b0;
    end else begin
      split_done <= (check_q && (!check_okay || (check_sent_q && check_single))) ||
          (active_q && line_accept && line_last);
    end
  end

  assign busy = active_q || check_q || split_done || !queue_empty;

endmodule
