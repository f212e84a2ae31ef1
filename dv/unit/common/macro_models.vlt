// ============================================================================
// macro_models.vlt : waivers for the generated ASAP7 macro models
// ============================================================================

`verilator_config

// Several models in one generated file
lint_off -rule DECLFILENAME -file "*/asap7_macro_models.v"
