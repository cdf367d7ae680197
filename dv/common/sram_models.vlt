`verilator_config
// ==========================================================================
// sram_models.vlt : waivers for the IHP SG13G2 SRAM simulation models
// ==========================================================================

// The macro models are PDK code and are not changed by the project
lint_off -file "*/sg13g2_sram/verilog/*"
