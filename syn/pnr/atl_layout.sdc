# Ashtabula-TL layout constraints for one unit (ASAP7, times in ps)

set clock_period 3000
set unit $::env(DESIGN_NAME)
create_clock -name clk -period $clock_period [get_ports clk]

# The neighbours' flops sit on the same clock tree as ours, so the port
# delays are given on a virtual copy of clk, and the flow aligns its latency
# with the arrival of our tree. Against the ideal clk every input would
# otherwise carry the whole insertion delay (about 600 ps) as a hold miss.
create_clock -name clk_ports -period $clock_period

# Wide enables, such as the write enable and mask of the link's receive
# queue across 30 macros, reach some 600 macro pins of 5 fF each from one
# driver. Repair does not split such a net on slew alone, so we cap the
# fanout and let it build a tree.
set_max_fanout 32 [current_design]

# Ports of the block
#
# These unit ports are wired straight to ports of the block and keep the
# budget of synthesis, 40% of the period outside the port. Every other port
# of a unit goes to another unit, or to the reset register or a constant of
# the top, and the period is split between its two sides.
set block_ports {
  atl_ingress   {axi.* src_node}
  atl_rob       {axi.*}
  atl_link      {tl_* lk_* lp_req lp_ack}
  atl_regs      {apb_* irq}
  atl_completer {m_axi.* src_node}
}

