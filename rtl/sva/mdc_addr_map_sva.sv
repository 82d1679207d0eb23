// Address mapper checker

module mdc_addr_map_sva
  import mdc_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_ready,
    input logic [TAG_W-1:0] req_tag,
    input logic rsp_valid,
    input logic rsp_ready,
    input logic [TAG_W-1:0] rsp_tag,
    input dram_loc_t rsp_loc,
    input logic rsp_tiled,
    input logic [REGION_W-1:0] rsp_region
);

  localparam int COUNT_W = $clog2(MAP_LATENCY + 2);

  logic [MAP_LATENCY:0][TAG_W-1:0] tags_q;
  logic [COUNT_W-1:0] count_q;
  logic accept;
  logic deliver;
  logic [TAG_W+$bits(dram_loc_t)+1+REGION_W-1:0] response;

  assign accept   = req_valid && req_ready;
  assign deliver  = rsp_valid && rsp_ready;
  assign response = {rsp_tag, rsp_loc, rsp_tiled, rsp_region};

  // Track accepted tags in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tags_q  <= '0;
      count_q <= '0;
    end else begin
      logic [MAP_LATENCY:0][TAG_W-1:0] tags;
      logic [COUNT_W-1:0] count;
      tags  = tags_q;
      count = count_q;
      if (deliver) begin
        tags  = tags >> TAG_W;
        count = count - 1'b1;
      end
      if (accept) begin
        tags[count] = req_tag;
        count = count + 1'b1;
      end
      tags_q  <= tags;
      count_q <= count;
    end
  end

  a_ready_unless_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready == !(rsp_valid && !rsp_ready))
  else $error("req_ready does not follow the output stall");

  a_response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      response
  ))
  else $error("response changed while held");

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) deliver |-> count_q != '0 && rsp_tag == tags_q[0])
  else $error("response tag %0h out of order", rsp_tag);

  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(MAP_LATENCY))
  else $error("more than MAP_LATENCY lines in the mapper");

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept ##1 req_ready [* MAP_LATENCY - 1] |=> rsp_valid && rsp_tag == $past(
      req_tag, MAP_LATENCY
  ))
  else $error("line did not leave after MAP_LATENCY cycles");

  a_known_output :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      rsp_valid
  ) && (rsp_valid -> !$isunknown(
      response
  )))
  else $error("unknown value on the mapper output");

endmodule

bind mdc_addr_map mdc_addr_map_sva #(
    .TAG_W(map.TAG_W)
) u_addr_map_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(map.req_valid),
    .req_ready(map.req_ready),
    .req_tag(map.req_tag),
    .rsp_valid(map.rsp_valid),
    .rsp_ready(map.rsp_ready),
    .rsp_tag(map.rsp_tag),
    .rsp_loc(map.rsp_loc),
    .rsp_tiled(map.rsp_tiled),
    .rsp_region(map.rsp_region)
);
