# Didsbury-GNSS ASAP7 implementation

## 1 Flow

`make synth` runs the stock OpenROAD flow found in `$FLOW_HOME` on
`dgn_top`, with the settings in `syn/config.mk` and the constraints in
`syn/constraint.sdc`. The sources are the files of `rtl/dgn.f`, read through
the slang front end with `DGN_ASAP7_MACROS` defined, so RAM wrappers above
4,096 bits become macro arrays. Modules above 1,000 gate equivalents keep
their hierarchy, so the cell count of every unit can be read from the
synthesis statistics.

After synthesis, `syn/sta.tcl` times the netlist at both corners and
`scripts/syn_report.py` prints the worst setup slack of every clock at every
corner and the cell count of every unit. The summary fails on a missing
report or section, and the target fails when a slack is negative or an
endpoint or port is unconstrained (section 2). Before placement the reset
ports drive every register through one unbuffered net, so paths that start
at `i_rst_n` or `i_srst_n` are left out of this check.
They are timed in the layouts of `make pnr` (section 5).

`make synth-unit UNIT=<unit>` does the same for one unit with its own
default parameters, which are those of the default build, or with the
parameters given as name and value pairs in `UNIT_PARAMS`, in a flow
variant of their own. A unit is
`dgn_<unit>` from `rtl/<unit>/<unit>.f` unless the Makefile lists it
otherwise (`lane`, `codegen`, `codemem`, `evq` and the acquisition units
`acq_in`, `fft`, `fft_pipe` and `det`, which read the whole acquisition file
list). The acquisition registers (`acq_regs`), the 1PPS block (`pps`) and
the code memory arbiter (`arb`) can also be run alone. The ports of a unit have the budgets of section
2.1. `fft_pipe` is the forward pipeline (`INVERSE` = 0). The inverse
pipeline is timed only inside the FFT engine run.

The default build is synthesized unit by unit, because one Yosys run of the
whole design did not reach technology mapping in three hours on a shared
machine. `make synth` first runs the synthesis step of every unit in
`SYN_HIER_UNITS` (flow variants `unit_<unit>`, shared with
`make synth-unit`). One lane netlist serves all four lanes, because
`LANE_ID` reaches only assertions. The top level, the acquisition wrapper
with its registers and the 1PPS block are then synthesized in the variant
`top_glue` with every unit as a black box. `syn/keep_boxes.tcl` keeps the
black boxes by name, because the size rule of hierarchical synthesis cannot
cost them. OpenSTA does not read instance parameters, so
`scripts/syn_glue.py` removes them from the unit instances of that netlist,
and it fails unless every parameter declared by the unit's module has the
default with which the unit was built. The variant `default` reads this
netlist and the unit netlists together, and `syn/sta.tcl` times setup across
the whole design. No optimization crosses a unit boundary. The summary
counts every black box as the cells of its unit netlist, and it fails when
two netlists define the same module. With `FLOW_PARAMS` set, the design is
synthesized whole in one run.

The build parameters of the top are set by `FLOW_PARAMS` as name and value
pairs, for example `make synth FLOW_PARAMS="CHANNELS 8 STREAMS 1"`. An empty
value gives the default build. Each parameter set and each unit has its own
flow variant, and all results are written below `build/syn/` in the usual
flow layout (`logs`, `reports`, `results`, `objects`, then
`asap7/dgn/<variant>`). `FLOW_JOBS` sets the number of threads of the flow.
None of these targets runs in CI.

Timing is checked at two corners. `WC` (slow, 0.63 V, 100 C) is the corner
used for optimization and `BC` (fast, 0.77 V, 25 C) is analysed with it. The
macro Liberty views are added to both corners.

## 2 Clocks and port timing

The two clocks below come from the receiver TCXO. They have no guaranteed
phase relation, so they form asynchronous clock groups and every crossing
goes through a synchronizer wrapper.

| Clock        | Port     | Frequency   | Period    |
|--------------|----------|-------------|-----------|
| `core_clk`   | `i_clk`  | 327.36 MHz  | 3,055 ps  |
| `sample_clk` | `i_sclk` | 81.84 MHz   | 12,219 ps |

Every other port has a separate minimum and maximum delay against the clock
of its domain. The sample domain holds `i_srst_n`, the `i_rf_*` inputs, the
top's `o_pps` and the front end's `o_rf_*` outputs. Every other port belongs
to the core clock, among them the host interface's `o_pps_cfg`. The
constraints stop the run when a design has sample-domain ports but no
`i_sclk`, and when a clock with ports has no register of the design on it. A
negative minimum output delay is a hold requirement after the edge. On a
unit the delays are taken from the clock at one of the unit's own registers
(section 5), and on the top from the clock at the port.

The ports of the top face the board and have the delays in the table below.

| Direction | Maximum delay      | Minimum delay        |
|-----------|--------------------|----------------------|
| Input     | 40 % of the period | 5 % of the period    |
| Output    | 40 % of the period | -5 % of the period   |

After synthesis and after routing, OpenSTA lists every endpoint that no
clocked path reaches, every input and output without a delay and every
register without a clock (`check_setup`). The count is written to the
summary of `syn/sta.tcl` and `syn/pnr_sta.tcl` with the list beside it, and
the target fails when it is not zero. A check that fails without listing a
name stops the run.

### 2.1 Unit port budgets

Every port of a unit is given the time at which its signal arrives, as a
percentage of its clock's period. The driving unit must deliver the signal
by that time, so its output delay is the rest of the period, and the
receiving unit takes the arrival as its input delay. A path from a register
of one unit to a register of another therefore takes at most one period in
all. A path that crosses a unit from an input port to an output port without
a register (a feedthrough) gets the difference between the two arrivals.
Arrivals rise along every chain of feedthroughs, so a chain of any length
also sums to one period. Gates of the top level between two units get the
difference between the driving unit's output and the receiving unit's
input. The minimum delays are 5 % of the period on both sides of every
connection, as on the top.

A port that is not listed in `syn/constraint.sdc` arrives at 50 %, and a
reset input at 45 %, which is the board's 40 % at the top's `i_rst_n` and
`i_srst_n` and 5 % for the top's reset tree. Unit ports that connect to the
top's ports have the top's budgets, except that the handshake outputs which
the top gates with `i_rst_n` arrive at 55 %, leaving 5 % for the gate. A
listed port that the design does not have stops the run.

The feedthroughs were found with `make synth-ports UNIT=<unit>`, which reads
a unit's RTL as the flow does, maps it onto generic gates with Yosys and
lists the input ports in the combinational cone of every output. Flops and
macros end a cone. It was run on the RTL of c202f3c for every unit of the
default build, the code memory arbiter (`UNIT=arb`), the 1PPS block
(`UNIT=pps`) and the acquisition wrapper with the FFT engine as a black box
(`UNIT=acq PORTS_BOXES=dgn_fft`), on the RTL of 6e6b768 for the time
base, and on the RTL of 9251371 for the scheduler and the front end. The
scheduler's next-tick derivation added the path from `i_next_tick_num` and
`i_stream_running` to `o_active`, so the time base and the front end, which
drive those two from registers, deliver them at 20 %.
`make synth-ports UNIT=acq_regs` was run on the RTL of 4a2ed3a, as was
`UNIT=pps`. Each run took from 1 s to 4 min 36 s (FFT engine) and at most 2.5 GiB.
The code memory, the 1PPS block and the acquisition wrapper apart from its
units have none. Every feedthrough is given in the table below with its
arrivals. The delay is that of the worst path after synthesis at WC
(`dgn_sta_ports.txt` of `make synth-unit UNIT=<unit>`), against the budget
between the two arrivals. Paths from the reset are left out before
placement (section 1), so their delay is not given.

