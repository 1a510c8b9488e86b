# abate-feed

`feed_ctrl` is a SystemVerilog IP block for a pond-control chip. It switches
eight electric fish feeders on a time-of-day schedule and, in fuzzy mode,
sizes each feed from water temperature and dissolved oxygen with fixed-point
inference in hardware. Bad sensor data is flagged and replaced by a safe feed
percentage; no output is ever undefined.

- AXI4-Lite registers: schedule table (256 entries), sensor calibration and
  checks, fuzzy sets and rule base (staged, committed atomically), outputs.
- AXI4-Stream input of ADC samples, `tuser` tagging the channel.
- Eight feeder enables `o_feed_en[7:0]`, level interrupt `o_irq`.
- Three asynchronous clock domains: core (bus and inference) 400 MHz, sample
  stream 100 MHz, timebase 50 MHz (ASAP7); each can be reset while the others
  run.

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

## Layout

| Path | Content |
|---|---|
| `rtl/` | RTL, one module per file; `rtl/feed_ctrl.f` is the file list (simulation and synthesis; `SYNTHESIS` selects the RAM macro) |
| `doc/` | specification |
| `tests/unit/<unit>/`, `tests/top/<test>/` | testbenches (`tb_<name>.sv`, `files.f`) |
| `tests/bfm/` | bus-functional models and monitors (modules with tasks) |
| `tests/model/` | NumPy fixed-point reference model and the vector generator |
| `tests/cases/` | vectors written by `tests/model/gen_cases.py` (generated, committed) |
| `flow/` | SDC, OpenROAD-flow-scripts settings, Yosys elaboration script |

## Build and test

Requirements: Verilator 5.052, Icarus Verilog 13, slang, Verible, Yosys with
`read_slang`, Python 3 with NumPy, OpenROAD-flow-scripts (for the ASAP7 RAM
macro model and `make pnr`; `FLOW_HOME`, default `/opt/orfs/flow`).

The test command (what CI runs, through `.ci/run`):

    make lint test elab

`.ci/run` installs the Debian and Python packages it needs, checks the EDA
tools and the Verilator version, and runs the three targets with
`-j$(nproc)`, seeds `1 2` on six or more cores and `1` below that.

- `make lint`: Verilator `-Wall` with every module as top, slang
  `-Wextra -Werror` on the simulation and the synthesis view, Verible's format
  check on every RTL and testbench file. The one waiver, in the Makefile:
  unused package constants when a single module is the top (the `feed_ctrl`
  run checks the package without it).
- `make test`: every unit and top-level testbench in Verilator (random
  initial state, concurrent assertions on) and in Icarus (X start), seeds
  `SEEDS` (default `1 2 3`); the model's self-test; a check that
  `tests/cases/` matches what the model generates. It prints one line per
  test and simulator and the measured figures (`FIGURE` lines).
  `make test-<name>` runs one testbench.
- `make elab`: Yosys reads the synthesis view and fails on a latch, a
  combinational loop, an undriven or multiply driven net, an initial value, a
  variable that is never assigned or a memory over 4096 bits.
- `make cases`: regenerate `tests/cases/` from the model.
- `make pnr`: the OpenROAD flow on ASAP7 with `flow/config.mk` (release
  sign-off, outside CI).

## Status

Every unit of the specification is built and runs at the top level:
reset bridges and synchronizers, the three crossings (sample FIFO, time
snapshot, time command), timebase, stream slave, AXI4-Lite slave, register
block with IRQ, schedule table with scrub and arbitration, schedule scanner,
sensor conditioning with its fault checks, fuzzy inference engine with the
shared divider, and the output stage.

`make lint`, `make test` and `make elab` pass. Every testbench listed in the
verification plan (`doc/verification.rst`) runs in Verilator 5.052 and in
Icarus 13. Figures measured by `make test` (targets from the specification):

FIGURES_PLACEHOLDER

## Known issues

KNOWN_PLACEHOLDER
