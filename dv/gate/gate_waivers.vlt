// =============================================================================
// gate_waivers.vlt : lint waivers of the netlist build
// =============================================================================
`verilator_config

// The netlist is tool output with unused cell outputs and tie-offs
lint_off -file "*/sre_top_netlist.v"

// The shell stands in for sre_top under the name of the module it replaces
lint_off -rule DECLFILENAME -file "*/sre_top_gate.v"
