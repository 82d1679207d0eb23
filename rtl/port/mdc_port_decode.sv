// Burst response decode

module mdc_port_decode
  import mdc_pkg::*;
#(
    localparam int PAGE_OFFSET_W = 12,
    localparam int PAGE_LINE_W   = PAGE_OFFSET_W - LINE_OFFSET_W
) (
    input logic [AXI_ADDR_W-1:0] addr,
    input logic [7:0] len,
    input logic [2:0] size,
    input logic [1:0] burst,
    input logic two_ranks,
    input logic [4:0] row_bits,
    output logic [1:0] resp,
    output logic [PAGE_LINE_W-1:0] last_line
);

  localparam int SPAN_W = PAGE_OFFSET_W + 2;
  localparam int CAP_BASE_LOG2 = LINE_OFFSET_W + SUBCH_SEL_W + BG_W + COL_W + BANK_W;
  localparam int CAP_LOG2_W = 7;
  localparam logic [2:0] MAX_SIZE = 3'd5;

  logic [SPAN_W-1:0] size_mask;
  logic [SPAN_W-1:0] start;
  logic [SPAN_W-1:0] span;
  // Only the line and page bits of the last byte are used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SPAN_W-1:0] last_byte;
  /* verilator lint_on UNUSEDSIGNAL */
  logic crosses_page;
  logic [CAP_LOG2_W-1:0] cap_log2;
  logic [AXI_ADDR_W-1:0] above_cap;
  logic outside;

  // Find the last byte of the burst
  assign size_mask = (SPAN_W'(1) << size) - 1'b1;
  assign start = SPAN_W'(addr[PAGE_OFFSET_W-1:0]) & ~size_mask;
  assign span = SPAN_W'({1'b0, len} + 9'd1) << size;
  assign last_byte = start + span - 1'b1;
  assign crosses_page = |last_byte[SPAN_W-1:PAGE_OFFSET_W];
  assign last_line = last_byte[PAGE_OFFSET_W-1:LINE_OFFSET_W];

  // Compare against the capacity
  assign cap_log2 = CAP_LOG2_W'(CAP_BASE_LOG2) + CAP_LOG2_W'(two_ranks) + CAP_LOG2_W'(row_bits);
  always_comb begin
    for (int bit_index = 0; bit_index < AXI_ADDR_W; bit_index++) begin
      above_cap[bit_index] = (CAP_LOG2_W'(bit_index) >= cap_log2);
    end
  end
  assign outside = |(addr & above_cap);

  // Pick the response
  // A burst that crosses 4 KB is illegal AXI and is refused like an unsupported kind.
  always_comb begin
    if (burst != BURST_INCR || size > MAX_SIZE || crosses_page) begin
      resp = RESP_SLVERR;
    end else if (outside) begin
      resp = RESP_DECERR;
    end else begin
      resp = RESP_OKAY;
    end
  end

endmodule