# Uneven splits of a crossing: driver, its port, receiver, its port, the
# driver's share of the period in percent, and the reason. The receiver's
# input delay is that share and the driver's output delay the rest, so the
# two add up to one period. The reasons:
#   receiver  the driver sends from flops and the receiver's logic is deep
#             (the aperture subtract and local address add on cfg, the table's
#             decode of a tag over its 512 entries, the health table's decode
#             of a destination)
#   driver    the driver's logic is deep and the receiver registers the signal
#             (the completer's event pulses into the counters)
#   through   the path also passes through the driver or the receiver from or
#             to a third unit (the table's same-cycle answers to a tag, the
#             health lookups, the send handshake between ingress, table and
#             link), and the split leaves every unit on it the same margin
#   padding   one side has flops right at the port, and that side must also
#             hold the padding that hold repair adds at them, because
#             clk_ports spans both corners. Behind a driver's flops that is
#             about the latency spread less the clock-to-output delay, and in
#             front of a receiver's flops about the receiver's own tree delay
#             at the slow corner less the port clock's soonest arrival.
# The shares fit the crossings of both builds as make synth times them, in
# steps of 5% where they can, and leave every path through a unit at least
# its own delay between the unit's input and output delays. A padding share
# leaves the side with the flops room for the hold buffers that repair adds
# there, and so does the share of req_data.ready, which pays for the
# completer's.
set uneven_splits {
  {atl_completer cpl_data.beats_m1      atl_link      cpl_data.beats_m1      20 padding}
  {atl_completer cpl_data.sop           atl_link      cpl_data.sop           20 padding}
  {atl_completer cpl_data.valid         atl_link      cpl_data.valid         20 padding}
  {atl_completer evt                    atl_regs      evt_completer          77 driver}
  {atl_health    drain.marker_valid     atl_ingress   drain.marker_valid     25 through}
  {atl_health    hcmd.rd_state          atl_regs      hcmd.rd_state          75 through}
  {atl_health    hcmd.rd_strikes        atl_regs      hcmd.rd_strikes        70 through}
  {atl_health    hcmd.rd_walk_busy      atl_regs      hcmd.rd_walk_busy      70 through}
  {atl_health    lookup0.state          atl_ingress   hl_alloc_next.state    25 padding}
  {atl_health    lookup1.state          atl_ingress   hl_alloc.state         25 padding}
  {atl_health    lookup2.state          atl_ingress   hl_tx_next.state       20 padding}
  {atl_health    lookup3.state          atl_ingress   hl_tx.state            20 padding}
  {atl_ingress   alloc.gen              atl_ort       alloc.gen              75 through}
  {atl_ingress   alloc.tag              atl_ort       alloc.tag              55 through}
  {atl_ingress   alloc.tag              atl_timeout   alloc.tag              55 through}
  {atl_ingress   alloc.valid            atl_ort       alloc.valid            65 through}
  {atl_ingress   alloc.valid            atl_timeout   alloc.valid            75 through}
  {atl_ingress   cpl.code               atl_rob       cpl_local.code         75 padding}
  {atl_ingress   cpl.token              atl_rob       cpl_local.token        75 through}
  {atl_ingress   cpl.valid              atl_rob       cpl_local.valid        80 through}
  {atl_ingress   drain.marker_ready     atl_health    drain.marker_ready     65 through}
  {atl_ingress   evt                    atl_regs      evt_ingress            70 through}
  {atl_ingress   rob.append_reserve     atl_rob       alloc.append_reserve   65 through}
  {atl_ingress   rob.append_token       atl_rob       alloc.append_token     75 through}
  {atl_ingress   rob.append_valid       atl_rob       alloc.append_valid     65 through}
  {atl_ingress   tx.req_abort           atl_ort       tx.req_abort           25 through}
  {atl_ingress   tx.req_send            atl_ort       tx.req_send            35 through}
  {atl_ingress   tx.req_tag             atl_ort       tx.req_tag             22 padding}
  {atl_ingress   tx.req_valid           atl_ort       tx.req_valid           25 through}
  {atl_ingress   tx_data.beats_m1       atl_link      req_data.beats_m1      20 padding}
  {atl_ingress   tx_data.valid          atl_link      req_data.valid         52 through}
  {atl_ingress   tx_hdr.valid           atl_link      req_hdr.valid          75 through}
  {atl_link      cpl_data.ready         atl_completer cpl_data.ready         60 through}
  {atl_link      inb.hdr                atl_completer inb.hdr                25 padding}
  {atl_link      inb.sop                atl_completer inb.sop                40 through}
  {atl_link      pwr.lp_block           atl_completer pwr.lp_block           25 receiver}
  {atl_link      pwr.lp_block           atl_ingress   pwr.lp_block           20 through}
  {atl_link      req_data.ready         atl_ingress   tx_data.ready          30 through}
  {atl_link      req_hdr.ready          atl_ingress   tx_hdr.ready           25 through}
  {atl_link      rsp.hdr                atl_rsp_match rx.hdr                 25 through}
  {atl_link      rsp.sop                atl_rsp_match rx.sop                 25 through}
  {atl_link      rsp.valid              atl_rsp_match rx.valid               25 through}
  {atl_ort       abort_read.accepted    atl_timeout   abort_rd.accepted      85 through}
  {atl_ort       abort_write.accepted   atl_timeout   abort_wr.accepted      85 through}
  {atl_ort       alloc.all_quarantined  atl_ingress   alloc.all_quarantined  35 through}
  {atl_ort       alloc.free_gen         atl_ingress   alloc.free_gen         55 through}
  {atl_ort       alloc.free_tag         atl_ingress   alloc.free_tag         30 through}
  {atl_ort       alloc.free_valid       atl_ingress   alloc.free_valid       25 through}
  {atl_ort       cpl_head.token         atl_rob       cpl_tx_abort.token     65 through}
  {atl_ort       cpl_head.valid         atl_rob       cpl_tx_abort.valid     80 through}
  {atl_ort       cpl_read.code          atl_rob       cpl_lane0.code         75 padding}
  {atl_ort       cpl_read.token         atl_rob       cpl_lane0.token        70 through}
  {atl_ort       cpl_read.valid         atl_rob       cpl_lane0.valid        80 through}
  {atl_ort       cpl_write.code         atl_rob       cpl_lane1.code         75 padding}
  {atl_ort       cpl_write.token        atl_rob       cpl_lane1.token        70 through}
  {atl_ort       cpl_write.valid        atl_rob       cpl_lane1.valid        80 through}
  {atl_ort       evt                    atl_regs      evt_ort                75 through}
  {atl_ort       log_lost               atl_regs      log_lost_ort           80 through}
  {atl_ort       rsp.ctx_rd_data        atl_rsp_match rsp.ctx_rd_data        25 through}
  {atl_ort       rsp.ctx_steal          atl_rsp_match rsp.ctx_steal          25 through}
  {atl_ort       rsp.verdict            atl_rsp_match rsp.verdict            70 through}
  {atl_ort       strike.strike_dest     atl_health    strike.strike_dest     65 through}
  {atl_ort       strike.strike_valid    atl_health    strike.strike_valid    80 through}
  {atl_ort       tagstate.live          atl_timeout   tagstate.live          27 padding}
  {atl_ort       tagstate.quarantined   atl_timeout   tagstate.quarantined   27 padding}
  {atl_ort       tx.discard             atl_ingress   tx.discard             65 through}
  {atl_ort       tx.grant               atl_ingress   tx.grant               45 through}
  {atl_regs      cfg                    atl_completer cfg                    10 receiver}
  {atl_regs      cfg                    atl_ingress   cfg                    10 receiver}
  {atl_regs      cfg                    atl_ort       cfg                    45 through}
  {atl_regs      hcmd.cmd_dest          atl_health    hcmd.cmd_dest          15 receiver}
  {atl_regs      hcmd.cmd_valid         atl_health    hcmd.cmd_valid         25 receiver}
  {atl_regs      hcmd.rd_dest           atl_health    hcmd.rd_dest           20 through}
  {atl_rob       ret.tag                atl_ort       ret.tag                35 padding}
  {atl_rsp_match rsp.ctx_rd_tag         atl_ort       rsp.ctx_rd_tag         60 through}
  {atl_rsp_match rsp.evt_fits           atl_ort       rsp.evt_fits           45 through}
  {atl_rsp_match rsp.evt_gen            atl_ort       rsp.evt_gen            45 through}
  {atl_rsp_match rsp.evt_session        atl_ort       rsp.evt_session        45 through}
  {atl_rsp_match rsp.evt_src_match      atl_ort       rsp.evt_src_match      40 through}
  {atl_rsp_match rsp.evt_tag            atl_ort       rsp.evt_tag            15 receiver}
  {atl_timeout   abort_rd.dest          atl_ort       abort_read.dest        35 through}
  {atl_timeout   abort_rd.tag           atl_ort       abort_read.tag         20 receiver}
  {atl_timeout   abort_wr.dest          atl_ort       abort_write.dest       35 through}
  {atl_timeout   abort_wr.tag           atl_ort       abort_write.tag        30 receiver}
}