| Unit | Output (arrival) | Inputs in its cone (arrival) | Worst input at WC | Delay (ps) | Slack (ps) |
|------|------------------|------------------------------|-------------------|-----------:|-----------:|
| Correlator lane | `o_rd_ready` (75 %) | `i_rd_valid` (55 %) | `i_rd_valid` | 209.1 | 401.9 |
| Event queue | `o_tick_push_channel` (70 %) | `i_ev` (40 %) | `i_ev` | 151.8 | 764.7 |
| Event queue | `o_tick_push` (70 %) | `i_ev` (40 %), `i_ev_valid` (55 %) | `i_ev_valid` | 145.5 | 312.7 |
| Lock unit | `o_ev_ready` (75 %) | `i_ev` (40 %), `i_ev_valid` (55 %), `i_chctl` and `i_chctl_valid` (45 %) | `i_chctl` | 485.1 | 431.4 |
| Lock unit | `o_chctl_ready` (70 %) | `i_chctl` (45 %) | `i_chctl` | 409.0 | 354.7 |
| Loop processor | `o_dump_ready` (65 %) | `i_chctl_valid` (45 %) | `i_chctl_valid` | 52.0 | 559.0 |
| Scheduler | `o_chctl` (45 %) | `i_cmd` (30 %) | `i_cmd` | 21.4 | 436.9 |
| Scheduler | `o_wb_ready` (55 %) | `i_cmd` (30 %), `i_wb` (40 %) | `i_wb` | 184.1 | 274.1 |
| Scheduler | `o_cmd_refused_op` (50 %), not connected in `dgn_top` | `i_cmd` (30 %) | `i_cmd` | 21.4 | 589.6 |
| Scheduler | `o_active` (50 %) | `i_next_tick_num` and `i_stream_running` (20 %) | `i_next_tick_num` | 341.2 | 575.3 |
| Time base | `o_tick_ready` (75 %) | `i_rec_ready` (55 %) | `i_rec_ready` | 93.7 | 517.3 |
| Host interface | `o_tb_rec_ready` (55 %) | `i_tb_rec_valid` and `i_err_rec_valid` (35 %) | `i_err_rec_valid` | 229.5 | 381.5 |
| Host interface | `o_err_rec_ready` (55 %) | `i_tb_rec_valid` and `i_err_rec_valid` (35 %) | `i_err_rec_valid` | 241.5 | 369.5 |
| Host interface | `o_acq_rec_ready` (55 %) | `i_acq_rec_cancel` (35 %) | `i_acq_rec_cancel` | 76.4 | 534.6 |
| Front end | `o_pb_ready` (55 %) | `i_source` (35 %) | `i_source` | 94.6 | 516.4 |
| Acquisition input | `o_fwd_req_ready` (60 %) | `i_kill` (40 %) | `i_kill` | 112.4 | 498.6 |
| Acquisition input | `o_verify_mark_valid` (70 %) | `i_dwells`, `i_job`, `i_kill` and `i_search_issued` (40 %), `i_verify_mark_room` (55 %) | `i_verify_mark_room` | 304.6 | 153.6 |
| Acquisition input | `o_verify_mark_sidx` (60 %) | `i_job` and `i_wblock` (40 %) | `i_job` | 262.0 | 349.0 |
| Detector | `o_pass_ready` (60 %) | `i_job`, `i_kill`, `i_pass_desc` and `i_pass_first` (40 %) | `i_pass_desc` | 278.3 | 332.7 |
| Detector | `o_cand_valid` (60 %) | `i_kill` (40 %) | `i_kill` | 173.1 | 437.9 |
| Detector | `o_rec_valid` (60 %) | `i_kill` (40 %) | `i_kill` | 300.5 | 310.5 |
| Detector | `o_idle` (70 %) | `i_pass_valid` (55 %) | `i_pass_valid` | 193.9 | 264.4 |
| Acquisition registers | `o_job_end` (80 %) | `i_det_idle` (70 %), `i_reg_*`, `i_overrun`, `i_stopped` and `i_rec_idle` (50 %) | `i_det_idle` | 125.8 | 179.7 |
| Acquisition registers | `o_irq_event` (80 %) | `i_det_idle` (70 %), `i_reg_*`, `i_running`, `i_overrun`, `i_stopped` and `i_rec_idle` (50 %), `i_wblock` (40 %) | `i_det_idle` | 116.6 | 188.9 |
| FFT engine | `o_done` (75 %) | `i_cand_valid` (60 %), `i_decided` (50 %), `i_kill` (40 %) | Not synthesized | | |
| FFT engine | `o_cand_ready` (55 %) | `i_kill` (40 %) | Not synthesized | | |
| FFT engine | `o_pass_valid`, `o_fwd_ready` and `o_fwd_req_valid` (55 %) | `i_kill` (40 %) | Not synthesized | | |

The reset also reaches the outputs of the lock unit, the time base, the
front end, the detector and the FFT engine in this table, and the event
queue's `o_tick_push`. It is the only input in the cone of the event queue's
`o_ev_valid` and `o_ev_ready`, the lane's `o_ev_valid`, the sample ring's
`o_rd_valid`, `o_rd_req_ready`, `o_acq_valid` and `o_acq_req_ready` and the
acquisition input's `o_fwd_valid`, which arrive at 55 %, and of the front
end's `o_rf_write`, which arrives at 55 % of the sample period at the 1PPS
block's `i_rf_write`. The FFT engine takes about two hours to synthesize, so
its feedthroughs have no measured delay, and its budgets are checked only by
`make synth-unit UNIT=fft`, which was not run with them. Every other unit in
the table but the acquisition registers was synthesized on 40f0b5b with
these budgets and met setup at both corners (section 4), the time base on
the RTL of 6e6b768. The scheduler, the lock
unit, the loop processor, the front end and the time base were synthesized
again on 9251371 and meet setup at both corners, and the scheduler's delay
in the table is from that run. The acquisition registers, the host interface
and the 1PPS block were synthesized on 4a2ed3a with these budgets and meet
setup at both corners, and the delays of the first two in the table are
from that run. The acquisition input's job size reaches its forward request
ready through a register, so `i_job` is out of that cone. The row of
`o_fwd_req_ready` is from `make synth-ports UNIT=acq_in` and `make
synth-unit UNIT=acq_in` on the RTL of 696757c, which meets setup at
both corners with 153.6 ps at WC (`i_verify_mark_room` to
`o_verify_mark_valid`).

The chains that these feedthroughs form in `dgn_top` are given in the next
table, as the arrival at every port along the chain. The driver's budget is
the first arrival, and the receiver has the period less the last arrival.
Reset gates (an output formed from a register and `i_rst_n`) are left out
where the output has no other feedthrough, because they all run from 45 %
to 55 % and end at a receiver with 45 %.

| Chain | Arrivals along the chain | Receiver |
|-------|--------------------------|---------:|
| Lane event to the time base | `dgn_lane.o_ev` 40 %, `dgn_evq.o_tick_push_channel` 70 % | 30 % |
| Lane event valid to the time base | `dgn_lane.o_ev_valid` 55 %, `dgn_evq.o_tick_push` 70 % | 30 % |
| Queue event to the queue's pop | `dgn_evq.o_ev` 40 % or `o_ev_valid` 55 %, `dgn_lock.o_ev_ready` 75 % | 25 % |
| Command to the queue's pop | `dgn_host.o_cmd` 30 %, `dgn_sched.o_chctl` 45 %, `dgn_lock.o_ev_ready` 75 % | 25 % |
| Command to the control ready | `dgn_host.o_cmd` 30 %, `dgn_sched.o_chctl` 45 %, `dgn_lock.o_chctl_ready` 70 %, fork 75 % | 25 % |
| Control valid to the queue's pop | `dgn_sched.o_chctl_valid` 40 %, fork 45 %, `dgn_lock.o_ev_ready` 75 % | 25 % |
| Control valid to the dump ready | `dgn_sched.o_chctl_valid` 40 %, fork 45 %, `dgn_loop.o_dump_ready` 65 % | 35 % |
| Next tick number or stream running to the tick set | `dgn_timebase.o_next_tick_num` or `dgn_fe.o_stream_running` 20 %, `dgn_sched.o_active` 50 % | 50 % |
| Command to the write-back ready | `dgn_host.o_cmd` 30 %, `dgn_sched.o_wb_ready` 55 % | 45 % |
| Write-back to the write-back ready | `dgn_lane.o_wb` 40 %, `dgn_sched.o_wb_ready` 55 % | 45 % |
| Ring read valid to its ready | `dgn_ring.o_rd_valid` 55 %, `dgn_lane.o_rd_ready` 75 % | 25 % |
| Time base record to the tick ready | `dgn_timebase.o_rec_valid` 35 %, `dgn_host.o_tb_rec_ready` 55 %, `dgn_timebase.o_tick_ready` 75 % | 25 % |
| Error record to the tick ready | `dgn_sched.o_err_valid` 35 %, `dgn_host.o_tb_rec_ready` 55 %, `dgn_timebase.o_tick_ready` 75 % | 25 % |
| Either record to the error ready | `o_rec_valid` or `o_err_valid` 35 %, `dgn_host.o_err_rec_ready` 55 % | 45 % |
| Record cancel to the detector | Cancel register 35 %, `dgn_host.o_acq_rec_ready` 55 %, record merge 85 % | 15 % |
| Source select to the playback ready | `dgn_host.o_source` 35 %, `dgn_fe.o_pb_ready` 55 %, reset gate 60 % | 40 % (board) |
| Kill to the forward request ready | `dgn_acq_regs.o_kill` 40 %, `dgn_acq_in.o_fwd_req_ready` 60 % | 40 % |
| Job, kill, dwells or search issue to a verification mark | `dgn_acq_regs.o_job` or `o_kill`, dwell register or `dgn_fft.o_search_issued` 40 %, `dgn_acq_in.o_verify_mark_valid` 70 % | 30 % |
| Mark room to a verification mark | Mark queue 55 %, `dgn_acq_in.o_verify_mark_valid` 70 % | 30 % |
| Write block to a verification mark index | `dgn_ring.o_wblock` 40 %, `dgn_acq_in.o_verify_mark_sidx` 60 % | 40 % |
| Pass descriptor to the pass ready | `dgn_fft.o_pass_desc` 40 %, `dgn_det.o_pass_ready` 60 % | 40 % |
| Kill to the engine's done | `dgn_acq_regs.o_kill` 40 %, `dgn_det.o_cand_valid` 60 %, `dgn_fft.o_done` 75 % | 25 % |
| Kill to the acquisition interrupt | `dgn_acq_regs.o_kill` 40 %, `dgn_fft.o_pass_valid` 55 %, `dgn_det.o_idle` 70 %, `dgn_acq_regs.o_irq_event` 80 % | 20 % |
| Kill to the record registers | `dgn_acq_regs.o_kill` 40 %, `dgn_fft.o_pass_valid` 55 %, `dgn_det.o_idle` 70 %, `dgn_acq_regs.o_job_end` 80 % | 20 % |
| Kill to the record merge's take | `dgn_acq_regs.o_kill` 40 %, `dgn_fft.o_pass_valid` 55 %, `dgn_det.o_idle` 70 %, `dgn_acq_regs.o_job_end` 80 %, record merge 85 % | 15 % |
| Kill to the detector's record | `dgn_acq_regs.o_kill` 40 %, `dgn_det.o_rec_valid` 60 % | 40 % |
| Kill to the engine's readies | `dgn_acq_regs.o_kill` 40 %, `o_cand_ready`, `o_fwd_ready` or `o_fwd_req_valid` of `dgn_fft` 55 % | 45 % |
| Write block to the acquisition interrupt | `dgn_ring.o_wblock` 40 %, `dgn_acq_regs.o_irq_event` 80 % | 20 % |

