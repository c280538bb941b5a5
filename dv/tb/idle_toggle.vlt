`verilator_config

// Toggle coverage for the idle target is kept to the table, timer and reorder
// units and the wrappers they use, because covering every unit made the build
// too slow to run
coverage_off -file "*/rtl/pkg/*"
coverage_off -file "*/rtl/if/*"
coverage_off -file "*/rtl/top/*"
coverage_off -file "*/rtl/ingress/*"
coverage_off -file "*/rtl/rsp_match/*"
coverage_off -file "*/rtl/health/*"
coverage_off -file "*/rtl/link/*"
coverage_off -file "*/rtl/regs/*"
coverage_off -file "*/rtl/completer/*"
coverage_off -file "*/rtl/checkers/*"
coverage_off -file "*/rtl/common/atl_ram_1p.sv"
