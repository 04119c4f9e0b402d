// =============================================================================
// coverage_waivers.vlt : Verilator waivers of the coverage builds only
// =============================================================================

`verilator_config

// The branch counters of the ternary in each generated step join the steps
// into one block, which Verilator reports as a flattening loss only.
lint_off -rule UNOPTFLAT -file "*/rtl/codegen/dgn_codegen_comp.sv" -match "*base_chain*"