The take signal of the acquisition wrapper's record merge takes no record
in the clock of a job end, so `o_job_end` (80 %) reaches the detector's
`i_rec_ready` and the acquisition registers' `i_err_ready` through one gate
of the merge. Both inputs arrive at 85 %, which leaves the merge 5 % after
`o_job_end` and 30 % after `dgn_host.o_acq_rec_ready`.

After synthesis every feedthrough that was timed fits its budget, so no
chain needs a register in the RTL. The smallest budget of a
feedthrough is 10 % (305.5 ps, from `i_det_idle` to both outputs of the
acquisition registers), and the worst slack of a feedthrough after
synthesis is 153.6 ps (`i_verify_mark_room` to `o_verify_mark_valid` of the
acquisition input).

The budgets of the gates between units in the top level are given in the
next table. These gates are timed only by `make synth` of the whole design.

| Top-level logic | From | To | Budget |
|-----------------|------|----|-------:|
| Control broadcast fork, valid | `dgn_sched.o_chctl_valid` (40 %) | `i_chctl_valid` of the lock unit and the loop processor (45 %) | 5 % |
| Control broadcast fork, ready | `dgn_lock.o_chctl_ready` (70 %), `dgn_loop.o_chctl_ready` (50 %) | `dgn_sched.i_chctl_ready` (75 %) | 5 % |
| Release point | `dgn_sched.o_release` and `dgn_acq_in.o_hold_*` (45 %) | `dgn_ring.i_release` (55 %) | 10 % |
| Code memory arbiter, request | `o_cm_req` and `o_cm_addr` of the lock unit and the acquisition input (45 %) | `dgn_codemem.i_aux_*` (55 %) | 10 % |
| Code memory arbiter, read data | `dgn_codemem.o_aux_*` (45 %) | `i_cm_rvalid` and `i_cm_rdata` of both (55 %) | 10 % |
| Reset gates of the top's handshake outputs | `o_pb_ready`, `o_axil_*ready`, `o_axi_awvalid`, `o_axi_wvalid` of the units (55 %) | Top port (60 %) | 5 % |
| Acquisition mark queues | `dgn_acq_in.o_verify_mark_valid` (70 %), `o_verify_mark_sidx` (60 %) | Queue register | 30 % and 40 % |
| Acquisition record cancel | Register | `dgn_host.i_acq_rec_cancel` (35 %) | 35 % |
| Acquisition record merge | `dgn_host.o_acq_rec_ready` (55 %) | `dgn_det.i_rec_ready` and `dgn_acq_regs.i_err_ready` (85 %) | 30 % |
| Acquisition record merge, job end | `dgn_acq_regs.o_job_end` (80 %) | `dgn_det.i_rec_ready` and `dgn_acq_regs.i_err_ready` (85 %) | 5 % |
| Acquisition record registers | `dgn_acq_regs.o_job_end` (80 %) | Record and cancel registers | 20 % |

What the budgets do not cover is listed below. The assembled design is not
laid out whole, so none of it is timed after placement.

- The wires and buffers of the top level between two units' pins. Each
  budget ends at the unit's own port.
- The skew between the clock trees of two units. Each unit's port delays
  move with its own tree (section 5), not with the tree of the unit on the
  other side.
- The top's reset tree, whose 5 % is assumed.
- The gates of the top level in the table above, which are timed only by
  `make synth`, before placement and with the unit netlists of its run. Its
  last run is of 1333d62, before these budgets.
- The paths from the reset ports of every unit that has no layout with
  these budgets, because timing after synthesis leaves them out.
- The FFT engine's budgets, which no run has timed.

## 3 RAM macros

`dgn_ram_sp` and `dgn_ram_1r1w` keep arrays of up to 4,096 bits in flops.
A larger array is tiled onto one type of ASAP7 macro, rows splitting the
depth and columns the width. The type is the one with the smallest total
cost, where the cost of a macro is its LEF footprint grown by the 2 um
placement halo on every side. Data bits above the wrapper width are tied to
zero, and the row of a read is registered with the access to select the
output. Single-port wrappers use the `fakeram7` macros and one-read one-write
wrappers use the `fakeregfile` macros with the write mask tied high.

The macros that can be chosen are listed in the table below.

| Macro                | Words x bits | Footprint (um)  | Cost (um2) |
|----------------------|--------------|-----------------|------------|
| `fakeram7_64x256`    | 64 x 256     | 33.25 x 46.80   | 1,892.3    |
| `fakeram7_128x64`    | 128 x 64     | 16.72 x 21.60   | 530.4      |
| `fakeram7_256x32`    | 256 x 32     | 8.36 x 42.00    | 568.6      |
| `fakeram7_256x256`   | 256 x 256    | 33.25 x 84.00   | 3,278.0    |
| `fakeram7_2048x39`   | 2048 x 39    | 20.33 x 166.60  | 4,150.7    |
| `fakeregfile_32x46`  | 32 x 46      | 6.08 x 16.80    | 209.7      |
| `fakeregfile_64x64`  | 64 x 64      | 8.36 x 28.00    | 395.5      |
| `fakeregfile_128x64` | 128 x 64     | 8.36 x 33.60    | 464.7      |

The rule gives the mappings below for the sizes checked by the
`common_ram_macro` test and for three arrays of the package geometry. These
are a row of a sample ring bank (256 words of one 512-bit ring word), the
last row of a bank (the 48 words of `RING_WORDS` above ten full rows) and
the 16,384 64-bit words of the code memory.

