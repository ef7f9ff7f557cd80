// ============================================================================
// syn/verilator_waivers.vlt : lint waivers, each with its reason
// ============================================================================
`verilator_config

// Each waiver names one rule and one file or signal, with its reason above it.
