# Didsbury-GNSS ASAP7 implementation

## 1 Flow

`make synth` and `make pnr` run the stock OpenROAD flow found in
`$FLOW_HOME` on `dgn_top`, with the settings in `syn/config.mk` and the
constraints in `syn/constraint.sdc`. The sources are the files of `rtl/dgn.f`,
read through the slang front end with `DGN_ASAP7_MACROS` defined, so RAM
wrappers above 4,096 bits become macro arrays. `make synth` stops after
synthesis and `make pnr` runs to the final report. Neither target runs in CI.

The build parameters of the top are set by `FLOW_PARAMS` as name and value
pairs, for example `make pnr FLOW_PARAMS="CHANNELS 8 STREAMS 1"`. An empty
value gives the default build. Each parameter set has its own flow variant,
and all results are written below `build/syn/` in the usual flow layout
(`logs`, `reports`, `results`, `objects`, then `asap7/dgn/<variant>`).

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
of its domain, as given in the table below. The sample domain holds
`i_srst_n`, the `i_rf_*` ports and `o_pps`, and every other port belongs to
the core clock. A negative minimum output delay is a hold requirement after
the edge.

| Direction | Maximum delay      | Minimum delay        |
|-----------|--------------------|----------------------|
| Input     | 40 % of the period | 5 % of the period    |
| Output    | 40 % of the period | -5 % of the period   |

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
`common_ram_macro` test and for two arrays of the package geometry,
`RING_WORDS` words of one 512-bit ring word and the 16,384 64-bit words of
the code memory.

| Wrapper        | Words x bits | Macro                | Rows x columns |
|----------------|--------------|----------------------|----------------|
| `dgn_ram_sp`   | 2608 x 512   | `fakeram7_256x256`   | 11 x 2         |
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

## 4 Limits

The macro Liberty files give times in nanoseconds while the standard cells
use picoseconds. The flow reads the same macro Liberty file once per corner,
which it reports as a duplicate library. Designs past 40,000 cells take
hours to place and route, so `make pnr` is then run with reduced parameters
through `FLOW_PARAMS`.
