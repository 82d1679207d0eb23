// One-read one-write RAM wrapper

module mdc_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     write_en,
    input  logic [$clog2(DEPTH)-1:0] write_addr,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read_en,
    input  logic [$clog2(DEPTH)-1:0] read_addr,
    output logic [        WIDTH-1:0] read_data
);

  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_WIDTH = 64;
  localparam bit USE_MACRO = (DEPTH * WIDTH > 1024);

  if (USE_MACRO) begin : g_macro
    // Only the 64-deep macro is used, so wider arrays sit side by side
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [PADDED_W-1:0] write_data_padded;
    logic [PADDED_W-1:0] read_data_padded;

    if (DEPTH != MACRO_DEPTH) begin : g_bad_depth
      $error("mdc_ram_1r1w: no macro of depth %0d", DEPTH);
    end

    assign write_data_padded = PADDED_W'(write_data);

    // Users must never read a word in the cycle it is written, because the
    // macro leaves that read undefined. The model returns the old word.
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (read_en),
          .raddr_in (read_addr),
          .rdata_out(read_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (clk),
          .wen_in   (write_en),
          .waddr_in (write_addr),
          .wdata_in (write_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ('1)
      );
    end

    assign read_data = read_data_padded[WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    // Write one word and read another
    always_ff @(posedge clk) begin
      if (write_en) begin
        mem_q[write_addr] <= write_data;
      end
      if (read_en) begin
        read_data_q <= mem_q[read_addr];
      end
    end

    assign read_data = read_data_q;
  end

endmodule
