# m20 flips the start-of-packet bit of the inbound port in the requester
# build, where valid is tied low and nothing reads the port. The wrapper
# connects the link as the requester top does.

[gold]
read_slang --top atl_link_requester_eqv \
  @GOLD@/rtl/pkg/atl_pkg.sv \
  @GOLD@/rtl/if/atl_msg_if.sv \
  @GOLD@/rtl/if/atl_tagstate_if.sv \
  @GOLD@/rtl/if/atl_pwr_if.sv \
  @GOLD@/rtl/common/atl_clock_gate.sv \
  @GOLD@/rtl/common/atl_fifo.sv \
  @GOLD@/rtl/common/atl_gated_bank.sv \
  @GOLD@/rtl/common/atl_read_stage.sv \
  @GOLD@/rtl/common/atl_fifo_ram.sv \
  @GOLD@/rtl/common/atl_ram_1p.sv \
  @GOLD@/rtl/common/atl_ram_1r1w.sv \
  @GOLD@/rtl/link/atl_link.sv \
  @GOLD@/rtl/link/atl_link_pwr.sv \
  @GOLD@/rtl/link/atl_link_rx.sv \
  @GOLD@/rtl/link/atl_link_rxq.sv \
  @GOLD@/rtl/link/atl_link_tx.sv \
  @GOLD@/dv/mutants/equiv/atl_link_requester_eqv.sv
prep -top atl_link_requester_eqv
memory_map
flatten

[gate]
read_slang --top atl_link_requester_eqv \
  @GATE@/rtl/pkg/atl_pkg.sv \
  @GATE@/rtl/if/atl_msg_if.sv \
  @GATE@/rtl/if/atl_tagstate_if.sv \
  @GATE@/rtl/if/atl_pwr_if.sv \
  @GATE@/rtl/common/atl_clock_gate.sv \
  @GATE@/rtl/common/atl_fifo.sv \
  @GATE@/rtl/common/atl_gated_bank.sv \
  @GATE@/rtl/common/atl_read_stage.sv \
  @GATE@/rtl/common/atl_fifo_ram.sv \
  @GATE@/rtl/common/atl_ram_1p.sv \
  @GATE@/rtl/common/atl_ram_1r1w.sv \
  @GATE@/rtl/link/atl_link.sv \
  @GATE@/rtl/link/atl_link_pwr.sv \
  @GATE@/rtl/link/atl_link_rx.sv \
  @GATE@/rtl/link/atl_link_rxq.sv \
  @GATE@/rtl/link/atl_link_tx.sv \
  @GATE@/dv/mutants/equiv/atl_link_requester_eqv.sv
prep -top atl_link_requester_eqv
memory_map
flatten

# The inbound port is an unread wire inside the wrapper, so it is left out of
# the match and only the outputs and registers are compared.
[match *]
gold-nomatch inb.*
gate-nomatch inb.*

# Joining the fragments of each net keeps the partitioning quick
[collect *]
join *

[strategy simple]
use sat
depth 5
