// Port to address mapper

interface mdc_map_if;
  import mdc_pkg::*;

  localparam int TAG_W = 8;

  // Request into the mapper
  logic req_valid;
  logic req_ready;
  logic [LINE_ADDR_W-1:0] req_addr;
  logic [TAG_W-1:0] req_tag;

  // Mapped line out of the mapper
  logic rsp_valid;
  logic rsp_ready;
  logic [TAG_W-1:0] rsp_tag;
  dram_loc_t rsp_loc;
  logic rsp_tiled;
  logic [REGION_W-1:0] rsp_region;

  modport port(
      output req_valid,
      output req_addr,
      output req_tag,
      input req_ready,
      input rsp_valid,
      input rsp_tag,
      input rsp_loc,
      input rsp_tiled,
      input rsp_region,
      output rsp_ready
  );

  modport mapper(
      input req_valid,
      input req_addr,
      input req_tag,
      output req_ready,
      output rsp_valid,
      output rsp_tag,
      output rsp_loc,
      output rsp_tiled,
      output rsp_region,
      input rsp_ready
  );
endinterface
