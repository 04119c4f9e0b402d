# =============================================================================
# dgn_host_cmdq.sby : proofs of the eight-entry command queue
# =============================================================================

[tasks]
queue
cover

[options]
timeout 300
queue: mode prove
queue: depth 6
cover: mode cover
cover: depth 40

[engines]
queue: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top dgn_host_cmdq_formal dgn_pkg.sv dgn_host_pkg.sv dgn_ram_1r1w.sv dgn_host_cmdq.sv dgn_host_cmdq_check.sv dgn_host_cmdq_formal.sv
prep -top dgn_host_cmdq_formal
memory_map
opt_clean

[files]
rtl/common/dgn_pkg.sv
rtl/host/dgn_host_pkg.sv
rtl/common/dgn_ram_1r1w.sv
rtl/host/dgn_host_cmdq.sv
dv/formal/dgn_host_cmdq_check.sv
dv/formal/dgn_host_cmdq_formal.sv
