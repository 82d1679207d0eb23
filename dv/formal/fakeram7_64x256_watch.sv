// Watched-word RAM model for proofs

module fakeram7_64x256 (
    output logic [255:0] rd_out,
    input  logic [  5:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  logic [5:0] watch_addr;
  logic [255:0] watch_word_q;
  logic [255:0] other_word_q;

  // Hold the watched address and rotate the word for other addresses
  always_ff @(posedge clk) begin
    watch_addr <= watch_addr;
    other_word_q <= {other_word_q[254:0], other_word_q[255] ^ other_word_q[200]};
  end

  // Write, or read into the output register
  always_ff @(posedge clk) begin
    if (ce_in && we_in && (addr_in == watch_addr)) begin
      watch_word_q <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= (addr_in == watch_addr) ? watch_word_q : other_word_q;
    end
  end

endmodule
