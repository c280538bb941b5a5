# Port budgets of one unit laid out or timed alone (ASAP7, times in ps)
#
# Set unit_name to the unit's module, port_clock to the clock of the port
# delays and clock_period to its period before this file is read.
#
# A port of the unit that is also a port of the block keeps the budget of
# syn/atl.sdc (max 40% of the period). A port between two units gives each
# side half the period, so the driver's output delay and the receiver's input
# delay add up to one period. The interfaces below split it otherwise. A
# unit's rst_n gets 20%, because it comes from its own copy flop of the reset
# register at the top. port_en is the block's rst_n input gated at the top,
# so it gets the block's 1,200 ps, about 125 ps for the gate at the slow
# corner and 350 ps for a buffered wire across the block (about 800 um on
# M6), 1,700 ps once rounded up. Every port gets a min delay of 0.

# Unit ports wired straight to ports of the block
set block_ports {
  atl_ingress   {axi.* src_node}
  atl_rob       {axi.*}
  atl_link      {tl_* lk_* lp_req lp_ack}
  atl_regs      {apb_* irq}
  atl_completer {m_axi.* src_node}
}

# Uneven splits: driver, its port, receiver, its port, the driver's share of
# the period in percent, and the reason. The receiver's input delay is that
# share and the driver's output delay the rest. The reasons:
#   receiver  the driver sends from flops and the receiver's logic is deep
#             (the aperture subtract and local address add on cfg, the table's
#             decode of a tag over its 512 entries)
#   driver    the driver's logic is deep and the receiver registers the signal
#             (the completer's event pulses into the counters)
#   through   the path also passes through the driver or the receiver from or
#             to a third unit (the table's same-cycle answers to a tag, the
#             health lookups, the send handshake between ingress, table and
#             link); the split lies in the middle of the crossing's window, so
#             every unit on the path keeps its own delay and 200 ps for hold
#             repair between its input and output delays
# The shares fit the crossings of both builds as make synth times them
# (build/synth/<build>/crossings.txt).
set uneven_splits {
  {atl_completer cpl_data.beats_m1      atl_link      cpl_data.beats_m1      13.5 through}
  {atl_completer cpl_data.sop           atl_link      cpl_data.sop           15.5 through}
  {atl_completer cpl_data.valid         atl_link      cpl_data.valid         13.5 through}
  {atl_completer evt                    atl_regs      evt_completer            77 driver}
  {atl_completer inb.ready              atl_link      inb.ready              49.5 through}
  {atl_health    drain.marker_valid     atl_ingress   drain.marker_valid     33.5 through}
  {atl_health    hcmd.rd_state          atl_regs      hcmd.rd_state          67.5 through}
  {atl_health    hcmd.rd_strikes        atl_regs      hcmd.rd_strikes        68.0 through}
  {atl_health    hcmd.rd_walk_busy      atl_regs      hcmd.rd_walk_busy      67.0 through}
  {atl_health    lookup0.state          atl_ingress   hl_alloc_next.state    25.5 through}
  {atl_health    lookup1.state          atl_ingress   hl_alloc.state         25.5 through}
  {atl_health    lookup2.state          atl_ingress   hl_tx_next.state       13.5 through}
  {atl_health    lookup3.state          atl_ingress   hl_tx.state            13.5 through}
  {atl_ingress   alloc.gen              atl_ort       alloc.gen              68.0 through}
  {atl_ingress   alloc.tag              atl_ort       alloc.tag              43.0 through}
  {atl_ingress   alloc.tag              atl_timeout   alloc.tag              44.0 through}
  {atl_ingress   alloc.valid            atl_ort       alloc.valid            64.5 through}
  {atl_ingress   alloc.valid            atl_timeout   alloc.valid            67.5 through}
  {atl_ingress   cpl.code               atl_rob       cpl_local.code         75.0 through}
  {atl_ingress   cpl.token              atl_rob       cpl_local.token        69.0 through}
  {atl_ingress   cpl.valid              atl_rob       cpl_local.valid        74.5 through}
  {atl_ingress   drain.marker_ready     atl_health    drain.marker_ready     53.5 through}
  {atl_ingress   evt                    atl_regs      evt_ingress            67.0 through}
  {atl_ingress   pwr.axi_activity       atl_link      pwr.axi_activity       66.5 through}
  {atl_ingress   rob.append_reserve     atl_rob       alloc.append_reserve   60.5 through}
  {atl_ingress   rob.append_token       atl_rob       alloc.append_token     74.0 through}
  {atl_ingress   rob.append_valid       atl_rob       alloc.append_valid     62.5 through}
  {atl_ingress   tx.req_abort           atl_ort       tx.req_abort           38.5 through}
  {atl_ingress   tx.req_send            atl_ort       tx.req_send            37.0 through}
  {atl_ingress   tx.req_tag             atl_ort       tx.req_tag              9.5 through}
  {atl_ingress   tx.req_valid           atl_ort       tx.req_valid           22.5 through}
  {atl_ingress   tx_data.beats_m1       atl_link      req_data.beats_m1      12.5 through}
  {atl_ingress   tx_data.hdr            atl_link      req_data.hdr           71.5 through}
  {atl_ingress   tx_data.sop            atl_link      req_data.sop           31.5 through}
  {atl_ingress   tx_data.valid          atl_link      req_data.valid         57.5 through}
  {atl_ingress   tx_hdr.hdr             atl_link      req_hdr.hdr            72.5 through}
  {atl_ingress   tx_hdr.valid           atl_link      req_hdr.valid          66.0 through}
  {atl_link      cpl_data.ready         atl_completer cpl_data.ready         60.0 through}
  {atl_link      inb.hdr                atl_completer inb.hdr                   9 receiver}
  {atl_link      inb.sop                atl_completer inb.sop                29.5 through}
  {atl_link      pwr.lp_block           atl_completer pwr.lp_block           29.0 through}
  {atl_link      pwr.lp_block           atl_ingress   pwr.lp_block           19.0 through}
  {atl_link      req_data.ready         atl_ingress   tx_data.ready          28.0 through}
  {atl_link      req_hdr.ready          atl_ingress   tx_hdr.ready           21.0 through}
  {atl_link      rsp.hdr                atl_rsp_match rx.hdr                 36.0 through}
  {atl_link      rsp.sop                atl_rsp_match rx.sop                 34.0 through}
  {atl_link      rsp.valid              atl_rsp_match rx.valid               34.0 through}
  {atl_ort       abort_read.accepted    atl_timeout   abort_rd.accepted      81.5 through}
  {atl_ort       abort_write.accepted   atl_timeout   abort_wr.accepted      84.0 through}
  {atl_ort       alloc.all_quarantined  atl_ingress   alloc.all_quarantined  38.5 through}
  {atl_ort       alloc.free_gen         atl_ingress   alloc.free_gen         60.5 through}
  {atl_ort       alloc.free_tag         atl_ingress   alloc.free_tag         35.5 through}
  {atl_ort       alloc.free_valid       atl_ingress   alloc.free_valid       31.0 through}
  {atl_ort       cpl_head.token         atl_rob       cpl_tx_abort.token     55.0 through}
  {atl_ort       cpl_head.valid         atl_rob       cpl_tx_abort.valid     70.5 through}
  {atl_ort       cpl_read.code          atl_rob       cpl_lane0.code         78.5 through}
  {atl_ort       cpl_read.token         atl_rob       cpl_lane0.token        56.0 through}
  {atl_ort       cpl_read.valid         atl_rob       cpl_lane0.valid        75.0 through}
  {atl_ort       cpl_write.code         atl_rob       cpl_lane1.code         83.0 through}
  {atl_ort       cpl_write.token        atl_rob       cpl_lane1.token        56.0 through}
  {atl_ort       cpl_write.valid        atl_rob       cpl_lane1.valid        80.0 through}
  {atl_ort       evt                    atl_regs      evt_ort                77.0 through}
  {atl_ort       log_lost               atl_regs      log_lost_ort           81.0 through}
  {atl_ort       rsp.ctx_rd_data        atl_rsp_match rsp.ctx_rd_data        28.0 through}
  {atl_ort       rsp.ctx_steal          atl_rsp_match rsp.ctx_steal          32.5 through}
  {atl_ort       rsp.verdict            atl_rsp_match rsp.verdict            64.0 through}
  {atl_ort       strike.strike_dest     atl_health    strike.strike_dest     54.5 through}
  {atl_ort       strike.strike_valid    atl_health    strike.strike_valid    81.0 through}
  {atl_ort       tagstate.live          atl_timeout   tagstate.live          23.5 through}
  {atl_ort       tagstate.quarantined   atl_timeout   tagstate.quarantined   24.0 through}
  {atl_ort       tx.discard             atl_ingress   tx.discard             58.5 through}
  {atl_ort       tx.grant               atl_ingress   tx.grant               49.5 through}
  {atl_regs      cfg                    atl_completer cfg                       9 receiver}
  {atl_regs      cfg                    atl_ingress   cfg                      10 receiver}
  {atl_regs      cfg                    atl_ort       cfg                    45.0 through}
  {atl_regs      hcmd.cmd_dest          atl_health    hcmd.cmd_dest            15 receiver}
  {atl_regs      hcmd.cmd_kind          atl_health    hcmd.cmd_kind            25 receiver}
  {atl_regs      hcmd.cmd_valid         atl_health    hcmd.cmd_valid           25 receiver}
  {atl_regs      hcmd.rd_dest           atl_health    hcmd.rd_dest           29.5 through}
  {atl_rob       ret.tag                atl_ort       ret.tag                  25 receiver}
  {atl_rsp_match rsp.ctx_rd_en          atl_ort       rsp.ctx_rd_en          55.5 through}
  {atl_rsp_match rsp.ctx_rd_tag         atl_ort       rsp.ctx_rd_tag         49.5 through}
  {atl_rsp_match rsp.evt_fits           atl_ort       rsp.evt_fits           38.5 through}
  {atl_rsp_match rsp.evt_gen            atl_ort       rsp.evt_gen            28.5 through}
  {atl_rsp_match rsp.evt_session        atl_ort       rsp.evt_session        27.5 through}
  {atl_rsp_match rsp.evt_src_match      atl_ort       rsp.evt_src_match      39.0 through}
  {atl_rsp_match rsp.evt_tag            atl_ort       rsp.evt_tag            16.0 through}
  {atl_rsp_match rsp.evt_valid          atl_ort       rsp.evt_valid          31.5 through}
  {atl_rsp_match rx.ready               atl_link      rsp.ready              49.0 through}
  {atl_timeout   abort_rd.dest          atl_ort       abort_read.dest        47.0 through}
  {atl_timeout   abort_rd.kind          atl_ort       abort_read.kind        32.5 through}
  {atl_timeout   abort_rd.tag           atl_ort       abort_read.tag         24.0 through}
  {atl_timeout   abort_rd.valid         atl_ort       abort_read.valid       48.0 through}
  {atl_timeout   abort_rd.write         atl_ort       abort_read.write       46.0 through}
  {atl_timeout   abort_wr.dest          atl_ort       abort_write.dest       47.0 through}
  {atl_timeout   abort_wr.kind          atl_ort       abort_write.kind       36.5 through}
  {atl_timeout   abort_wr.tag           atl_ort       abort_write.tag        26.0 through}
  {atl_timeout   abort_wr.valid         atl_ort       abort_write.valid      52.0 through}
  {atl_timeout   abort_wr.write         atl_ort       abort_write.write      46.0 through}
}

# Arrival of port_en at the unit
set port_en_delay 1700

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

foreach port [get_ports -quiet rst_n] {
  set_input_delay -max [expr {0.2 * $clock_period}] -clock $port_clock $port
}
foreach port [get_ports -quiet port_en] {
  set_input_delay -max $port_en_delay -clock $port_clock $port
}

# A driver port with several receivers takes the largest output delay
set output_shares [dict create]
foreach split $uneven_splits {
  lassign $split driver driver_port receiver receiver_port share reason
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
