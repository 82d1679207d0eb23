// Two-port RAM checks

module mdc_ram_1r1w_sva #(
    parameter int DEPTH = 64
) (
    input logic                     clk,
    input logic                     write_en,
    input logic [$clog2(DEPTH)-1:0] write_addr,
    input logic                     read_en,
    input logic [$clog2(DEPTH)-1:0] read_addr
);

  // Never read and write one word in one cycle
  // The register-file macro leaves the read data of that case undefined, and
  // the flop array behind small instances would return the old word, so no
  // user may depend on either. Unknown enables before the first reset pass.
  a_no_read_of_written_word :
  assert property (@(posedge clk)
      !(write_en === 1'b1 && read_en === 1'b1 && write_addr == read_addr))
  else $error("read and write of word %0d in one cycle", read_addr);

endmodule

bind mdc_ram_1r1w mdc_ram_1r1w_sva #(
    .DEPTH(DEPTH)
) u_ram_1r1w_sva (
    .clk       (clk),
    .write_en  (write_en),
    .write_addr(write_addr),
    .read_en   (read_en),
    .read_addr (read_addr)
);
