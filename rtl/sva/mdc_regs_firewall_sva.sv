// Firewall register checks

module mdc_regs_firewall_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB access phase
    input logic access,
    input logic pwrite,
    input logic nonsecure,
    input logic secure_q,
    input logic locked_q,
    input logic pslverr,

    // Firewall registers
    input logic commit_write,
    input logic commit,
    input logic global_lock,
    input logic [NUM_PORTS*FW_WINDOWS-1:0] window_lock,
    input fw_port_cfg_t [NUM_PORTS-1:0] shadow,
    input logic clear_counts,
    input logic [NUM_PORTS-1:0][15:0] count,
    input logic record_valid,
    input logic record_overflow,
    input logic int_status,
    input logic int_enable,
    input logic irq
);

  // Refuse non-secure and locked writes
  a_nonsecure_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && secure_q && nonsecure |-> pslverr)
  else $error("non-secure write to a secure register accepted");

  a_locked_refused :
  assert property (@(posedge clk) disable iff (!rst_n) access && pwrite && locked_q |-> pslverr)
  else $error("write to a locked register accepted");

  // Send one commit pulse a cycle after the write
  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) commit == $past(commit_write))
  else $error("firewall commit does not follow its write by one cycle");

  // Keep locks until reset and locked windows unchanged
  a_global_lock_kept :
  assert property (@(posedge clk) disable iff (!rst_n) global_lock |=> global_lock)
  else $error("global firewall lock dropped");

  a_window_lock_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(window_lock) & ~window_lock) == '0)
  else $error("firewall window lock dropped");

  for (genvar index = 0; index < NUM_PORTS * FW_WINDOWS; index++) begin : g_window
    a_locked_window_stable :
    assert property (@(posedge clk) disable iff (!rst_n) window_lock[index] |=> $stable(
        shadow[index/FW_WINDOWS].window[index%FW_WINDOWS]
    ))
    else $error("locked firewall window %0d changed", index);
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_default_stable :
    assert property (@(posedge clk) disable iff (!rst_n) global_lock |=> $stable(
        shadow[port].default_access
    ))
    else $error("default access of port %0d changed under the global lock", port);

    a_count_grows :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_counts |=> count[port] >= $past(
        count[port]
    ))
    else $error("refusal count of port %0d fell without a clear", port);
  end

  // Drive the secure interrupt from status and enable
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == (int_status && int_enable))
  else $error("fw_irq differs from its status and enable");

  a_overflow_needs_record :
  assert property (@(posedge clk) disable iff (!rst_n) record_overflow |-> record_valid)
  else $error("refusal record overflow without a record");

  c_nonsecure_refused :
  cover property (@(posedge clk) disable iff (!rst_n) access && pwrite && secure_q && nonsecure);

  c_locked_refused :
  cover property (@(posedge clk) disable iff (!rst_n) access && pwrite && locked_q);

  c_record_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) record_overflow);

endmodule

bind mdc_regs mdc_regs_firewall_sva u_regs_firewall_sva (
    .clk(clk),
    .rst_n(rst_n),
    .access(access),
    .pwrite(pwrite),
    .nonsecure(pprot[1]),
    .secure_q(secure_q),
    .locked_q(locked_q),
    .pslverr(pslverr),
    .commit_write(firewall_write && addr_q == mdc_reg_pkg::ADDR_FW_CTRL && written_ones[0]),
    .commit(fw_commit),
    .global_lock(global_lock),
    .window_lock(u_firewall.window_lock_q),
    .shadow(fw_shadow),
    .clear_counts(u_firewall.clear_counts),
    .count(u_firewall.count_q),
    .record_valid(u_firewall.record_q.valid),
    .record_overflow(u_firewall.record_overflow_q),
    .int_status(u_firewall.int_status_q),
    .int_enable(u_firewall.int_enable_q),
    .irq(fw_irq)
);
