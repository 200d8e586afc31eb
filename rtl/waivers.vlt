// =============================================================================
// waivers.vlt : Verilator lint waivers, one reason each
// =============================================================================

`verilator_config

// The package serves both builds and the testbenches, so each build leaves some constants unread
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/chn_pkg.sv"

// The first synchronizer stage takes rst_n at its clear and a constant at its data input
lint_off -rule SYNCASYNCNET -file "*rtl/common/chn_reset_sync.sv"

// The resolver's package serves its units and testbenches, so some constants stay unread in the build
lint_off -rule UNUSEDPARAM -file "*rtl/ecmp/chn_ecmp_pkg.sv"

// The group range check compares only the select bits above the group number
lint_off -rule UNUSEDSIGNAL -file "*rtl/ecmp/chn_ecmp_pkg.sv" -match "*next_hop*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ecmp/chn_ecmp_pkg.sv" -match "*group_base*"

// The IPv6 package serves all lpm6 units and their testbenches, so each unit leaves some constants unread
lint_off -rule UNUSEDPARAM -file "*rtl/lpm6/chn_lpm6_pkg.sv"

// The IPv6 merge engine reuses the IPv4 merge package only for its decode and format units
lint_off -rule UNUSEDPARAM -file "*rtl/merge/chn_merge_pkg.sv"

// Owners' checkers read the unwritten-word flag of a RAM by hierarchical name, and most owners have none
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/chn_ram_sp.sv" -match "*rsp_unwritten*"
