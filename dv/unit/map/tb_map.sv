// Address mapper unit harness

module tb_map
  import mdc_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic [ NUM_REGIONS-1:0]                    region_enable,
    input  logic [ NUM_REGIONS-1:0]                    region_tiled,
    input  logic [ NUM_REGIONS-1:0][  LINE_ADDR_W-1:0] region_base,
    input  logic [ NUM_REGIONS-1:0][REGION_SIZE_W-1:0] region_size,
    input  logic [ NUM_REGIONS-1:0][   TILE_LOG_W-1:0] region_tile_w_log2,
    input  logic [ NUM_REGIONS-1:0][   TILE_LOG_W-1:0] region_tile_h_log2,
    input  logic [ NUM_REGIONS-1:0][      PITCH_W-1:0] region_pitch,
    input  logic [ NUM_REGIONS-1:0][      RECIP_W-1:0] region_recip,
    input  logic [NUM_FOLD_OUT-1:0][   FOLD_SRC_W-1:0] fold_mask,
    input  logic                                       two_ranks,
    input  logic [             4:0]                    row_bits,
    input  logic                                       req_valid,
    output logic                                       req_ready,
    input  logic [ LINE_ADDR_W-1:0]                    req_addr,
    input  logic [             7:0]                    req_tag,
    output logic                                       rsp_valid,
    input  logic                                       rsp_ready,
    output logic [             7:0]                    rsp_tag,
    output logic [ SUBCH_SEL_W-1:0]                    rsp_subch,
    output logic [      RANK_W-1:0]                    rsp_rank,
    output logic [        BG_W-1:0]                    rsp_bg,
    output logic [      BANK_W-1:0]                    rsp_bank,
    output logic [       ROW_W-1:0]                    rsp_row,
    output logic [       COL_W-1:0]                    rsp_col,
    output logic                                       rsp_tiled,
    output logic [    REGION_W-1:0]                    rsp_region
);

  map_cfg_t cfg;

  mdc_map_if map_bus ();

  // Pack the configuration
  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      cfg.region[r].enable = region_enable[r];
      cfg.region[r].tiled = region_tiled[r];
      cfg.region[r].base = region_base[r];
      cfg.region[r].size = region_size[r];
      cfg.region[r].tile_w_log2 = region_tile_w_log2[r];
      cfg.region[r].tile_h_log2 = region_tile_h_log2[r];
      cfg.region[r].pitch = region_pitch[r];
      cfg.region[r].recip = region_recip[r];
      cfg.region_end[r] = (LINE_ADDR_W + 1)'(region_base[r]) + (LINE_ADDR_W + 1)'(region_size[r]);
    end
    cfg.fold_mask = fold_mask;
    cfg.two_ranks = two_ranks;
    cfg.row_bits  = row_bits;
  end

  // Connect the request side
  assign map_bus.req_valid = req_valid;
  assign map_bus.req_addr = req_addr;
  assign map_bus.req_tag = req_tag;
  assign req_ready = map_bus.req_ready;

  // Connect the response side
  assign rsp_valid = map_bus.rsp_valid;
  assign map_bus.rsp_ready = rsp_ready;
  assign rsp_tag = map_bus.rsp_tag;
  assign rsp_subch = map_bus.rsp_loc.subch;
  assign rsp_rank = map_bus.rsp_loc.rank;
  assign rsp_bg = map_bus.rsp_loc.bg;
  assign rsp_bank = map_bus.rsp_loc.bank;
  assign rsp_row = map_bus.rsp_loc.row;
  assign rsp_col = map_bus.rsp_loc.col;
  assign rsp_tiled = map_bus.rsp_tiled;
  assign rsp_region = map_bus.rsp_region;

  mdc_addr_map mapper (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .map  (map_bus.mapper)
  );

endmodule
