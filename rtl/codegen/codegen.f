rtl/codegen/dgn_codegen_pkg.sv
rtl/codegen/dgn_codegen_comp.sv
rtl/codegen/dgn_codegen.sv
rtl/codegen/dgn_codemem.sv
