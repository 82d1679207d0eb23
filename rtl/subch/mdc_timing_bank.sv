// Timing counters of one bank

module mdc_timing_bank
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic freeze,
    input logic act_row_load,
    input logic [TCYC_W-1:0] act_row_value,
    input logic act_col_load,
    input logic [TCYC_W-1:0] act_col_value,
    input logic pre_row_load,
    input logic [TCYC_W-1:0] pre_row_value,
    input logic pre_col_load,
    input logic [TCYC_W-1:0] pre_col_value,
    input logic col_load,
    input logic [TCYC_W-1:0] col_value,
    output logic act_ready_next,
    output logic pre_ready_next,
    output logic col_ready_next
);

  logic act_row_ready;
  logic act_col_ready;
  logic pre_row_ready;
  logic pre_col_ready;

  // Activate after activate, precharge and refresh
  mdc_timing_counter u_act_row (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .load(act_row_load),
      .load_value(act_row_value),
      .ready_next(act_row_ready)
  );

  // Activate after auto-precharge
  mdc_timing_counter u_act_col (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .load(act_col_load),
      .load_value(act_col_value),
      .ready_next(act_col_ready)
  );

  // Precharge after activate
  mdc_timing_counter u_pre_row (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .load(pre_row_load),
      .load_value(pre_row_value),
      .ready_next(pre_row_ready)
  );

  // Precharge after read or write
  mdc_timing_counter u_pre_col (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .load(pre_col_load),
      .load_value(pre_col_value),
      .ready_next(pre_col_ready)
  );

  // Column command after activate
  mdc_timing_counter u_col (
      .clk(clk),
      .rst_n(rst_n),
      .freeze(freeze),
      .load(col_load),
      .load_value(col_value),
      .ready_next(col_ready_next)
  );

  assign act_ready_next = act_row_ready && act_col_ready;
  assign pre_ready_next = pre_row_ready && pre_col_ready;

endmodule
