# Layout constraints of the units, the sub-channel and the block (ASAP7 times are in ps)

set clock_period 1666
set clock_uncertainty 40
set wire_delay 40
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# Clock of the neighbouring units
# A neighbour's registers hang on the same clock tree as this unit's, so the budgeted port delays
# count from the clock at one of this unit's register clock pins. With ideal port clocks a
# reg-to-port path would pay the whole tree once it is built, and a port-to-reg path would gain it.
set reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match */CLK [get_full_name $pin]]} {
    set reference [list -reference_pin $pin]
    break
  }
}

# Ports of this layout by direction
set classed [dict create]
proc port_names {direction patterns} {
  set names {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet -filter "direction == $direction" $pattern] {
      set name [get_full_name $port]
      regsub {\[[0-9]+\]$} $name {} name
      if {$name ni $names} {
        lappend names $name
      }
    }
  }
  return $names
}

# Set one side of a class and note its ports
# A port that two classes match stops the run, because the later class would hide the earlier.
set sealed 0
proc constrain {direction max min patterns} {
  global classed reference sealed
  if {$sealed} {
    return
  }
  foreach name [port_names $direction $patterns] {
    if {[dict exists $classed $name]} {
      error "mdc_unit.sdc: port $name is in two budget classes"
    }
    dict set classed $name 1
    set ports [get_ports [string map {[ \\[ ] \\]} $name]]
    if {$direction eq "input"} {
      set_input_delay -clock clk -max $max {*}$reference $ports
      set_input_delay -clock clk -min $min {*}$reference $ports
    } else {
      set_output_delay -clock clk -max $max {*}$reference $ports
      set_output_delay -clock clk -min $min {*}$reference $ports
    }
  }
}

# Budget one wire class from its split of the cycle
# The split is the time after the clock edge by which the signal must be at the receiver's pin,
# and the hold figure the earliest time at which it may change there. The driver gets the rest of
# the cycle less the wire, so out_max + in_max = period - uncertainty + wire and
# out_min + in_min = uncertainty, and the two layouts together time the whole wire.
proc crossing {split hold drivers receivers} {
  global clock_period clock_uncertainty wire_delay
  set out_max [expr {$clock_period - $clock_uncertainty + $wire_delay - $split}]
  set out_min [expr {$clock_uncertainty - $hold}]
  constrain output $out_max $out_min $drivers
  constrain input $split $hold $receivers
}

# Ports of the block keep a third of the cycle on each side
proc block_ports {patterns} {
  constrain input 550 30 $patterns
  constrain output 550 30 $patterns
}

# Layouts whose port names mean different wires
proc has_port {direction name} {
  return [expr {[llength [get_ports -quiet -filter "direction == $direction" $name]] > 0}]
}
set whole_block [has_port input s0_axi_awvalid]
set data_path [expr {[has_port input dfi_rddata_valid*] && [has_port input issue.col_valid]}]
set power_unit [has_port input power.inject_held]
set mapper [has_port input map.req_valid]

# Whole block
# Every port of the block keeps the block budget, and the unit classes below then set nothing.
if {$whole_block} {
  block_ports {*}
  set sealed 1
}