| Wrapper        | Words x bits | Macro                | Rows x columns |
|----------------|--------------|----------------------|----------------|
| `dgn_ram_sp`   | 256 x 512    | `fakeram7_256x256`   | 1 x 2          |
| `dgn_ram_sp`   | 48 x 512     | `fakeram7_64x256`    | 1 x 2          |
| `dgn_ram_sp`   | 16384 x 64   | `fakeram7_2048x39`   | 8 x 2          |
| `dgn_ram_sp`   | 300 x 70     | `fakeram7_128x64`    | 3 x 2          |
| `dgn_ram_sp`   | 3000 x 39    | `fakeram7_2048x39`   | 2 x 1          |
| `dgn_ram_sp`   | 256 x 30     | `fakeram7_256x32`    | 1 x 1          |
| `dgn_ram_sp`   | 200 x 500    | `fakeram7_256x256`   | 1 x 2          |
| `dgn_ram_sp`   | 64 x 250     | `fakeram7_64x256`    | 1 x 1          |
| `dgn_ram_1r1w` | 100 x 50     | `fakeregfile_128x64` | 1 x 1          |
| `dgn_ram_1r1w` | 40 x 200     | `fakeregfile_64x64`  | 1 x 4          |
| `dgn_ram_1r1w` | 30 x 150     | `fakeregfile_32x46`  | 1 x 4          |

The flow reads the macros as black boxes from their Liberty views. The
project's own simulation models of the same macros are in
`rtl/common/asap7/` (file list `rtl/common/asap7/models.f`) and are used only
by the macro build of the RAM test and by gate-level simulation. They define
the behaviour that the wrappers document: a read returns the old word when
the same address is written in that clock, and read data holds while the
macro is not enabled. The platform's own Verilog views are not used, because
they corrupt the array on unknown inputs and model writes as an OR with the
old contents.

## 4 Synthesis results

The cell counts and slacks below were measured before placement, with the
make target named in each row and the default parameters of every unit.
Cells are counted as in the flow's statistics, with the hierarchy kept above
1,000 gate equivalents, so a block that is flattened into its parent is
counted there. Macros are one cell each. Slack is the worst setup slack of
`core_clk` with the reset paths left out, as described in the flow section.
Each row names the commit of the RTL on which it was measured. Between
fe14fef and 1333d62 the RTL changed only in the clear handshake of the clock
domain crossings, which the front end and the 1PPS block use, and in the
scheduler's command engine, so the rows of fe14fef hold for the current
design of that time. Every unit of the default build but those two gave the
same cell count and slack on fe14fef as in its previous run. On 89f188e the
scheduler was synthesized again, after the START range checks were added to
its command engine, and on 5bb4e3f the loop processor, after the unused
addend pipeline of its multiplier was removed, and the lock unit, after its
counter clamp and resets. On 937678f the host interface was synthesized
again, with the AXI4-Lite start logic, R_STATUS.IDLE, the cancelled
acquisition record and the VERSION register that its earlier row lacked.
On 74c3936 the lock unit was synthesized again, after its queue of deferred
events and the resets of its request flags were added, and the scheduler,
after the code memory bound was added to its START checks. Since their rows
were measured, the RTL of the acquisition input (one reset) and the loop
processor (resets of seven request flags) has changed, so their rows are of
the earlier commits named in them and were not measured on the current
design.

On e808a13 the scheduler was synthesized again, after START gained the
flag that puts a channel in the set of a tick arriving between its tick
read and its activation. Its worst path runs from `i_cmd` to `o_wb_ready`,
port to port.

On 729e80b the time base was synthesized again, after it gained a bit per
channel for a tick latch on its way and the hold of a stopped channel's
oldest tick. The event queue gained two tick push outputs in the same
commit, and its rows from 0cedf69 on include them.

The time base, code memory, front end, event queue, host interface, lock
unit, loop processor and sample ring were also synthesized on 083af75, the
RTL before the changes above, for the gate-level runs of section 5.4, each
in 46 s to 4 min 55 s. The time base, code memory, front end, loop
processor and sample ring gave the cell counts and slacks of their earlier
rows, and the lock unit 67,533 cells with 146.6 ps of slack at WC. The
event queue grew by 796 cells and misses setup at WC by 302.8 ps, on the
path from `i_ev_valid` to `o_ev_ready`, which passes through the queue from
port to port and so carries both 40 % port budgets. Of its sources only the
FIFO has changed since fe14fef, which no longer reads its store while reset
is asserted (7c77bb7).

The cause was in the event queue. Its lane was chosen in the same clock from
`i_ev_valid`, so `o_ev_ready` and the select of the 715-bit 4-to-1 write
multiplexer both depended on the lane valids. On 083af75 synthesis formed
`o_ev_ready` from the FIFO's push net, which drives the write enables of the
16 macros from one unbuffered inverter (83 fF, 547 ps at WC). The FIFO
change altered only the read enable, and with it the mapping, which gave the
multiplexer and its select buffers from 2,699 to 5,083 cells on fe14fef,
083af75 and 0cedf69. From 3a128df the lane is chosen a clock ahead and held
one-hot in a register, so `o_ev_ready` depends only on registers and on the
reset port, and the multiplexer is selected from that register. A lane that
raises valid while another lane is chosen can be taken one clock later at
the earliest. The worst path of the queue is now from the event data of a
lane to `o_tick_push_channel`.

| Unit | Cells | Slack WC (ps) | Slack BC (ps) | Commit | Make target |
|------|------:|--------------:|--------------:|--------|-------------|
| Correlator lane (one of four) | 75,601 | 401.9 | 508.9 | fe14fef | `make synth-unit UNIT=lane` |
| Scheduler, before the area cut | 170,848 | 408.9 | 512.9 | c6a59cf | `make synth-unit UNIT=sched` |
| Scheduler, before the START range checks | 139,156 | 195.6 | 411.2 | 1333d62 | `make synth-unit UNIT=sched` |
| Scheduler, before the code memory bound | 147,920 | 192.3 | 407.4 | 89f188e | `make synth-unit UNIT=sched` |
| Scheduler, before the START tick flag | 151,251 | 175.0 | 398.9 | 74c3936 | `make synth-unit UNIT=sched` |
| Scheduler | 151,692 | 324.0 | 471.7 | e808a13 | `make synth-unit UNIT=sched` |
| Sample ring, before the area cut | 108,488 | 966.3 | 1,446.1 | c6a59cf | `make synth-unit UNIT=ring` |
| Sample ring | 64,103 | 439.5 | 1,260.1 | fe14fef | `make synth-unit UNIT=ring` |
| Code memory | 1,407 | 1,463.0 | 1,543.1 | fe14fef | `make synth-unit UNIT=codemem` |
| Event queue, before the registered lane choice | 4,287 | 273.4 | 449.1 | fe14fef | `make synth-unit UNIT=evq` |
| Event queue, before the registered lane choice | 5,083 | -302.8 | 240.8 | 083af75 | `make synth-unit UNIT=evq` |
| Event queue, before the registered lane choice | 2,699 | 196.2 | 414.7 | 0cedf69 | `make synth-unit UNIT=evq` |
| Event queue | 1,937 | 459.2 | 541.2 | 3a128df | `make synth-unit UNIT=evq` |
| Front end | 33,705 | 516.4 | 564.4 | 995d58f | `make synth-unit UNIT=fe` |
| Time base, before the hold of a stopped channel's tick | 23,405 | 496.5 | 555.2 | fe14fef | `make synth-unit UNIT=timebase` |
| Time base | 25,724 | 515.5 | 566.4 | 729e80b | `make synth-unit UNIT=timebase` |
| Lock unit, before the deferred events | 68,443 | 150.1 | 387.4 | 5bb4e3f | `make synth-unit UNIT=lock` |
| Lock unit | 71,162 | 125.9 | 379.3 | 74c3936 | `make synth-unit UNIT=lock` |
| Loop processor | 83,396 | 559.0 | 585.8 | 5bb4e3f | `make synth-unit UNIT=loop` |
| Host interface | 44,452 | 369.5 | 493.4 | 937678f | `make synth-unit UNIT=host` |
| Acquisition input, before the streamed groups | 85,612 | 224.6 | 418.7 | c6a59cf | `make synth-unit UNIT=acq_in` |
| Acquisition input | 85,544 | 215.2 | 420.1 | fe14fef | `make synth-unit UNIT=acq_in` |
| FFT engine, both pipelines, before the three-multiply twiddle products | 703,569 | 343.5 | 481.1 | 3bc5468 | `make synth-unit UNIT=fft` |
| FFT engine, both pipelines | 678,550 | 335.2 | 488.7 | fe14fef | `make synth-unit UNIT=fft` |
| FFT pipeline, forward, before the three-multiply twiddle products | 301,466 | 1,445.4 | 1,649.2 | 4f17e87 | `make synth-unit UNIT=fft_pipe` |
| Detector, before the streamed groups | 93,088 | 211.8 | 423.1 | c6a59cf | `make synth-unit UNIT=det` |
| Detector | 100,909 | 310.5 | 463.5 | fe14fef | `make synth-unit UNIT=det` |
| Whole default build (`dgn_top`), before the lane trim and the three-multiply twiddle products | 1,842,039 | 721.5 | 1,618.4 | 3bc5468 | `make synth` |
| Whole default build (`dgn_top`) | 1,675,047 | 698.0 | 1,618.4 | 1333d62 | `make synth` |

