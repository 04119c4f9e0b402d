// =============================================================================
// gate.vlt : Verilator waivers of the netlist build
// =============================================================================

`verilator_config

// Netlists and cell models written by Yosys keep unused nets and cell pins
lint_off -file "*/gate/top/netlists/*.v"
lint_off -file "*/gate/*/synth/netlist.v"
lint_off -file "*/gate/*/routed/netlist.v"
lint_off -file "*/gate/top/asap7_cells.v"
lint_off -file "*/platforms/asap7/verilog/stdcell/empty.v"

// Each wrapper takes the name of the unit whose netlist it holds
lint_off -rule DECLFILENAME -file "*/dv/gate/dgn_*_gate.sv"
