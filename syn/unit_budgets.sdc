# Port budgets of one unit laid out or timed alone (ASAP7, times in ps)
#
# Set unit_name to the unit's module, port_clock to the clock of the port
# delays and clock_period to its period before this file is read.
#
# A port of the unit that is also a port of the block keeps the budget of
# syn/atl.sdc (max 40% of the period). A port between two units gives each
# side half the period, so the driver's output delay and the receiver's input
# delay add up to one period. The interfaces below split it otherwise. Every
# port gets a min delay of 0.

# Unit ports wired straight to ports of the block
set block_ports {
  atl_ingress   {axi.* src_node}
  atl_rob       {axi.*}
  atl_link      {tl_* lk_* lp_req lp_ack}
  atl_regs      {apb_* irq}
  atl_completer {m_axi.* src_node}
}

# Uneven splits: driver, its port, receiver, its port, and the driver's share
# of the period in percent. The receiver's input delay is that share and the
# driver's output delay the rest.
set uneven_splits {
  # The registers drive cfg and hcmd from flops. The ingress aperture
  # subtract, the completer's local address add, the table's class decode and
  # the health manager's command decode need most of the cycle.
  {atl_regs      cfg                  atl_ingress   cfg                  10}
  {atl_regs      cfg                  atl_completer cfg                  10}
  {atl_regs      cfg                  atl_ort       cfg                  25}
  {atl_regs      hcmd.cmd_dest        atl_health    hcmd.cmd_dest        10}
  {atl_regs      hcmd.cmd_kind        atl_health    hcmd.cmd_kind        25}
  {atl_regs      hcmd.cmd_valid       atl_health    hcmd.cmd_valid       25}

  # Tags and events come from flops. The table decodes them over its 512
  # entries and answers in the same cycle (see the next group).
  {atl_ingress   tx.req_tag           atl_ort       tx.req_tag           10}
  {atl_ingress   tx.req_valid         atl_ort       tx.req_valid         25}
  {atl_ingress   tx.req_abort         atl_ort       tx.req_abort         35}
  {atl_rsp_match rsp.evt_tag          atl_ort       rsp.evt_tag          10}
  {atl_rsp_match rsp.evt_gen          atl_ort       rsp.evt_gen          25}
  {atl_rsp_match rsp.evt_session      atl_ort       rsp.evt_session      25}
  {atl_rsp_match rsp.evt_src_match    atl_ort       rsp.evt_src_match    40}
  {atl_timeout   abort_rd.tag         atl_ort       abort_read.tag       15}
  {atl_timeout   abort_wr.tag         atl_ort       abort_write.tag      20}
  {atl_rob       ret.tag              atl_ort       ret.tag              20}

  # The table's answers to the tags above leave late in the cycle, and their
  # readers register them. tagstate and ctx_rd_data leave early, from flops and
  # the context RAM, into the sweep of the timeout engine and the matcher.
  {atl_ort       cpl_read.code        atl_rob       cpl_lane0.code       80}
  {atl_ort       cpl_read.valid       atl_rob       cpl_lane0.valid      75}
  {atl_ort       cpl_write.code       atl_rob       cpl_lane1.code       85}
  {atl_ort       cpl_write.valid      atl_rob       cpl_lane1.valid      80}
  {atl_ort       abort_read.accepted  atl_timeout   abort_rd.accepted    80}
  {atl_ort       abort_write.accepted atl_timeout   abort_wr.accepted    85}
  {atl_ort       strike.strike_valid  atl_health    strike.strike_valid  80}
  {atl_ort       evt                  atl_regs      evt_ort              80}
  {atl_ort       log_lost             atl_regs      log_lost_ort         80}
  {atl_ort       rsp.ctx_rd_data      atl_rsp_match rsp.ctx_rd_data      35}
  {atl_ort       tagstate.live        atl_timeout   tagstate.live        25}
  {atl_ort       tagstate.quarantined atl_timeout   tagstate.quarantined 25}

  # Destination lookups in the health table, from ingress flops, and its
  # state back into the ingress send decision; the walk goes to a sweep
  {atl_ingress   hl_alloc.dest        atl_health    lookup1.dest         15}
  {atl_health    lookup2.state        atl_ingress   hl_tx.state          35}
  {atl_health    walk.req_dest        atl_timeout   walk.req_dest        25}
  {atl_health    walk.req_valid       atl_timeout   walk.req_valid       25}

  # Ready and reserve signals into the ingress send logic, the inbound header
  # into the completer's decode and add, and the completer's event pulses,
  # decoded late from its state, into the counters of the registers
  {atl_rob       alloc.rsv_avail      atl_ingress   rob.rsv_avail        25}
  {atl_link      req_hdr.ready        atl_ingress   tx_hdr.ready         30}
  {atl_link      inb.hdr              atl_completer inb.hdr              10}
  {atl_completer evt                  atl_regs      evt_completer        77}
}

# Half and half by default, the block's budget at its own ports
set unit_inputs [all_inputs -no_clocks]
set unit_outputs [all_outputs]
set_input_delay -max [expr {0.5 * $clock_period}] -clock $port_clock $unit_inputs
set_output_delay -max [expr {0.5 * $clock_period}] -clock $port_clock $unit_outputs
set_input_delay -min 0 -clock $port_clock $unit_inputs
set_output_delay -min 0 -clock $port_clock $unit_outputs

foreach {unit patterns} $block_ports {
  if {$unit ne $unit_name} {
    continue
  }
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      if {[get_property $port direction] eq "input"} {
        set_input_delay -max [expr {0.4 * $clock_period}] -clock $port_clock $port
      } else {
        set_output_delay -max [expr {0.4 * $clock_period}] -clock $port_clock $port
      }
    }
  }
}

# A driver port with several receivers takes the largest output delay
set output_shares [dict create]
foreach split $uneven_splits {
  lassign $split driver driver_port receiver receiver_port share
  if {$driver eq $unit_name} {
    set delay [expr {(100 - $share) * $clock_period / 100.0}]
    if {![dict exists $output_shares $driver_port] || [dict get $output_shares $driver_port] < $delay} {
      dict set output_shares $driver_port $delay
    }
  }
  if {$receiver eq $unit_name} {
    set_input_delay -max [expr {$share * $clock_period / 100.0}] -clock $port_clock [get_ports $receiver_port]
  }
}
dict for {port delay} $output_shares {
  set_output_delay -max $delay -clock $port_clock [get_ports $port]
}
