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

    make lint test elab coverage

`.ci/run` installs the Debian and Python packages it needs, checks the EDA
tools and the Verilator version, and runs the four targets with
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
- `make coverage`: every testbench rebuilt with Verilator line coverage
  (seed 1); line and branch coverage of `rtl/` per file and in total,
  against the specification's 90 %. No exclusions: the simulation-only
  checker code at the end of each module is counted too.
- `make formal`: SymbiYosys runs of `flow/formal/*.sby` (proofs of the
  crossing primitives' assertions and their cover runs); fails unless every
  run passes. Outside CI for now (known issues).
- `make cases`: regenerate `tests/cases/` from the model.
- `make pnr`: the OpenROAD flow on ASAP7 with `flow/config.mk` (release
  sign-off, outside CI); `PNR_STEP=<step>` stops at a flow step.
- `make pnr-gls`: after `make pnr`, the routed netlist in Icarus from X: a
  reset check (every output known, enables off) and `top_time` on the
  netlist.

## Status

Every unit of the specification is built and runs at the top level:
reset bridges and synchronizers, the three crossings (sample FIFO, time
snapshot, time command), timebase, stream slave, AXI4-Lite slave, register
block with IRQ, schedule table with scrub and arbitration, schedule scanner,
sensor conditioning with its fault checks, fuzzy inference engine with the
shared divider, and the output stage.

`make lint`, `make test`, `make elab` and `make coverage` pass. Every testbench listed in the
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

Coverage (`make coverage`, all 18 testbenches, seed 1): 95.2 % of line
points and 98.9 % of branch points of `rtl/`, checker code included;
target 90 %.

Formal (`make formal`, about 7 minutes; the target fails on one FIFO
property, see known issues): proved unbounded (abc pdr or
k-induction) with the environment assumptions written in
`flow/formal/fv_domain_reset.sv` (free asynchronous clocks, each reset at
least its minimum length): every assertion of `feed_cdc_handshake` with
three harness checks (no torn capture, req falls only after ack, a capture
only on synchronized req with ack low); every assertion of `feed_cdc_fifo`
but one; `feed_sync_bit` in four configurations; `feed_rst_sync` at the
three hold lengths. Each proof has a cover run showing that transfers,
reads, a full FIFO and resets in operation are reachable. A planted
holding-register bug (a copy of the RTL) fails the handshake proof in 4 s.

`.ci/run` on an 8-core machine, seeds 1 and 2: about 15 minutes (lint 6 s,
test 430 s, elab 5 s, coverage 438 s).

Layout. One run of the stock OpenROAD flow with `flow/config.mk`, invoked
as `make pnr` invokes it (outside CI, on 4 cores, about 50 minutes, 14 GB at
its peak), on the RTL as it is here: 45,213 instances with the three
fakeram7_256x32 macros, 40.6 % utilization; setup worst slack +877 ps at the
slow corner (WC) and hold worst slack +14.7 ps at the fast corner (BC), with
every clock at its specified period and delays on all ports; total negative
slack 0; no detailed-route DRC violation and no antenna violation.

The routed netlist passes `make pnr-gls` (X-start
reset check on seeds 1 to 3, and `top_time` with the same figures as the
RTL: 12,030 reads, no torn read); zero-delay simulation, no SDF.

## Known issues

One list: failing tests, missed targets, features not built yet and
weaknesses found in review, a line and a reason each. A failing test is
written as "Failing test `name`: reason"; `make test` reads this list and
reports such a test as KNOWN instead of failing. There is none today.

- `make formal` fails: the FIFO assertion "no write when full" (`feed_cdc_fifo`) is not proved at the product depth of 16 (abc pdr did not close it in 15 minutes; the run stops at 60 s); best result: proved once at depth 4 with 1-bit beats in 277 s. Closing it needs the cross-domain pointer relation written as harness invariants. `make formal` is therefore not in CI yet.
- The formal runs do not model metastability or bit skew (a synchronizer samples exactly) and do not check liveness (no deadlock); the deadlock watchdogs of the unit tests cover that in simulation only.
- Sign-off target `make mutants` (30 one-line faults, table, survivors) is not built yet; only the deliberate test bugs listed in the verification plan have been run.
- `make pnr` and `make pnr-gls` run outside CI (about 50 and 7 minutes); the layout figures above come from one run and are not checked again on each landing.
- The gate-level runs are zero-delay: no SDF annotation and no timing checks in simulation.
- Coverage counts the simulation-only checker code and has no exclusions yet; the 20 missed line points are listed by `make coverage` (`uncovered.txt`), most in checker code or unreachable defaults of full case statements.
- `make formal` covers the crossing primitives only; the scrub-before-serve and outputs-never-unknown properties that the verification plan lists are not in it yet (they are checked by assertions in simulation).
- CI takes about 15 minutes on 8 cores (measured) and is estimated, not measured, at about 50 minutes on 2 cores with one seed: over the half-hour aim there; `make coverage` rebuilds every testbench with coverage instead of reusing the test builds.
- The AXI4-Lite master model has no reset handling: a transfer cut by a core reset would hang until its timeout, so `top_resets` drives the model idle by hierarchical reference.
- `top_faults` and `top_resets` read a few internal signals of `feed_fuzzy` and `feed_regs` by hierarchical reference as timing markers and for one cover point; renaming them breaks those testbenches.
- After a sample-domain reset alone, `top_resets` checks the beats sent before the reset within a bound (at most 19 lost: skid buffer, FIFO, read register), not exactly; there is no top-level beat scoreboard.
- The `top_faults` register read right after a recovery (SAFE_FEED still in use) is reached only one to seven times per seed, depending on where the recovery falls in a running inference.
- `top_schedule` does not time-check output edges before the first time set (outputs follow their safe levels then, and their values are checked).
- The scheduler unit test does not check skip pulses in scans made while the time is invalid; the specification does not define them.
- The divider's bad inputs (divide by zero, start while busy) are covered by its assertions only, not driven by its test.
- The IIR filter is not re-seeded when a fault ends (specified behaviour): with heavy smoothing a residue of the faulty samples remains when the input turns healthy; the specification gives the RECOVER setting that avoids it.
