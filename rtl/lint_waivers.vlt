// =============================================================================
// lint_waivers.vlt : lint waivers, one reason per waiver
// =============================================================================
`verilator_config