# Block ports that end in a unit
constrain input 550 30 {axi_aw* axi_w* axi_bready axi_ar* axi_rready urgent}
constrain output 550 30 {axi_awready axi_wready axi_bid* axi_bresp* axi_bvalid axi_rid* axi_rdata* axi_rresp*}
block_ports {paddr* psel penable pwrite pwdata* pstrb* pprot* prdata* pready pslverr irq fw_irq}
block_ports {dfi_init_start dfi_reset_n dram_reset_level dfi_init_complete dfi_alert_n*}
block_ports {dfi_cmd_* dfi_wrdata dfi_wrdata\[* dfi_rddata dfi_rddata\[* dfi_rddata_valid*}

# Reset from the synchronizer's register, through the block's reset tree down to the unit
# The synchronizer is glue of the top and is not laid out, so only the receiving side is timed.
constrain input 400 30 {rst_n}

# Firewall reset access
# The block's fw_default input must be tied off or held stable around the end of reset, so it is
# not timed. Timed against the block budget, it puts a hold chain on the D pins of the default
# access bits, which the commit shares.
set reset_access [get_ports -quiet {fw_default* fw_reset_access*}]
if {[llength $reset_access] > 0} {
  set_false_path -from $reset_access
  foreach name [port_names input {fw_default* fw_reset_access*}] {
    dict set classed $name 1
  }
}

# Scheduler commands
# The valids and the commands leave registers of the scheduler, and the queue reads them deep into
# its bank state. Inside the sub-channel the queue, the timing engine, the refresh manager and the
# power unit read them, and the sub-channel passes them to the replay unit. The queue's layout
# reads each of them with more than 90 ps to spare, and the other readers with more.
set issue_receivers [expr {$data_path ? {} : {issue}}]
proc issue_fields {ports fields} {
  set patterns {}
  foreach port $ports {
    foreach field $fields {
      lappend patterns $port.$field
    }
  }
  return $patterns
}
crossing 260 35 {issue.row_valid} [issue_fields $issue_receivers row_valid]
crossing 250 40 {issue.row_cmd*} [issue_fields $issue_receivers row_cmd*]
crossing 330 50 {issue.col_valid} [issue_fields $issue_receivers col_valid]
crossing 320 40 {issue.col_cmd*} [issue_fields $issue_receivers col_cmd*]
crossing 330 40 {issue.col_tag*} [issue_fields $issue_receivers col_tag*]

# Scheduler commands from the sub-channel into the replay unit
# The replay unit passes the row command through its select to the data path in about 150 ps, and
# the data path drives the block's DFI command from it with more than 300 ps to spare, so the row
# command crosses later than inside the sub-channel. The column command feeds the write indexes.
crossing 310 35 {sched_issue.row_valid} {sched_?.row_valid}
crossing 310 40 {sched_issue.row_cmd*} {sched_?.row_cmd*}
crossing 330 50 {sched_issue.col_valid} {sched_?.col_valid}
crossing 320 40 {sched_issue.col_cmd*} {sched_?.col_cmd*}
crossing 330 40 {sched_issue.col_tag*} {sched_?.col_tag*}

# Replay buffer output into the data path
# The replay unit passes the scheduler's command through its select, about 100 ps for the column
# valid, and the data path drives the block's DFI command and its write indexes to the queue from
# it. Only the block's DFI command follows the row command.
set dfi_receivers {dfi_issue}
if {$data_path} {
  lappend dfi_receivers issue
}
crossing 570 40 {dfi_?.row_*} [issue_fields $dfi_receivers row_*]
crossing 470 40 {dfi_?.col_*} [issue_fields $dfi_receivers col_*]

# Replay controls into the sub-channel
# The freeze is registered in the replay unit and holds the timing engine, the refresh manager and
# the power unit.
crossing 220 55 {ctrl_a.freeze ctrl_b.freeze} {freeze replay.freeze replay_freeze}
# The command gate and the failed flag hide the data path's DFI commands, which leave within the
# block budget, and stop the power unit through one gate of the sub-channel.
crossing 260 45 {ctrl_?.cmd_gate ctrl_?.failed} {cmd_gate failed replay.cmd_gate replay.failed}
# The scheduler loads its own copies of the freeze and the ALERT gate from their next values,
# which the replay unit forms from its registers in a few gates.
crossing 700 40 {ctrl_?.freeze_next ctrl_?.alert_next} {freeze_next alert_next replay.freeze_next replay.alert_next}
crossing 450 30 {ctrl_?.rollback_*} {rollback_* replay.rollback_*}
crossing 870 45 {ctrl_?.started} {replay_start replay.started}
# The acknowledged index and its age compare feed the queue's next-cycle merge state.
crossing 570 30 {ctrl_?.wr_ack_*} {wr_ack_* replay.wr_ack_*}

# Replay status and command counts into the ports and the initialization sequencer
crossing 750 40 {replay_failed replay_running ack_cycles*} {replay_failed replay_running ack_cycles*}
# The shown command is an OR of the replay unit's valids in the top.
constrain input 620 35 {command_shown}

# Queue state into the scheduler
# Registered in the queue. The splits follow how early the scheduler reads each group in its
# pickers, latest first, and leave the queue's layout at least 15 ps on each group.
crossing 450 35 {sched.col_read* sched.col_write* sched.rmw_read*} \
  {queue.col_read* queue.col_write* queue.rmw_read*}
crossing 360 40 {sched.row_hit* sched.starved*} {queue.row_hit* queue.starved*}
crossing 390 35 {sched.older* sched.bank_is_open*} {queue.older* queue.bank_is_open* bank_is_open*}
crossing 470 25 {sched.bank_read_hits* sched.bank_write_hits* sched.bank_force_* sched.write_ready_count*} \
  {queue.bank_read_hits* queue.bank_write_hits* queue.bank_force_* queue.write_ready_count*}
crossing 580 25 {sched.hazard_clear* sched.bank_hit_shared* sched.rank_idle*} \
  {queue.hazard_clear* queue.bank_hit_shared* queue.rank_idle*}
crossing 650 30 {rank_idle*} {rank_idle*}
crossing 680 40 {sched.rank sched.rank\[* sched.rank_hot* sched.bg sched.bg\[* sched.bank sched.bank\[* sched.row sched.row\[* sched.col sched.col\[*
  sched.bank_open* sched.bank_hot* sched.group_hot* sched.queued*} \
  {queue.rank queue.rank\[* queue.rank_hot* queue.bg queue.bg\[* queue.bank queue.bank\[* queue.row queue.row\[*
  queue.col queue.col\[* queue.bank_open* queue.bank_hot* queue.group_hot* queue.queued*}
crossing 720 40 {sched.port* sched.slot* sched.tag_kind* sched.merge sched.merge\[* sched.merge_idx* sched.retry*
  sched.urgent*} \
  {queue.port* queue.slot* queue.tag_kind* queue.merge queue.merge\[* queue.merge_idx* queue.retry* queue.urgent*}
crossing 680 25 {sched.read_waiting sched.*_pressing sched.merge_free_idx*} \
  {queue.read_waiting queue.*_pressing queue.merge_free_idx*}
# The new-entry fields pass from the admitted line through the queue.
crossing 600 30 {sched.new_*} {queue.new_*}
# The queue looks the next-cycle merge state up from the data path's and the replay unit's write
# indexes and the column tag, 640 ps after its inputs, and the scheduler registers it.
crossing 1135 55 {sched.merge_free_next} {queue.merge_free_next}

# Timing engine, refresh manager and power unit into the scheduler
# The timing engine's bits are registers that its layout delivers more than 100 ps before the
# split, while the scheduler's row picker classes every entry from them.
crossing 330 30 {ok.*} [expr {$power_unit ? {} : {timing.*}}]
# The power unit reads the timing bits through the sub-channel's replay gate, one gate after the
# later of the timing bits and the replay controls.
if {$power_unit} {
  constrain input 370 30 {timing.*}
}
crossing 430 25 {req.*} {refresh.*}
crossing 420 40 {power.rank_hold* power.inject_valid power.inject_cmd*} \
  {power.rank_hold* power.inject_valid power.inject_cmd*}
# The parking flag is two gates of the power unit after the started flag, which arrives at 300 ps.
crossing 430 40 {power.parking} {power.parking}
# The held flag adds the scheduler's ALERT gate and is read by nothing in the power unit.
crossing 1000 50 {power.inject_held} {power.inject_held}

# Admission and the queue
# The lines are registered in the admission arbiter, and the queue passes the admitted line
# through to the write buffer and its new-entry fields.
crossing 200 35 {queue.valid queue.line* queue.qidx*} {admit.valid admit.line* admit.qidx*}
# The sub-channel passes the admitted line to the error manager, which only registers its address.
crossing 600 35 {err.adm_*} {err_?.adm_*}
crossing 400 35 {queue.wdata* queue.wmask*} {admit.wdata* admit.wmask*}
# The grant is the end of the admission pick, about 300 ps after the lines.
crossing 980 35 {queue.grant} {admit.grant}
crossing 350 40 {admit.free_valid admit.free_idx* admit.bg_full*} {queue.free_valid queue.free_idx* queue.bg_full*}
# The buffer's ready passes the queue on one gate.
crossing 400 35 {admit.wdb_ready} {queue.wdb_ready}

# Decoder results into the queue
crossing 280 20 {dpath.dec_*} {dpath.dec_*}
# The write indexes pass the data path from the replay unit's column command in about 110 ps.
crossing 660 25 {dpath.wr_out_*} {dpath.wr_out_*}

# Write data buffer and its clients
# The queue passes the admitted line to the buffer, about 190 ps after the admission split.
crossing 700 45 {wdb.adm_valid wdb.adm_idx* wdb.adm_data* wdb.adm_mask*} \
  {wdb.adm_valid wdb.adm_idx* wdb.adm_data* wdb.adm_mask*}
# The buffer's ready is a register that its layout drives at 218 ps through hold buffers.
crossing 250 30 {wdb.adm_ready} {wdb.adm_ready}
# The egress request passes the data path from the replay unit's column command.
crossing 820 45 {wdb.egr_valid wdb.egr_idx* wdb.egr_merge wdb.egr_merge_idx*} \
  {wdb.egr_valid wdb.egr_idx* wdb.egr_merge wdb.egr_merge_idx*}
crossing 540 35 {wdb.mrg_* wdb.wb_*} {wdb.mrg_* wdb.wb_*}
crossing 400 40 {wdb.egr_rvalid wdb.egr_rdata* wdb.egr_poison} {wdb.egr_rvalid wdb.egr_rdata* wdb.egr_poison}

# Scrub lines into admission
# The scrub valid adds the credit compare from the error manager's interval, and the admission
# pick takes 670 ps from it to the scrub grant, which leaves each of the three units little room.
crossing 545 35 {scrub.valid scrub.line* scrub.age* scrub.wdata* scrub.wmask*} \
  {scrub.valid scrub.line* scrub.age* scrub.wdata* scrub.wmask*}
crossing 1265 75 {scrub.grant scrub.bg_block*} {scrub.grant scrub.bg_block*}

# Staged lines from the ports into admission
# Registered in the port but for the age, which adds the group block from the queue.
crossing 480 35 {admit?.valid admit?.line*} {port?.valid port?.line*}
crossing 1010 35 {admit?.age*} {port?.age*}
# The write data and mask come from the port's staging select after its line registers.
crossing 1170 40 {admit?.wdata* admit?.wmask*} {port?.wdata* port?.wmask*}

# Admission grants into the ports
# The grant is the end of the admission pick, about 700 ps after the staged lines, and the
# group block passes the queue's flags.
crossing 1330 75 {port?.grant} {admit?.grant}
crossing 450 40 {port?.bg_block*} {admit?.bg_block*}

# Port requests into the mapper
# The line address is built by the port's burst splitter after its address registers.
crossing 1290 40 {map.req_valid map.req_addr* map.req_tag*} {map.req_valid map.req_addr* map.req_tag*}
# The port's response ready adds the response location, and the mapper's request ready passes it
# on, so the two crossings chain.
crossing 620 45 {map.rsp_ready} {map.rsp_ready}
crossing 1030 90 {map.req_ready} {map.req_ready}
crossing 270 40 {map.rsp_valid map.rsp_tag* map.rsp_loc* map.rsp_tiled map.rsp_region*} \
  {map.rsp_valid map.rsp_tag* map.rsp_loc* map.rsp_tiled map.rsp_region*}

# Read returns into the ports
crossing 330 40 {rdret.valid rdret.port* rdret.slot*} {rdret?.valid rdret?.port* rdret?.slot*}
# Read data is zeroed after the data path's result register when the line is poisoned.
crossing 830 50 {rdret.data* rdret.error} {rdret?.data* rdret?.error}

# Error manager and the sub-channel
crossing 610 40 {err_valid err_line* err.line_valid err.line err.line\[*} {err_?.line_valid err_?.line err_?.line\[*}
# The line location is looked up in the queue from the decoder's tag.
crossing 1020 55 {verdict_loc* err.line_loc*} {err_?.line_loc*}
crossing 560 30 {walk_done err.walk_done} {err_?.walk_done}
crossing 800 35 {err_?.erase_*} {erase_* err.erase_*}
# The scrub interval feeds the scrubber's valid through its credit compare.
crossing 190 35 {err_?.scrub_interval*} {interval* err.scrub_interval*}
crossing 400 35 {err_?.scrub_promote* err_?.scrub_row_last*} {promote* row_last* err.scrub_promote* err.scrub_row_last*}

# Configuration from the register block
# The enable is gated in the top with the initialization sequencer's go flag.
set sched_config_inputs {sched_cfg* scheduling started two_ranks run}
if {!$mapper} {
  lappend sched_config_inputs cfg*
}
crossing 300 35 {sched_cfg* sched_go} $sched_config_inputs
crossing 490 40 {map_cfg*} [concat {map_cfg* row_bits*} [expr {$mapper ? {cfg*} : {}}]]
crossing 340 40 {tcyc*} {tcyc*}

# Power unit, initialization sequencer and counters
crossing 540 30 {pd_idle* sr_idle*} {pd_idle* sr_idle*}
crossing 680 35 {mrw_?.rank* mrw_?.rcd mrw_?.addr* mrw_?.data* mrw_?.owed*} \
  {mrw.rank* mrw.rcd mrw.addr* mrw.data* mrw.owed*}
# The sequencer gates the write valid with the block input dfi_init_complete, which arrives at
# 550 ps, and the power unit passes it to its stopped flag in a few gates.
crossing 720 35 {mrw_?.valid} {mrw.valid}
crossing 780 25 {mrw.done} {mrw_?.done}
crossing 500 35 {rank_state*} {rank_state*}
crossing 370 30 {events*} {subch_events*}
# The DFI data enables also leave the block, and the data path drives them early enough for both.
if {$data_path} {
  crossing 750 25 {dfi_wrdata_en* dfi_rddata_en*} {}
} else {
  block_ports {dfi_wrdata_en* dfi_rddata_en*}
}
constrain input 750 25 {wrdata_en* rddata_en*}
# The AXI handshakes are counted in the top from the ports' outputs and the block's own inputs,
# one gate after the block's input budget.
crossing 590 40 {axi_arready axi_rvalid axi_rlast} {}
constrain input 590 40 {ar_fire* r_fire* r_last*}
# The line counts gate the admission grant with the port's staged line in the top.
constrain input 1370 30 {read_lines* write_lines*}

# Register interface between the register block and the units it serves
# The address and the access strobe pass from the APB inputs through the register block.
crossing 700 40 {csr\[*\].addr*} {csr.addr*}
crossing 710 40 {csr\[*\].access} {csr.access}
# The access address, the write fields and the enable are registers, taken in the setup phase. A
# unit's refusal compares the address and the fields, and the initialization sequencer gates its
# write valid with the enable.
crossing 410 40 {csr\[*\].access_addr* csr\[*\].enabled csr\[*\].write csr\[*\].wdata* csr\[*\].strobe*
  csr\[*\].written_ones*} {csr.access_addr* csr.enabled csr.write csr.wdata* csr.strobe* csr.written_ones*}
# A unit refuses a write from its fields, and the register block turns the refusals into pslverr,
# which leaves within the block budget, and into the commit, so the crossings chain.
crossing 850 25 {csr.refuse} {csr\[*\].refuse}
crossing 1120 35 {csr\[*\].commit} {csr.commit}
crossing 1200 40 {csr.hit csr.hit_static csr.rdata*} {csr\[*\].hit csr\[*\].hit_static csr\[*\].rdata*}

# Interrupts, idle and stop flags into the register block
# The error manager raises the retirement interrupt from a committed register write.
crossing 1470 35 {int_* fail_set cfg_refused} {int_set*}
crossing 900 40 {idle} {idle}
# The stopped flag ends the power unit's parked check, which passes the write valid, and the
# register block only registers it.
crossing 960 40 {stopped} {stopped}

# Firewall setting from the register block into the ports
# The commit and the shadows are registers, but the routed register block drives its ports through
# buffers, at up to 249 ps and 264 ps. In the port the commit fans out to the active setting and
# the burst counts.
crossing 720 50 {fw_commit} {fw_commit}
crossing 850 35 {fw_shadow*} {fw_shadow*}
crossing 840 35 {fw_refusal*} {fw_refusal*}
# The status adds the compare of the port's burst counts.
crossing 800 25 {fw_settled* fw_quiet*} {fw_settled* fw_quiet*}

# Every port must be in a class
set unclassed {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  regsub {\[[0-9]+\]$} $name {} name
  if {$name ne "clk" && ![dict exists $classed $name] && $name ni $unclassed} {
    lappend unclassed $name
  }
}
if {[llength $unclassed] > 0} {
  error "mdc_unit.sdc: no budget class for [llength $unclassed] ports: [join $unclassed { }]"
}
