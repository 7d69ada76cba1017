`verilator_config
// ============================================================================
// waivers.vlt : lint waivers, each with its reason
// ============================================================================
