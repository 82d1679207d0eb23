// One-port RAM wrapper

module mdc_ram_1p #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 512
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_WIDTH = 256;
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096);

  if (USE_MACRO) begin : g_macro
    // Only the 64-deep macro exists, so wider arrays sit side by side
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [PADDED_W-1:0] wdata_padded;
    logic [PADDED_W-1:0] rdata_padded;

    if (DEPTH != MACRO_DEPTH) begin : g_bad_depth
      $error("mdc_ram_1p: no macro of depth %0d", DEPTH);
    end

    assign wdata_padded = PADDED_W'(wdata);

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (rdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end

    assign rdata = rdata_padded[WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Write or read one word
    always_ff @(posedge clk) begin
      if (ce && we) begin
        mem_q[addr] <= wdata;
      end
      if (ce && !we) begin
        rdata_q <= mem_q[addr];
      end
    end

    assign rdata = rdata_q;
  end

endmodule
