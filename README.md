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

| Figure | Target | Measured (CI run, seeds 1 and 2, both simulators) |
|---|---|---|
| torn TIME_NOW reads (`top_time`, about 12,000 back-to-back reads, 11 rollovers 23:59:59 to midnight) | 0 | 0 |
| feed percentage against the model (`top_fuzzy`, 1200 random points, default set) | within 1 LSB | 0 LSB |
| feed percentage against the model (`top_fuzzy`, 200 points, a random committed set) | within 1 LSB | 0 LSB |
| RAIL, LOOP and SPIKE flagged after onset (`top_faults`) | within 8 samples | 5 samples at most |
| STALE flagged after the last sample (`top_faults`, STALE_LIMIT 2000 cycles) | STALE_LIMIT; the test allows 32 cycles of pipeline | 2014 cycles |
| scan length without bus traffic (`scheduler`) | SCAN_CYCLES_MAX, 528 core cycles | 518 cycles |
| inference latency, start to result (`fuzzy`) | INFER_CYCLES_MAX, 400 core cycles | 209 cycles |
| time valid lost after the timebase clock stops (`top_resets`) | SNAP_TIMEOUT, 1024 core cycles (test window 944 to 1105 for the snapshot round trip) | 1004 to 1020 cycles |
| AUTO outputs at safe levels after `o_time_valid` falls (`top_resets`) | the next core cycle (output register) | 1 cycle |

The fixed-point inference differs from an exact real-arithmetic reference by
at most 0.61 LSB over the `top_fuzzy` points and 1.38 LSB over the unit
test's parameter sets (reported by `tests/model/gen_cases.py` in the case
files' headers; not a pass criterion).

`.ci/run` on an 8-core machine took about 4 minutes (lint 4 s, test 229 s,
elab 3 s).

Layout. One run of the stock OpenROAD flow with `flow/config.mk`, invoked
as `make pnr` invokes it (outside CI, on 4 cores, about 50 minutes, 14 GB at
its peak), on the RTL as it is here: 45,213 instances with the three
fakeram7_256x32 macros, 40.6 % utilization; setup worst slack +877 ps at the
slow corner (WC) and hold worst slack +14.7 ps at the fast corner (BC), with
every clock at its specified period and delays on all ports; total negative
slack 0; no detailed-route DRC violation and no antenna violation. The
netlist checks that complete the `pnr` sign-off are not built yet (known
issues).

## Known issues

One list: failing tests, missed targets, features not built yet and
weaknesses found in review, a line and a reason each. A failing test is
written as "Failing test `name`: reason"; `make test` reads this list and
reports such a test as KNOWN instead of failing. There is none today.

- Sign-off target `make coverage` (90 % line and branch, cover points) is not built yet: the release's verification plan names it; no coverage has been measured.
- Sign-off target `make formal` is not built yet: no SymbiYosys proof has run. The key handshake and FIFO properties exist as immediate assertions that Yosys reads as formal checks (`read_slang --no-synthesis-define`), and as concurrent SVA run in Verilator.
- Sign-off target `make mutants` (30 one-line faults, table, survivors) is not built yet; only the deliberate test bugs listed in the verification plan have been run.
- `make pnr` sign-off is incomplete: the synthesized netlist has not been simulated (one top-level test, and X start in Icarus with every control output known after reset).
- CI time on a 2-core machine is estimated at about 12 minutes with one seed, over the ten-minute aim; only the 8-core time (4 minutes, two seeds) has been measured.
- The AXI4-Lite master model has no reset handling: a transfer cut by a core reset would hang until its timeout, so `top_resets` drives the model idle by hierarchical reference.
- `top_faults` and `top_resets` read a few internal signals of `feed_fuzzy` and `feed_regs` by hierarchical reference as timing markers and for one cover point; renaming them breaks those testbenches.
- After a sample-domain reset alone, `top_resets` checks the beats sent before the reset within a bound (at most 19 lost: skid buffer, FIFO, read register), not exactly; there is no top-level beat scoreboard.
- The `top_faults` register read right after a recovery (SAFE_FEED still in use) is reached only one to seven times per seed, depending on where the recovery falls in a running inference.
- `top_schedule` does not time-check output edges before the first time set (outputs follow their safe levels then, and their values are checked).
- The scheduler unit test does not check skip pulses in scans made while the time is invalid; the specification does not define them.
- The divider's bad inputs (divide by zero, start while busy) are covered by its assertions only, not driven by its test.
- The IIR filter is not re-seeded when a fault ends (specified behaviour): with heavy smoothing a residue of the faulty samples remains when the input turns healthy; the specification gives the RECOVER setting that avoids it.
