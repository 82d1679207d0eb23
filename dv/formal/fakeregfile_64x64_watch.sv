// Watched-word register file model for proofs

module fakeregfile_64x64 (
    output logic [63:0] rdata_out,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [ 5:0] watch_addr;
  logic [63:0] watch_word_q;
  logic [63:0] other_word_q;

  // Hold the watched address and rotate the word for other addresses
  always_ff @(posedge rclk) begin
    watch_addr   <= watch_addr;
    other_word_q <= {other_word_q[62:0], other_word_q[63] ^ other_word_q[50]};
  end

  // Write the watched word under the mask
  always_ff @(posedge wclk) begin
    if (wen_in && (waddr_in == watch_addr)) begin
      watch_word_q <= (watch_word_q & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Refuse a read of the word being written
  always_comb begin
    assert (!(ren_in && wen_in && raddr_in == waddr_in));
  end

  // Read into the output register
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (raddr_in == watch_addr) ? watch_word_q : other_word_q;
    end
  end

endmodule
