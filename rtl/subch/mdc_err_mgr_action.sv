// Action for one decoded line

module mdc_err_mgr_action
  import mdc_pkg::*;
(
    input tag_kind_e kind,
    input logic retry,
    input dec_status_e status,
    input logic erased,
    output line_action_e action,
    output dec_status_e verdict,
    output logic return_line,
    output logic return_error,
    output logic merge_valid,
    output logic merge_poison,
    output logic write_back,
    output logic report
);

  logic final_error;

  // Treat a correction at the retired device as clean
  assign verdict = (erased && status == DEC_CORR) ? DEC_CLEAN : status;
  assign final_error = status == DEC_ABORTED;

  always_comb begin
    action = ACTION_FREE;
    return_line = 1'b0;
    return_error = 1'b0;
    merge_valid = 1'b0;
    merge_poison = 1'b0;
    report = !final_error;

    // Complete a failed replay read without a re-read
    // Its beats carry no error flag from here, because a line aborted by a failed
    // replay reaches its port only after the port has switched every later beat to
    // SLVERR with zero data.
    if (final_error) begin
      return_line = kind == TAG_READ;
    end else if (verdict == DEC_UNCORR && !retry) begin
      action = ACTION_RETRY;
    end else begin
      case (kind)
        TAG_READ: begin
          return_line = 1'b1;
          return_error = verdict == DEC_UNCORR;
          action = verdict == DEC_CORR ? ACTION_WRITE_BACK : ACTION_FREE;
        end
        TAG_SCRUB: begin
          action = verdict == DEC_CORR ? ACTION_WRITE_BACK : ACTION_FREE;
        end
        TAG_RMW_READ: begin
          action = ACTION_MERGE;
          merge_valid = 1'b1;
          merge_poison = verdict == DEC_UNCORR;
        end
        default: begin
          action = ACTION_FREE;
        end
      endcase
    end
  end

  assign write_back = action == ACTION_WRITE_BACK;

endmodule
