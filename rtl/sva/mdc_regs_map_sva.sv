// Region and fold register checker

module mdc_regs_map_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_REGIONS-1:0] region_enable,
    input logic [NUM_REGIONS-1:0] region_ready,
    input logic [NUM_REGIONS-1:0] region_accepted,
    input logic [NUM_REGIONS-1:0] region_cfg_err,
    input logic refused,
    // Only the region enables are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input map_cfg_t map_cfg
    /* verilator lint_on UNUSEDSIGNAL */
);

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_region
    a_enable_checked :
    assert property (@(posedge clk) disable iff (!rst_n)
        map_cfg.region[r].enable |-> region_enable[r] && region_ready[r] && region_accepted[r])
    else $error("region %0d enabled without an accepted check", r);

    a_verdict_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n)
        region_ready[r] |-> !(region_accepted[r] && region_cfg_err[r]))
    else $error("region %0d both accepted and refused", r);
  end

  a_refused_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) refused |-> region_cfg_err != '0)
  else $error("region refusal without a CFG_ERR status bit");

endmodule

bind mdc_regs_map_file mdc_regs_map_sva u_map_sva (
    .clk(clk),
    .rst_n(rst_n),
    .region_enable(region_enable),
    .region_ready(region_ready),
    .region_accepted(region_accepted),
    .region_cfg_err(region_cfg_err),
    .refused(refused),
    .map_cfg(map_cfg)
);
