`verilator_config

// Package constants serve every unit and the testbench, not each build
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/atl_pkg.sv"

// AxLOCK and AxCACHE are accepted and ignored: exclusive accesses are treated
// as normal ones and the cache attributes have no meaning on the link
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/atl_axi_if.sv" -match "*'awlock'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/atl_axi_if.sv" -match "*'arlock'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/atl_axi_if.sv" -match "*'awcache'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/atl_axi_if.sv" -match "*'arcache'*"

// W beats are counted against AWLEN; WLAST is checked by the ingress checker only
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/atl_axi_if.sv" -match "*'wlast'*"

// In the requester build VC 0 RX entries are only counted and dropped, so
// the header, data and strobe fields of the VC 0 head are unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/link/atl_link_rx.sv" -match "*'vc0_head'*"