The rows above were measured with 40 % budgets on every unit port. The
units were synthesized again with the budgets of section 2.1, with the
results in the next table. The budgets of these units and their RTL are the
same on c202f3c, 9bcf064 and 40f0b5b, and the time base was also run on the
RTL of 6e6b768, which its layout uses. The FFT engine was not run with the
new budgets. The cell counts equal those of the rows above where the RTL is
the same. The RTL of the time base, the acquisition input and the loop
processor has changed since their rows of 40f0b5b. The rows of 9251371 give
the units whose RTL or budgets changed since, with the budgets of
`syn/constraint.sdc` on that commit. Every run reported no unconstrained
endpoint or port.

| Unit | Cells | Slack WC (ps) | Slack BC (ps) | Worst path at WC | Commit | Make target |
|------|------:|--------------:|--------------:|------------------|--------|-------------|
| Correlator lane | 75,601 | 401.9 | 508.9 | `i_rd_valid` to `o_rd_ready` | 40f0b5b | `make synth-unit UNIT=lane` |
| Scheduler | 151,692 | 223.2 | 369.2 | `i_tick_period` to the command engine's tick index | 40f0b5b | `make synth-unit UNIT=sched` |
| Sample ring | 64,103 | 134.0 | 683.6 | `i_stream_start_pulse` to a macro enable | 40f0b5b | `make synth-unit UNIT=ring` |
| Code memory | 1,407 | 1,043.5 | 1,102.1 | Macro read data to `o_aux_rdata` | 40f0b5b | `make synth-unit UNIT=codemem` |
| Event queue | 1,937 | 111.6 | 390.4 | `i_ev_ready` to the FIFO level | 40f0b5b | `make synth-unit UNIT=evq` |
| Front end | 33,705 | 516.4 | 564.4 | `i_source` to `o_pb_ready` | 40f0b5b | `make synth-unit UNIT=fe` |
| Time base | 26,720 | 424.1 | 519.5 | `i_rec_ready` to `o_tick_ready` | 40f0b5b | `make synth-unit UNIT=timebase` |
| Time base, RTL of 6e6b768 | 27,221 | 517.3 | 567.9 | `i_rec_ready` to `o_tick_ready` | 40f0b5b | `make synth-unit UNIT=timebase RTL_ROOT=<rtl of 6e6b768>` |
| Lock unit | 71,162 | 354.7 | 542.9 | `i_chctl` to `o_chctl_ready` | 40f0b5b | `make synth-unit UNIT=lock` |
| Loop processor | 82,709 | 559.0 | 585.8 | `i_chctl_valid` to `o_dump_ready` | 40f0b5b | `make synth-unit UNIT=loop` |
| Host interface | 44,452 | 369.5 | 493.4 | `i_err_rec_valid` to `o_err_rec_ready` | 40f0b5b | `make synth-unit UNIT=host` |
| Acquisition input | 85,175 | 153.6 | 315.8 | `i_verify_mark_room` to `o_verify_mark_valid` | 40f0b5b | `make synth-unit UNIT=acq_in` |
| Detector | 100,909 | 264.4 | 372.2 | `i_pass_valid` to `o_idle` | 40f0b5b | `make synth-unit UNIT=det` |
| Scheduler | 184,122 | 252.9 | 364.3 | `i_wb` to the context RAM address | 9251371 | `make synth-unit UNIT=sched` |
| Lock unit | 81,116 | 569.1 | 596.3 | `i_chctl` to `o_chctl_ready` | 9251371 | `make synth-unit UNIT=lock` |
| Loop processor | 82,760 | 559.0 | 585.8 | `i_chctl_valid` to `o_dump_ready` | 9251371 | `make synth-unit UNIT=loop` |
| Front end | 33,361 | 510.4 | 561.6 | `i_source` to `o_pb_ready` | 9251371 | `make synth-unit UNIT=fe` |
| Time base | 27,221 | 504.8 | 562.4 | Next tick number register to `o_next_tick_num` | 9251371 | `make synth-unit UNIT=timebase` |

