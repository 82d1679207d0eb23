// Data path events reported to the transaction queue

interface mdc_dpath_if;
  import mdc_pkg::*;

  // Decoder verdict of one line, in column command order of reads
  logic dec_valid;
  col_tag_t dec_tag;
  line_action_e dec_action;

  // Write burst read out of the write data buffer
  logic wr_out_valid;
  logic [QIDX_W-1:0] wr_out_qidx;

  modport src(
      output dec_valid,
      output dec_tag,
      output dec_action,
      output wr_out_valid,
      output wr_out_qidx
  );

  modport dst(
      input dec_valid,
      input dec_tag,
      input dec_action,
      input wr_out_valid,
      input wr_out_qidx
  );
endinterface