# Half and half on a crossing, the block's own budget at its ports
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max [expr {0.5 * $clock_period}] -clock clk_ports $inputs
set_output_delay -max [expr {0.5 * $clock_period}] -clock clk_ports $outputs

if {[dict exists $block_ports $unit]} {
  foreach pattern [dict get $block_ports $unit] {
    foreach port [get_ports -quiet $pattern] {
      if {[get_property $port direction] eq "input"} {
        set_input_delay -max [expr {0.4 * $clock_period}] -clock clk_ports $port
      } else {
        set_output_delay -max [expr {0.4 * $clock_period}] -clock clk_ports $port
      }
    }
  }
}

# Ports from the reset register at the top
#
# A unit's rst_n is its own copy flop of the reset register, with only the
# wire to the unit on that side, so we give that side 20% of the period. Some
# units pass it on to a ready in the same cycle (rsp_match's rx.ready, the
# completer's inb.ready), which under an even split would have no time at all.
#
# port_en is the block's rst_n input gated at the top with two flops of the
# reset register, so it arrives after the block's own input budget of
# 1,200 ps, the AND gate (about 125 ps at the slow corner) and the wire to
# the unit. We allow the wire 350 ps, which at the slow corner buffers about
# 550 um at the average wire RC of the layout, or 800 um on M6. That reaches
# the far corners of a block of some 550 um a side from the middle of one
# edge. The sum is rounded up to 1,700 ps.
set port_en_delay 1700
foreach port [get_ports -quiet rst_n] {
  set_input_delay -max [expr {0.2 * $clock_period}] -clock clk_ports $port
}
foreach port [get_ports -quiet port_en] {
  set_input_delay -max $port_en_delay -clock clk_ports $port
}

# Uneven splits. An output with several receivers takes the largest output
# delay of its rows.
set output_delays [dict create]
foreach split $uneven_splits {
  lassign $split driver driver_port receiver receiver_port share reason
  if {$driver eq $unit} {
    set delay [expr {(100 - $share) * $clock_period / 100.0}]
    if {![dict exists $output_delays $driver_port] || [dict get $output_delays $driver_port] < $delay} {
      dict set output_delays $driver_port $delay
    }
  }
  if {$receiver eq $unit} {
    set_input_delay -max [expr {$share * $clock_period / 100.0}] -clock clk_ports [get_ports $receiver_port]
  }
}
dict for {port delay} $output_delays {
  set_output_delay -max $delay -clock clk_ports [get_ports $port]
}

# Min delays of 0, because a neighbour's flop may sit right at the pin
set_input_delay -min 0 -clock clk_ports $inputs
set_output_delay -min 0 -clock clk_ports $outputs

# Paths straight through the unit
#
# A path from an input of the unit to one of its outputs starts and ends at
# flops of other units, whose own port constraints already cover their clock
# trees. It is checked against the period less its input and output delays,
# without the latency of clk_ports. That latency spans the soonest arrival of
# our tree at the fast corner to the latest at the slow one, and would take
# that whole spread off the path's setup time and ask as much again of its
# min delay.
set_max_delay $clock_period -ignore_clock_latency -from $inputs -to $outputs
set_min_delay 0 -ignore_clock_latency -from $inputs -to $outputs