The ring and the event queue lost the most, because an input that arrived
at 40 % now arrives at 50 % (the ring's `i_stream_start_pulse`) or at 75 %
(the queue's `i_ev_ready`, after the lock unit's feedthrough). The front end
also meets the sample clock with 6,000.9 ps at WC and 6,059.7 ps at BC.

The front end also meets the sample clock, with 6,907.3 ps of slack at WC
and 7,130.6 ps at BC. In the whole default build the sample clock has
7,232.1 ps at WC and 7,286.0 ps at BC, on the 1PPS output.

The lane's worst path runs from `i_rd_valid` to `o_rd_ready`, because the
lane takes a ring word with the last beat that reads it. That path passes
through the lane from port to port and so carries both 40 % port budgets.
In the lane run the cells break down as shown in the next table.

| Block of the lane | Cells |
|-------------------|------:|
| Accumulators, event staging and event FIFO (`u_accum`) | 21,510 |
| Code generator, two sets of two components (`u_codegen`) | 21,297 |
| NCO and count registers, beat issue (`u_issue`) | 10,040 |
| Replica signs and beat sums (`u_sum`) | 6,966 |
| Carrier wipe-off and tap chips (`u_tap`) | 5,676 |
| Set control, dispatch registers, write-back (`dgn_lane`) | 5,675 |
| Per-sample phases and event snapshots (`u_samp`) | 4,437 |

Of the accumulator block, 8,540 cells are the three-entry event FIFO, whose
entries of 562 bits stay in flops because the FIFO holds less than the
4,096 bits at which the RAM wrapper moves to a macro. The lane has 8,771
flops and a cell area of 9,870 um2, against 12,835 flops and 12,903 um2 at
95,732 cells. The same target gave 116,010 cells at first. Since the run
of 95,732 cells the next-beat NCO logic is shared by the two sets, the first
load stage reads the dispatch record in the clock of the take instead of a
copy, and ring words are read in place at the ring reader's queue head. Events
are queued with their sample offset in the block, a tick keeps its number
and chip in the sum bits it does not use, and the staged record holds the
fourth event, so the FIFO has three entries. Each tap sum is closed and
continued by one adder, only the subcarrier product bits that the tap
offsets reach are carried, and the code generator keeps the code length
and the window base chip once per set. A block whose source did not change
has come out of separate runs up to 1,703 cells apart (replica signs and
beat sums), so single blocks compare only roughly between runs.

On fe14fef every unit of the default build was synthesized again, four at a
time on six cores, and the front end once more after the change of its clear
handshake. The runs took from 110 s (code memory) to 2 hours 6 minutes (FFT
engine). The FFT engine, now with the three-multiply twiddle products in
both pipelines, has 678,550 cells, of which the forward pipeline holds
289,991 and the inverse pipeline 291,441, and its worst path runs from
`i_kill` into the pass sequencer. The scheduler's command engine now clears
the tick number of a start with ticks disabled, and the scheduler came out
2,081 cells larger with 26.8 ps less slack at WC than in its run before that
change. Before the streamed capture the acquisition input was 82,480 cells
with 8.7 ps at WC, on a path of 14 cells from the ring's write block
(`i_wblock`) to the release hold (`o_hold_block`). That hold is now
registered, and the worst path of the unit runs from the job registers
(`i_job`) to `o_fwd_req_ready`. The front end, lock unit, loop processor and
host interface have grown since the tracking units were first timed. The
worst paths of the lock unit, the acquisition input and the detector run
from an input port to an output port without a register, so they are set by
the two 40 % port budgets. In the lock unit, `i_chctl` reaches `o_ev_ready`
through 11 cells. With the streamed groups the detector's worst path runs
from `i_kill` to `o_rec_valid`, and the acquisition input's from `i_dwells`
to `o_verify_mark_valid`. The detector grew by 7,821 cells with the groups,
and its blocks were not compared with the earlier run. Before the groups,
its worst path between registers was in the threshold multiplier of
`u_result`, with 672.5 ps at WC. In the whole design these paths join paths
of the neighbouring units. Before the three-multiply products, the forward
pipeline's worst path started at `i_advance`, and its six twiddle stages
held 208,205 of its cells.

The whole default build was timed by `make synth` on 1333d62 from the unit
netlists above, so its cell count is their sum with four lanes, plus
43,605 cells of the top level, the acquisition wrapper with its registers
(39,136 cells) and the 1PPS block (2,829 cells). The host interface in that
run is the netlist of fe14fef, 155 cells larger than the one of f54716c,
whose record writer keeps the write-back of a halted ring. Its worst path at
WC, with 698.0 ps of slack, runs between registers of the FFT engine's write
stage (`u_acq.u_fft.u_wr`), and at BC from `i_axi_awready` into the
write-back state of the host's first ring. No path between units was worse
than the worst path inside a unit in that run, which has no placement and no
wires between units. Once the units were built, the
top-level steps and the timing of the whole design took 23 minutes on a
loaded machine.

### 4.1 Scheduler and sample ring

The scheduler and the sample ring were reduced in area without a change of
function, and both pass their unit tests after the change. The rows before
and after the change in the table above give the flow's figures. In the
scheduler runs the flow keeps four blocks besides the RAM wrappers (28
cells), whose cells are given in the next table.

| Block of the scheduler (flow) | Cells before | Cells after |
|-------------------------------|-------------:|------------:|
| Dispatch keys and tree, lane registers (`u_disp`) | 74,705 | 53,806 |
| Channel registers, write-back, RAM ports, errors (`dgn_sched`) | 73,568 | 60,694 |
| Release point (`u_release`) | 11,593 | 11,593 |
| Command engine (`u_cmd`) | 10,954 | 10,954 |

Within these blocks the cells were located with `make synth-lines
UNIT=sched`, which maps a unit onto the generic gates and flops of Yosys
without ABC and counts them by the ruled section of the source that made
them. These counts are not ASAP7 cells. They are given in the next table
for the commit before and after the change.

| Block of the scheduler | Gates before | Gates after |
|------------------------|-------------:|------------:|
| Dispatch keys, the lag `W - b` of every channel (`dgn_sched_disp`) | 33,884 | 9,560 |
| Channel registers and their update (`dgn_sched`) | 32,719 | 18,869 |
| Release point sweep (`dgn_sched_release`) | 7,531 | 7,531 |
| Dispatch decision, context read and record formation | 6,633 | 6,633 |
| Lane dispatch registers, four records of 1,415 bits | 5,610 | 5,610 |
| Command engine (`dgn_sched_cmd`) | 5,690 | 5,691 |
| Oldest-block selection tree (`dgn_sched_pick`) | 5,486 | 5,486 |
| Write-back | 4,173 | 3,172 |
| Error records, loop results, RAM ports and the rest | 12,775 | 12,739 |
| Total | 114,501 | 75,291 |

Before the change the keys of the selection tree were formed in every clock
for every channel, by a select of its stream's write block and a subtracter
of 38 bits, which held 29 % of the gates. The keys are now formed by a sweep
of eight channels a clock against a copy of W taken at the start of the
sweep. All 64 keys are published together after the eighth step, so the
tree still compares lags of one instant. A channel whose next block is
written after its key was read stays out of the tree until a later sweep
has read it again. A key is therefore up to 17 clocks old at the tree
instead of one, which can delay a dispatch only while no other channel is
ready, and the check of the winner against the live flags and the current W
is unchanged.
The next block has a single write port, because a START takes the context
RAM and so never meets a write-back commit in one clock. The next blocks,
the lengths and the pending deltas have no reset, because each is read only
for a started channel or a valid slot. The granted lane holds its
write-back until the commit, so the record is read in place instead of
being copied into a register of 1,092 bits. The readback words keep their
register, because forming them from the context RAM data in the clock of
`o_rb_valid` left -328.8 ps at WC on the path from `i_cmd` through the
channel select to `o_rb_words`.

The sample ring's banks were each one RAM wrapper, whose select of eleven
macro rows of 512 bits was followed in each of the five read ports by a
select of the four banks. Only one read reaches the banks in a clock, so
every bank is now built from rows of 256 words with their own wrappers, and
the read data of the 44 rows is selected once for all ports by a registered
one-hot AND-OR. The last row of a bank holds 48 words and is tiled onto two
`fakeram7_64x256` instead of two `fakeram7_256x256`, which lowers the macro
cost of the ring by 11,085.6 um2. The writer shifts samples into its packed
word instead of writing each at its index. The flow's cells of the ring
are given in the next table.

| Block of the sample ring (flow) | Cells before | Cells after |
|---------------------------------|-------------:|------------:|
| RAM wrappers, four banks with their row select before, 44 rows after | 41,408 | 88 |
| Rows, shared read select and bank ports (`dgn_ring`) | 260 | 16,264 |
| Read ports, five (`dgn_ring_reader`) | 49,585 | 30,855 |
| Writers, four (`dgn_ring_writer`) | 17,235 | 16,896 |
| Total | 108,488 | 64,103 |

The row select maps mostly onto AO22, AO221 and OR4 cells. It takes more generic
gates than the trees of multiplexers it replaces (`make synth-lines
UNIT=ring` gives 67,686 gates after the change and 59,812 before), so the
generic counts do not rank the two designs of the ring.

## 5 Place and route

`make pnr` lays out the design unit by unit. The default build has
1,675,047 cells (section 4), far past the 40,000 cells beyond which the
requirement allows a design to be laid out at reduced sizes or unit by unit,
and the flow's macro placer found no placement for the FFT engine's banks in
a run of the whole top. Every unit of `PNR_UNITS` in the Makefile is taken
in turn through the whole flow, from its own synthesis to the final report,
with the one `syn/config.mk` and the one `syn/constraint.sdc`. The target
goes on past a unit that fails, names every failed unit at the end and then
fails. `make pnr UNIT=<unit>` lays out one unit, and `make pnr-step
UNIT=<unit> PNR_STEP=<step>` runs it up to `synth`, `floorplan`, `place`,
`cts` or `grt`, so that a later `make pnr` carries on from its results.

The units are those of the default build in section 1, with the time base's
1PPS block and the acquisition registers as units of their own. A unit past
40,000 cells in the default build is laid out at reduced size where its
build parameters make it smaller, with every parameter it has at its
smallest legal value (`PNR_PARAMS` in the Makefile, flow variant
`pnr_<unit>_reduced`). The lock unit, the loop processor and the
acquisition input are no smaller with their smallest parameters, and the
correlator lane has none, so they are laid out at full size (flow variant
`pnr_<unit>`). Their full-size timing is that of `make synth-unit` and
`make synth`. The sizes are given in the table below.

| Unit | Cells, default build | Layout parameters | Cells laid out |
|------|---------------------:|-------------------|---------------:|
| Event queue | 1,937 | Default | 1,937 |
| Code memory | 1,407 | Default | 1,407 |
| 1PPS block | 2,821 | Default | 2,821 |
| Time base | 27,221 | Default | 27,221 |
| Front end | 33,361 | Default | 33,361 |
| Acquisition registers | 34,441 | Default | 34,441 |
| Host interface | 44,582 | `CHANNELS 8 STREAMS 1 SAMPLE_BITS 2 FFT_MAX 1024` | 38,337 |
| Sample ring | 64,103 | `STREAMS 1 SAMPLE_BITS 2` | 23,179 |
| Scheduler | 184,122 | `CHANNELS 8 STREAMS 1` | 80,559 |
| Lock unit | 81,116 | Default (82,032 at `CHANNELS 8`) | 81,116 |
| Loop processor | 82,760 | Default (91,579 at `CHANNELS 8`) | 82,760 |
| Correlator lane | 75,601 | Default, no parameter | 75,886 |
| Acquisition input | 85,175 | Default (85,696 at the smallest sizes) | 86,022 |
| Detector | 100,909 | `FFT_MAX 1024` | 83,300 |
| FFT engine | 678,550 | `FFT_MAX 1024` | Not synthesized |

The cells laid out are those of the unit's synthesis in its layout run, and
those at other parameters come from `make synth-unit UNIT=<unit>
UNIT_PARAMS="<parameters>"`, both on 4a2ed3a. The counts of the default
build are those of section 4, apart from the host interface and the
acquisition registers, which are from `make synth-unit` on 4a2ed3a. The
code memory arbiter is not laid out
(section 5.3).

After the final report, `syn/pnr_sta.tcl` loads the routed design with the
parasitics extracted by the flow and writes the setup and hold slack at both
corners, the number of unrouted signal nets and the area.
`scripts/pnr_report.py` prints these with the unit's parameters, the DRC
count of detailed routing and the peak memory of the flow steps. The summary
fails on a missing report, key or log line, and the target fails on a
negative slack at either corner, a DRC violation, an unrouted net or an
unconstrained endpoint or port. The flow's own final report checks the power
grid and stops the target before the summary when a shape of it is
unconnected. Utilization is the area of the standard cells and macros over
the core area, without fill cells.

The ports of a unit face other units on the same clock tree, so
`syn/constraint.sdc` takes their delays from the clock at one of the unit's
own registers. Before clock tree synthesis this is the ideal edge, and after
it the port budgets move with the insertion delay of the unit's tree, so the
insertion delay does not become a hold requirement of every input.

### 5.1 Flow settings

Hold is repaired to 20 ps above zero (`HOLD_SLACK_MARGIN`), because the flow
repairs hold only up to global routing, with estimated parasitics, and
routed units missed hold at BC by a few picoseconds when it was repaired to
zero. Every registered output of a unit must hold its value for 5 % of the
period after the clock edge (section 2.1), 153 ps on the core clock and
611 ps on the sample clock, so a unit with many outputs takes thousands of
hold buffers. One call of the flow's repair left the 1PPS output 489 ps
short, so `syn/hold_repair.tcl` (the flow's hook after clock tree synthesis)
calls the hold repair again while hold is below the margin and the repair
still gains, with the buffer cap raised to the unit's instance count. The
acquisition registers, whose 3,798 registered outputs need more buffers than
the flow's own repair allows before it stops with an error, skip that repair
(`SKIP_CTS_REPAIR_TIMING`) and are repaired by the hook alone.

The memory of detailed routing grows with its threads, so `make pnr` runs
the flow on four threads at most unless `FLOW_JOBS` is given. The floorplan
settings of `syn/config.mk` that differ from the defaults (40 %
utilization, aspect ratio 1, macros placed by the flow's macro placer with
2 um halos) are given in the next table with their reasons.

| Unit | Setting | Reason |
|------|---------|--------|
| Event queue | Die 228.8 x 62 um, its 16 macros in one row with 7 um channels | 3,587 ports, and each macro's pin edge faces a channel with the cells of its slice. The core keeps the row on the M5 strap pitch with a strap pair in the strips east and west of it, which the power grid check needs |
| Code memory | Die 223 x 364 um, 16 macros in two rows of eight with 6 um channels and a 12 um row of cells between them | At 40 % its core was 368 um a side |
| Sample ring | Die 280 x 240 um, its 11 macros in two rows of six with 8 um channels | The macro placer left 1.1 um channels between macros that the power grid could not fill |
| Host interface | 20 % | 8,267 ports at full size, for which the die at 40 % had 6,072 pin positions |
| Acquisition registers | 20 % | 4,516 ports, 200 more than the positions at 40 %. At 30 % the hold repair placed about 2,200 buffers near the die edge, for which detailed placement found no room. At 20 % it adds about 11,500 |
| Scheduler | 14 % | 13,962 ports at reduced size, against 8,640 positions at 40 % |
| Lock unit | 30 %, 5 um macro halos | About 7,400 hold buffers at the write data of its 39 macros, for 113 of which detailed placement at 40 % found no site. At 30 % with 2 um halos the macro placer left a 1.1 um channel that the power grid could not fill |

`syn/macro_array.tcl` places the macros of a unit with an array setting at
the centre of the core, each with its pin edge to the west and the rows
below the middle mirrored, so that the read data pins face the middle. Every
slot of the array takes the largest macro of the unit.

### 5.2 Results

The results of the layouts of this release are given in the table below, as
printed by `scripts/pnr_report.py` for a unit that reached the final
report, and otherwise from the flow's report of the last step that
finished (worst setup slack of both corners, estimated parasitics). The
runs were made on 4a2ed3a and the flow settings that followed it, several
units at a time with `FLOW_JOBS=1` to `3` on one eight-core machine of
24 GiB. The event queue and the 1PPS block were run before the hold repair
hook and the floorplan settings of the lock unit, scheduler and acquisition
registers were added, and were not run again. Detailed routing took 5 to 9 GiB at two or three threads for the smaller
units and grew past 11 GiB within the first fifth of its first iteration
for the sample ring and the acquisition registers, and at most two such
runs fit beside the other steps, so the runs that stood longest without
progress were stopped to let the others finish. Those units are listed with
the figure of their last step.

| Unit | State | Setup WNS WC / BC (ps) | Hold WNS WC / BC (ps) | DRC | Peak memory (MiB) | Wall time |
|------|-------|-----------------------:|----------------------:|----:|------------------:|----------:|
| Event queue | Passed | 21.8 / 176.2 | 102.0 / 3.8 | 0 | 6,105 | 35 min |
| 1PPS block | Passed | 669.3 / 1,130.3 | 71.0 / 11.5 | 0 | 1,477 | 19 min |
| Time base | Passed | 151.9 / 419.8 | 90.8 / 9.6 | 0 | 9,348 | 5 h 58 min, on a loaded machine |
| Sample ring, reduced | Detailed routing stopped by the kernel for lack of memory at 14.0 GiB on two threads, at 20 % of its first iteration | | | | 14,028 | |
| Acquisition registers | Detailed routing stopped by the kernel for lack of memory at 14.3 GiB on two threads, at 20 % of its first iteration | | | | 14,322 | |
| Code memory | Stopped in the first iteration of detailed routing, at 70 % with 205 violations after 1 h 40 min and 8.4 GiB on two threads | | | | 8,445 | |
| Front end | Stopped in detailed routing. After global routing -19.1 ps, from `i_rst_n` to `o_pb_ready` (the reset gate, 10 % between 45 % and 55 %) | -19.1 (global routing) | | | | |
| Host interface, reduced | Failed in global routing on congestion (GRT-0116) at 20 % utilization | | | | | |
| Lock unit | Stopped at the start of detailed routing. After global routing 93.8 ps of setup slack | 93.8 (global routing) | | | | |
| Scheduler, reduced | Stopped in global routing. After clock tree synthesis -203.4 ps (TNS -799.8 ps), from `i_wb` to `o_wb_ready` (15 % between 40 % and 55 %) | -203.4 (clock tree) | | | | |
| Loop processor | Stopped in global routing. After clock tree synthesis 260.7 ps | 260.7 (clock tree) | | | | |
| Correlator lane | Stopped in global routing. After clock tree synthesis 19.8 ps | 19.8 (clock tree) | | | | |
| Acquisition input | Stopped in global routing. After clock tree synthesis -118.8 ps (TNS -235.2 ps), from `i_job` to `o_fwd_req_ready`, on the RTL before the registered job size | -118.8 (clock tree) | | | | |
| Detector, reduced | Stopped in global routing. After clock tree synthesis 30.0 ps | 30.0 (clock tree) | | | | |
| FFT engine, reduced | Not run | | | | | |

So `make pnr` fails on this release. Its plain run from a clean checkout was
not made: on the build machine it would take far longer than one working
day, most of it in detailed routing.

### 5.3 Parts not laid out

The gates of the top level between units (control broadcast fork, release
point, reset gates of the top's handshake outputs), the acquisition
wrapper's mark queues and record merge, and the code memory arbiter are not
laid out, and are timed only by `make synth` (section 2.1). The arbiter was
tried as a unit. Its outputs to the lock unit and the acquisition input are
formed from its owner register and the code memory's read valid, so the
same output must be held 173 ps after the edge at BC (5 % and the margin)
from the register and delivered within 10 % of the period at WC from the
input, and the hold repair at clock tree synthesis stopped at its buffer
cap with -39.8 ps left against the margin on `o_lock_rvalid`.

### 5.4 Gate-level simulation

The netlists of the flow are simulated without delays, so these runs check
function, not timing. No gate-level target builds a netlist. Each takes its
netlists from the results of `make synth-unit`, `make pnr` or `make synth`,
prints the netlist that every run uses, and fails when a synthesized netlist
is missing, naming the make target that writes it. None of them runs in CI.

A wrapper in `dv/gate/` takes the place of a unit's module around its
netlist, whose top module is renamed. The wrapper has the parameters of the
RTL and stops the run when they differ from those of the netlist, which are
the default build's. After reset it checks at every falling clock edge that
the unit's handshake outputs are known, and that the data of a valid output
is known.

#### 5.4.1 Unit netlists

`make gate-units` runs the unit tests of the units laid out by `make pnr` on
the synthesized netlist of `make synth-unit UNIT=<unit>` (`1_2_yosys.v`),
and on the routed netlist of `make pnr UNIT=<unit>` (`6_final.v`) where the
layout has left one. `make gate-<unit>` runs one unit. A routed netlist that
is missing is reported as not run, and with `GATE_ROUTED=required` it fails
the target.

Where Icarus Verilog reads the unit testbench, the netlist runs in Icarus
with the platform's RVT cell models, its empty models of the physical cells
and the macro models of section 3. Every flop and macro word starts unknown.
A test passes on its pass line with no failed check in its log. The check
counts that the time base tests print leave out the checks of the wrapper,
because Icarus Verilog 13 loses some increments of the shared counter, but
every failed check is printed and fails the test. The code memory and front
end testbenches are not read by Icarus, so they run in Verilator with the
cell models of `make gate-top` (section 5.4.3). Their flops start from the
random initial state of the unit tests, so these runs check the function of
the netlist but not its start from unknown values.

The table below gives the simulator of every unit with a layout.

| Unit | Testbench | Netlist runs | Reason |
|------|-----------|--------------|--------|
| Time base | `tb_timebase`, 10 tests | Icarus, unknown initial state | |
| Event queue | `tb_evq`, 1 test | Icarus, unknown initial state | |
| Code memory | `tb_codegen`, 4 tests, with the code generator's RTL | Verilator, random initial state | Icarus 13 has no associative arrays, which the testbench and its lane model package use |
| Front end | `tb_fe`, the 6 tests at 4 sample bits | Verilator, random initial state | Icarus 13 reads neither the unpacked structs nor the assignment patterns with member names of the testbench. The 2-bit tests need a netlist of that width |
| Host interface | `tb_host` | Not run | The testbench reads and forces signals inside the unit's RTL (ring state of the record writer, AXI4-Lite start logic, interrupt clear), which the netlist does not have. Icarus 13 also does not read its unpacked structs |

The record register of the time base has no reset, so `o_rec` is unknown
until the first record is written, while `o_rec_valid` is low. The wrapper
counts these cycles and does not fail on them. Clock buffers switch in zero
time, which is free of races only while every flop has the same number of
buffers on its clock. In the netlist after clock tree synthesis of the first
time base run, each of the 2,319 flops is four buffers from `i_clk`. The
clock trees of routed netlists are not counted in this way.

The results below were measured on 083af75 with `make gate-units`, which
took 3 min 0 s with the Verilator models already built. Every netlist was
the synthesized one, because no routed netlist was present, and every run
printed that its routed netlist was not run. The code memory tests ran with
seed 1. The routed time base netlist of the layout in section 5 passed the
nine time base tests of its time in an earlier run of `make gate-timebase`,
which took 6 min 16 s for both of its netlists. That netlist was not
present for these runs, and it predates the time base's two ports for tick
latches on their way and the test `stop_in_flight`, which the runs on
083af75 did not include either.

| Unit | Test | Simulator | Result on the synthesized netlist |
|------|------|-----------|-----------------------------------|
| Time base | `ticks`, `lags`, `late_start`, `stop`, `stream`, `stream_bound`, `fifth`, `random`, `reset`, `first_channel` | Icarus | Pass, all ten |
| Event queue | `evq`, 12,000 events | Icarus | Pass |
| Code memory | `lfsr`, `memory`, `wrap`, `save_restore` | Verilator | Pass, all four |
| Front end | `playback`, `rf`, `reset_pairs`, `blank`, `hist`, `strobes` | Verilator | Pass, all six |

#### 5.4.2 Whole design from unknown state

`make gate-reset` runs the netlist of `make synth` in Icarus, for the build
given by `FLOW_PARAMS` (`tb_top_gate`). Every flop and macro word starts
unknown. Both resets are asserted together for 16 sample clocks, twice the
eight of the specification, and then released. During the reset the ports
that the specification closes must be low. From the first clock after reset,
the testbench checks at every falling edge of the core clock that every
valid and ready output of both AXI ports, `o_pb_ready` and `o_irq` are
known, and at every falling edge of the sample clock that `o_pps` is known.
After 2,000 core clocks it reads the ID register (`REG_ID`, `DGN_REG_ID` in
the C header) and the PARAMS register over AXI4-Lite, and checks them
against `ID_VALUE` and the build parameters. The target fails on any
unknown output, a wrong value or a missing netlist.

The whole default build has no netlist on the build machine, because
`make synth` of the default build takes many processor hours. The smallest
build that is synthesized whole was therefore synthesized on 083af75 with
`make synth FLOW_PARAMS="CHANNELS 8 STREAMS 1 SAMPLE_BITS 2 FFT_MAX 1024"
FLOW_JOBS=2`. Yosys wrote its netlist of 2,483,368 cells after 1 hour 53
minutes, with 4,569 s of processor time and a peak of 4.8 GiB. The flow
steps after it peaked at 6.4 GiB, and the timing of that netlist was stopped
before its report to free memory, so the run has no slack figures. In all,
the target used 4,670 s of processor time.

`make gate-reset` did not pass on this netlist, because Icarus could not
hold it. The compiler (`ivl`) was stopped by the kernel for lack of memory
twice while elaborating the netlist, at 9.0 GiB and at 14.4 GiB resident,
beside a routing run of 8.6 GiB on the shared 24 GiB machine. The check of the
whole design from unknown state has therefore not been made. Whether Icarus
can hold this netlist on a machine of its own has not been tried.

In its place `make gate-reset-host` runs the synthesized host interface
netlist alone in Icarus (`tb_host_reset`), with every flop and macro word
unknown and the core reset asserted for 64 clocks. Every input is held at
zero. The wrapper of section 5.4.1 checks the handshake outputs and `o_irq`
at every falling edge after reset, the ports that the specification closes
must be low during the reset, and after 2,000 clocks an AXI4-Lite read of
`REG_ID` must return `ID_VALUE` with OKAY. It passed on 083af75 in 24 s. With
the reset left deasserted in a copy of the testbench, the wrapper failed on
unknown handshake outputs, as it must. The 1PPS output, the valid and ready
outputs of the other units and the PARAMS register are not checked by this
run.

#### 5.4.3 Netlists in the top level

`make gate-top` builds the default build in Verilator with the netlists of
the time base, event queue, code memory, front end and host interface in
place of their RTL, each the routed netlist where present and the
synthesized one otherwise. It runs `gate_channel` (`dv/top/dgn_tests_gate.cpp`),
which brings the design up, plays one GPS L1 C/A channel into the playback
port for 560,000 instants and checks its readbacks and every record against
the model, with at least two measurement records. The build is not part of
`make test`.

The platform's Verilog cell models are built from primitives that Verilator
does not read. The target therefore writes behavioural models with Yosys
(`read_liberty` and `write_verilog`) from the functions of the ASAP7 RVT
Liberty files into the build folder. Flops come out as clocked processes and
latches as level-sensitive ones. A probe in Verilator of `DFFHQx4`,
`DFFHQNx1`, `DHLx1`, `DLLx1` and `DFFASRHQNx1` from these models gave the
function of each cell. The only sequential cell in the synthesized netlists
of the five units is `DFFHQx4`. The clock gates have no Liberty function
and are left out, so a netlist that uses one fails to elaborate. The
cross-unit checker is bound as in the other top-level builds, because it
reads only the scheduler's internals. The command queue checker binds into
the host interface's RTL and so has no instance in this build.

`make gate-top` was run on 083af75 with `JOBS=2` on a loaded machine and
passed. Every unit took its synthesized netlist. The test ran for 587,035
core clocks and saw two measurement, two marker and three symbol records,
all matching the model. The target took 19 min 7 s, of which Verilator took
10 min 6 s to convert the design and the run about 1.5 min, with a peak of
2.5 GiB.

Only the five units above are swapped in. A build that also took the
netlists of the lock unit, loop processor and sample ring (215,032 more
cells) was stopped after 40 minutes in Verilator's conversion on the loaded
machine, before it had compiled, so it gave no result. The correlator lanes,
scheduler, acquisition input, FFT engine and detector keep their RTL and
were not synthesized for this target. The FFT engine alone took 2 hours 6
minutes to synthesize (section 4), and the cross-unit checker reads signals
inside the scheduler. The acquisition wrapper with its registers, the 1PPS
block and the code memory arbiter are synthesized only with the top level,
so they have no netlist of their own.

## 6 Limits

The macro Liberty files give times in nanoseconds while the standard cells
use picoseconds. The flow reads the same macro Liberty file once per corner,
which it reports as a duplicate library. Designs past 40,000 cells take
hours to place and route, so `make pnr` lays the design out unit by
unit (section 5). Slack before placement has no wire load and no buffering, so
it is optimistic for short nets and pessimistic for nets of high fanout.
