// Commands issued by a sub-channel scheduler in one cycle

interface mdc_issue_if;
  import mdc_pkg::*;

  logic col_valid;
  dfi_cmd_t col_cmd;
  col_tag_t col_tag;
  logic row_valid;
  dfi_cmd_t row_cmd;

  modport src(
      output col_valid,
      output col_cmd,
      output col_tag,
      output row_valid,
      output row_cmd
  );

  modport dst(
      input col_valid,
      input col_cmd,
      input col_tag,
      input row_valid,
      input row_cmd
  );
endinterface
