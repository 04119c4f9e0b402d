# =============================================================================
# dgn_fifo.sby : unbounded proofs of dgn_fifo at small sizes
# =============================================================================

[tasks]
d4     prove d4_cfg
d5     prove d5_cfg
d3_reg prove d3_reg_cfg
cover  d4_cfg

[options]
timeout 300
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d4_cfg:     read_slang -D SYNTHESIS -D FORMAL --top dgn_fifo_formal -G DEPTH=4 -G OUT_REG=0 dgn_ram_1r1w.sv dgn_fifo.sv dgn_fifo_check.sv dgn_fifo_bind.sv dgn_fifo_formal.sv
d5_cfg:     read_slang -D SYNTHESIS -D FORMAL --top dgn_fifo_formal -G DEPTH=5 -G OUT_REG=0 dgn_ram_1r1w.sv dgn_fifo.sv dgn_fifo_check.sv dgn_fifo_bind.sv dgn_fifo_formal.sv
d3_reg_cfg: read_slang -D SYNTHESIS -D FORMAL --top dgn_fifo_formal -G DEPTH=3 -G OUT_REG=1 dgn_ram_1r1w.sv dgn_fifo.sv dgn_fifo_check.sv dgn_fifo_bind.sv dgn_fifo_formal.sv
prep -top dgn_fifo_formal
memory_map

[files]
rtl/common/dgn_ram_1r1w.sv
rtl/common/dgn_fifo.sv
dv/formal/dgn_fifo_check.sv
dv/formal/dgn_fifo_bind.sv
dv/formal/dgn_fifo_formal.sv
