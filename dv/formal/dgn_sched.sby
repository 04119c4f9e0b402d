# =============================================================================
# dgn_sched.sby : bounded proofs of dgn_sched at eight channels, one stream
# =============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 35
bmc: timeout 2700
cover: mode cover
cover: depth 40
cover: timeout 1500
# Traces are written by yosys sim from the witness, because reading every
# signal back from bitwuzla took minutes per trace
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top dgn_sched_formal -G CHANNELS=8 -G STREAMS=1 dgn_pkg.sv dgn_ram_pkg.sv dgn_sched_pkg.sv dgn_ram_sp.sv dgn_ram_1r1w.sv dgn_rr_arb.sv dgn_sched_pick.sv dgn_sched_disp.sv dgn_sched_release.sv dgn_sched_cmd.sv dgn_sched_tick.sv dgn_sched_err.sv dgn_sched_util.sv dgn_sched.sv dgn_sched_check.sv dgn_sched_bind.sv dgn_sched_formal.sv
prep -top dgn_sched_formal
memory_map
opt -fast

[files]
rtl/common/dgn_pkg.sv
rtl/common/dgn_ram_pkg.sv
rtl/common/dgn_ram_sp.sv
rtl/common/dgn_ram_1r1w.sv
rtl/common/dgn_rr_arb.sv
rtl/sched/dgn_sched_pkg.sv
rtl/sched/dgn_sched_pick.sv
rtl/sched/dgn_sched_disp.sv
rtl/sched/dgn_sched_release.sv
rtl/sched/dgn_sched_cmd.sv
rtl/sched/dgn_sched_tick.sv
rtl/sched/dgn_sched_err.sv
rtl/sched/dgn_sched_util.sv
rtl/sched/dgn_sched.sv
dv/formal/dgn_sched_check.sv
dv/formal/dgn_sched_bind.sv
dv/formal/dgn_sched_formal.sv
