# Wasatch-TTC

Wasatch-TTC is a two-port, sub-nanosecond time-transfer and servo core for
fiber-linked instrument nodes, written in SystemVerilog for the ASAP7 PDK.
It shares an 8b/10b link with user traffic, exchanges timing markers and
messages with its neighbours as four-character ordered sets, computes the
one-way delay and the offset to its upstream master, and disciplines the
local oscillator through a 20-bit DAC word. It keeps time as 48-bit seconds,
nanoseconds and a 16-bit fraction of a nanosecond, and drives a PPS output
and four event-timestamp inputs. Firmware controls it over APB4.

The interface, registers and every rule that verification needs are given
in the Interface Specification (`doc/interface.rst`). The review of the
architecture and the test covering each finding are in
`doc/design_review.rst`.

## Block diagram

```
                 +--------------------------------------------------------------+
                 |                           wtt_core                           |
                 |                                                              |
  user_tx[p] --->|--> framer tx [p] ------------------------------------------->|---> pcs_tx[p]
                 |       ^ requests      | tx stamps                            |
                 |       |               v                                      |
                 |    +----------------------+    records    +-------------+    |
                 |    |   exchange engine    |-------------->|    servo    |--->|---> dac_word
                 |    +----------------------+               +-------------+    |     dac_load
                 |       ^ messages      ^ t_rx      freq error ^     | steps   |
                 |       |               |                      |     v         |
  pcs_rx[p] ---->|--> framer rx [p] --> merger [p]              |  time base    |
  user_rx[p] <---|<--   (rx_clk[p])     ^ fine phase            |  (time and    |
                 |                      |                       |  epoch to     |
  dmtd_clk ----->|--> DDMTD detector ---+-----------------------+  every unit)  |
                 |                                                    |         |
                 |                                                    v         |
  ev_in -------->|--------------------------------------------> PPS and events  |---> pps_out
                 |                                                              |     pps_delay_code
  APB4 <-------->|<-> register file (configuration, status, records, FIFOs)     |
  irq <----------|                                                              |
                 +--------------------------------------------------------------+
```

## Features

- Two link ports, each MASTER, SLAVE or DISABLED, with at most one slave.
- Marker insertion in place of fill words, never inside a user frame, with
  transmit and receive timestamps corrected for character lane and PCS
  bitslip, so latency is deterministic to the character.
- Messages of nine ordered sets protected by CRC-16.
- DDMTD phase detector with deglitching, edge tagging and averaged fine
  phase in 1/16384 of a clock period, and an exact frequency-error
  measurement valid over the full +/-20 ppm range.
- Coarse-fine merger that resolves the one-cycle ambiguity near the phase
  wrap from a table of phase ranges.
- Two-way exchange engine with four exchanges in flight, 8-bit time epochs
  on every timestamp, and one-way delay and offset computed exactly in
  64-bit fixed point from a full 128-bit product.
- Time base with seconds rollover, slew and one-cycle steps, built with at
  most one add of 32 bits per path for the 533.33 MHz clock.
- Servo with a frequency loop from link-up, a step on the first valid
  exchange, a phase loop with anti-windup, lock detection, and holdover on
  link loss or missed exchanges.
- PPS output with a 9-bit sub-cycle delay code, and four event inputs with
  eight-deep FIFOs.
- APB4 register file with shadowed calibration, snapshots of time and of the
  last exchange, per-port counters and a level interrupt. The register map
  for software is `sw/wtt_regs.h`.

## Build options

The top module `wtt_core` has the following parameters.

| Parameter    | Default | Meaning                                           |
|--------------|---------|---------------------------------------------------|
| `Port1En`    | 1       | Build the second port                             |
| `PpsEn`      | 1       | Build the PPS output                              |
| `EventsEn`   | 1       | Build the event inputs                            |
| `DdmtdLog2N` | 14      | DDMTD ratio N = 2^DdmtdLog2N (10 gives 1024/1025) |

A left-out feature keeps its ports, drives its outputs to zero and reads as
zero in the register map. The FEATURES register reports the build.

## Directory layout

| Path           | Contents                                                    |
|----------------|-------------------------------------------------------------|
| `rtl/`         | Design sources and the file lists                           |
| `rtl/lib/`     | Synchronizer, handshake, RAM and serial arithmetic wrappers |
| `rtl/sva/`     | Bound assertion checkers                                    |
| `dv/tb/`       | Two-node testbench and true-time monitor                    |
| `dv/bfm/`      | APB, link and PCS, VCXO and traffic models                  |
| `dv/ref/`      | Reference models of the exchange arithmetic and the servo   |
| `dv/unit/`     | Unit benches of the arithmetic, DDMTD with merger and servo |
| `dv/loop/`     | NumPy and SciPy model of the servo loop and its log check   |
| `dv/coverage/` | Coverage flow, exclusions and cover points                  |
| `dv/tests/`    | Top-level tests                                             |
| `dv/model/`    | Murphi models of the exchange protocol                      |
| `dv/mutants/`  | Mutation table, waivers and script                          |
| `dv/gl/`       | Gate-level benches of the synthesized netlist               |
| `formal/`      | SymbiYosys proofs, their properties and their sizes         |
| `doc/`         | Interface Specification and design review                   |
| `sw/`          | C register header                                           |
| `syn/`         | Synthesis and layout configuration and constraints          |

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible,
rumur and the OpenROAD flow for ASAP7.

| Command                             | What it does                                                                       |
|-------------------------------------|------------------------------------------------------------------------------------|
| `make lint`                         | Verilator `-Wall` and slang on every shipped build                                 |
| `make elab`                         | Yosys elaboration, checked for latches, loops and undriven or multiply driven nets |
| `make test`                         | Unit benches, then the suite of `dv/tests.list`, with a pass and fail count        |
| `make test TEST=phase_sweep SEED=4` | One test with one seed                                                             |
| `make test LOG2N=14`                | The suite at the full DDMTD ratio (CI uses 10)                                     |
| `make unit`                         | Unit benches of the arithmetic, the DDMTD with the merger, and the servo           |
| `make formal`                       | SymbiYosys proofs of the crossing, FIFO, exchange table, master queue, tx framer and time base |
| `make coverage`                     | `make test` once on coverage builds, then line, branch and cover-point coverage    |
| `make mutants`                      | Runs the mutant table, or the rows named by `MUTANTS=M01,M02`                      |
| `make speed`                        | Simulation speed of the two-node bench                                             |
| `make steady-full`                  | Steady state at the full ratio and the default sync interval (outside CI)          |
| `make options`                      | The `build_options` test on every shipped build, each built in its own folder      |
| `make model`                        | Murphi model checks of the exchange protocol (outside CI)                          |
| `make synth`                        | Synthesis and timing of the full design on ASAP7                                   |
| `make pnr`                          | Layout of each unit alone on ASAP7, or the units named by `UNITS="wtt_merger"`     |
| `make gl-xcheck`                    | Synthesized netlist in Icarus from unknown state, outputs checked after reset      |
| `make gl-test`                      | Synthesized netlist in both nodes of the two-node bench, one top-level test        |

## Bench builds

The two-node bench is built once per DDMTD ratio, in `build/dv_n10` or
`build/dv_n14`. Verilator writes one C++ file per output file
(`--output-groups 0`), and `dv/dv.mk` compiles them through ccache whenever
ccache is installed (`OBJCACHE=` turns it off). Build jobs default to the
number of cores (`DV_JOBS`). The compile lines hold only relative paths, so
with `CCACHE_NOHASHDIR=1` one cache serves every copy of the repository. A
copy with one RTL line changed, such as a mutant under `build/mutants`, is
verilated again in full but recompiles only the C++ files whose code
changed. For a one-line change in `rtl/wtt_xchg_slave.sv`, 4 of the 42
generated C++ files changed (2.6 MB of 77 MB), no header changed, and the
precompiled headers and unchanged files were taken from the cache.

Verilator inlines every task of the APB model at each call in the tests,
so the test code makes up about 64 MB of the 75 MB of generated C++ and
most of a clean build.

`make steady-full` runs the steady-state measurement at the full ratio
(`LOG2N=14`) and the default sync interval of 2^17 cycles. The number of
exchanges (`STEADY_FULL_EXCHANGES`) is chosen to fit about two hours at the
bench speed given below.

## Layout

The default build synthesizes to about 142,000 cells, above the 40,000
cells up to which the flow is run on a whole block here, so `make pnr` lays
out the units one at a time from one configuration (`syn/config.mk`, with
`UNIT` naming the top) and one SDC (`syn/constraints.sdc`). The units are
the time base, one framer, the DDMTD detector, one merger, the exchange
engine's slave table, arithmetic and one master, the servo, the PPS and
event unit and the register file. Each unit gets the clocks of the core
whose ports it has and separate minimum and maximum delays on every port.
Because a unit's ports face flops of other units on the same clock tree,
those delays are taken from virtual clocks that carry a 200 ps insertion
delay. `syn/report.py` reads each unit's routed nets, the router's last
violation count and the setup and hold slack at the slow (WC) and fast (BC)
corners, and fails on any report it cannot read.

## Protocol models

`make model` checks the exchange protocol and the slave table with rumur.
The message model joins a master port and a slave port by two ordered
links that lose words, with a 3-bit sequence number, a two-entry table, two
epochs per side, timeouts, steps on either side, master reset, role loss
and link loss. It checks that every published exchange uses the four times
of one SYNC of one master incarnation with matching epochs, that no
timestamp is used twice, and that exchanges can always complete. The table
model runs the slave engine cycle by cycle with every input of one cycle
taken in a fixed order, and checks that the arithmetic never reads an entry
that changes under it and that only current-epoch records steer the servo.
Planted faults and the master-restart counterexample must each fail.

The models leave out timestamp values and the arithmetic (covered by the
reference model), real time (timeouts, merger latency and the quiet period
after reset are free events with guards), link depths beyond two words and
a master queue beyond one entry (larger sizes ran past five minutes), the
second port, and the message CRC.

## Coverage

`make coverage` is the CI step for the tests. It builds the bench of
`make test` once more with `--coverage-line --coverage-user` and the cover
points of `dv/coverage/wtt_cov_points.sv`, keeping its assertions, random
initial state and parameters. It builds the unit benches with
`--coverage-line`, runs them and the suite of `dv/tests.list` once, and
prints the verdict lines of `make test`. It fails on a test failure that is
not in `dv/known_issues.list`, and on a coverage figure below 90 %.

Only passing runs are merged. A passing run without a readable data file, a
data line that does not parse, and an RTL line count that differs from
`verilator_coverage --write-info` each fail the report. Figures cover
`rtl/` without `rtl/sva/`, in the default build, with every instance of a
source line merged. They are defined as follows:

| Figure | Counted items | Hit when |
|--------|---------------|----------|
| Lines | source lines carrying a Verilator line or branch point (the lcov `DA` lines) | a point on the line was reached |
| Branches | every arm of an `if` or `else if` chain (including the arm with no `else`), every `case` item and both arms of `?:` | the arm was taken |

A `case` without `default` has no point for the value that matches no item,
and conditions inside an expression are not counted. Each exclusion in
`dv/coverage/exclusions.txt` names a line by its text, the point kinds left
out and the reason. The report fails if an excluded point is reached or an
exclusion matches no point. Cover points are reported with their hit
counts from the data file, because `get_coverage()` returns 0 under
Verilator. A cover point that is never hit is listed but does not fail the
step.

## Measured results

The following table lists the figures measured so far, each with the make
target that measured it. Simulation figures come from two nodes across a
modeled 10 km link with 5 ps RMS jitter on every clock edge, every flop
starting from a random value, at the DDMTD ratio (N) and sync interval (S,
in cycles) given. Lock and steady-state figures come from single seeds,
measured while other builds were loading the machine.

| Quantity | Target | Measured | N | S | make target |
|----------|--------|----------|---|---|-------------|
| Frequency lock from link-up, +20 / -20 ppm | 2 ms | 0.171 / 0.212 ms | 2^10 | 2^14 | `make test TEST=lock_10km SEED=43` |
| Frequency lock at the full ratio, +20 / -20 ppm | 2 ms | 0.703 / 0.509 ms | 2^14 | 2^14 | `make test TEST=lock_full_ratio LOG2N=14 SEED=1` |
| Phase lock after frequency lock, +20 / -20 ppm | 300 exchanges | 62.3 / 32.0 sync intervals (57 / 30 records) | 2^10 | 2^14 | `make test TEST=lock_10km SEED=43` |
| Frequency lock at the longest interval from +20 ppm, then phase lock after the interval is set to 2^15 | 2 ms, 300 exchanges | 0.186 ms with no SYNC sent, then 58.3 sync intervals (56 records), held over 8 more | 2^10 | 2^24, 2^15 | `lock_long_interval` seed 74 (`+LOCK_SYNC_LOG2=15`) on the `make coverage-build` bench, 411 s wall |
| Steady-state offset over 2,000 exchanges after phase lock (mean, RMS, worst) | within 50 ps, at most 15 ps | 0.10 ps, 5.38 ps, 17.51 ps (5,339 s wall on a loaded machine) | 2^10 | 2^14 | `make test TEST=steady_state SEED=44` |
| Steady-state offset at the full ratio and the default interval | within 50 ps, at most 15 ps | not measured | 2^14 | 2^17 | `make steady-full` |
| Delay and offset against the reference model | one LSB | exact on every exchange | 2^10 | 2^14 | `make unit-arith`, `make test TEST=exchange_e2e` |
| Marker arrival across rx resets on random bitslips | constant to the character | -1.56 to +0.39 ps from true arrival over 10 resets (50 in an earlier run, same range) | 2^10 | 2^14 | `make test TEST=latency_resets SEED=3` (`+RESETS=10`) |
| Arrival error over a phase sweep across the wrap (t2, t4, offset) | | 10.26, 9.58, 8.72 ps worst | 2^10 | 2^14 | `make test TEST=phase_sweep SEED=4` |
| Phase lock after the DAC word leaves the lower / upper rail, error back inside the pull range | | 135.0 / 133.0 sync intervals (the test allows 330) | 2^10 | 2^14 | `make test TEST=dac_saturation SEED=42`, `dac_saturation_high SEED=75` |
| Exchanges stamped before a slave seconds rollover and published after it | exact, none freed, discarded or timed out | 3 exchanges, exact, offset within 0.03 ps of true time, none lost | 2^10 | 2^14 | `make test TEST=rollover_entry_open SEED=76` |
| Mixed record from a double marker error does not steer, in PHASE | no step, no DAC load | passes | 2^10 | 2^14, 2^17 | `make test TEST=xchg_marker_seq_double_error SEED=54`, `..._s17` |
| APB outcome by start edge around `rst_n` and `presetn` | Interface Specification, section 4.3 | every edge as specified | 2^10 | 2^14 | `make test TEST=apb_window_rst SEED=71`, `apb_window_presetn` |
| `build_options` on the shipped builds | every build | default, no_port1 and short_ratio pass, no_pps, no_events and minimal not run | | 2^14 | `make options` |
| Bench speed, two nodes | | 12,000 local-clock cycles/s unloaded, 3,131 at a load average of 18 | 2^10 | | `make speed` |
| Line / branch coverage of the RTL | 90 % / 90 % | 97.9 % / 96.5 %, test-plan cover points 10 of 12 | 2^10 | 2^14 | `make coverage` |
| Formal proofs (crossing, event FIFO, exchange table, master queue, tx framer, time base) | | 6 of 6 unbounded, every cover reached | | | `make formal` |
| Suite of `dv/tests.list` on the coverage build | every test passes | 55 passed, 1 failed (the listed known issue) | 2^10 | 2^14 | `make coverage` |
| Mutants run in CI (unit benches and quick proofs) | every one killed, proved equivalent or waived (two at most) | 12 of 12: 10 killed, 2 proved equivalent, in 450 s | 2^10 | 2^14 | `make mutants MUTANTS=M05,M08,M12,M13,M14,M19,M20,M23,M24,M28,M29,M30` |
| All 30 mutants | as above | 18 top-level rows not run to a verdict on this commit (see the known issues) | 2^10 | 2^14 | `make mutants` |
| Per-landing CI on a clean clone, eight cores | 30 min | not measured in full: a run of an earlier version of the script, loaded by layout runs, gave the coverage verdict after 93 min and the steady-state verdict after 122 min | | | `bash .ci/run` |
| Worst setup slack, slow corner, before placement (clk, rx_clk, dmtd_clk, pclk) | 0 ps or more | +233.6, +1149.3, +1098.7, +3738.5 ps, before the master stop fix and the APB start delay | | | `make synth` |
| Cells after synthesis, default build | | 141,736 | | | `make synth` |
| Layout per unit, routed nets, router violations, worst setup and hold slack at WC and BC | all routed, none, 0 ps or more | see the table below | | | `make pnr` |
| Synthesized netlist from unknown state: outputs known after reset | every output | 43 passed, 0 failed | 2^14 | | `make gl-xcheck` |
| Synthesized netlist in a top-level test | passes | not run | 2^14 | 2^14 | `make gl-test` |
| Protocol models: message / table states and run time | five minutes each | 10,197,664 in 198 s / 519,664 in 120 s | | | `make model` |

The following table lists the units laid out by `make pnr`.

| Unit | Cells | Unrouted nets | Router violations | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) |
|------|-------|---------------|-------------------|---------------|--------------|---------------|--------------|
| `wtt_pps_event` | 1,654 | 0 | 0 | +1179.2 | +15.0 | +1352.9 | +26.8 |
| `wtt_merger` | 5,790 | 0 | 0 | +604.1 | +19.6 | +588.8 | +28.7 |
| `wtt_timebase` | 6,159 | 0 | 0 | +778.4 | +19.2 | +1155.1 | +31.3 |
| `wtt_framer` | 7,345 | 0 | 0 | +863.1 | +21.3 | +1300.0 | +27.0 |
| `wtt_xchg_arith` | 15,819 | 0 | 0 | +141.8 | +33.8 | +1056.3 | +38.3 |
| `wtt_xchg_master` | 6,128 | 0 | 0 | +740.5 | +16.8 | +1186.0 | +38.3 |
| `wtt_ddmtd` | 14,979 | 0 | 0 | +788.8 | +24.3 | +1346.4 | +23.8 |
| `wtt_servo` | 16,431 | 0 | 0 | +156.4 | +33.0 | +1075.5 | +36.4 |
| `wtt_xchg_slave` | 13,638 | 0 | 0 | -4.3 | +25.5 | +597.7 | +37.1 |
| `wtt_regs` | failed at clock-tree synthesis, see the known issues | | | | | | |

## Release

This is not yet release 1.0. The items of the known-issues list below that
block it are the units not yet laid out or failing, the gate-level test that
has not run, the steady-state figure at the full ratio, and the APB
crossing hazard on a clk reset.

## Known issues

- The per-landing CI misses its 30-minute aim. Most of its time goes into
  three builds of the two-node bench (plain, coverage and full ratio), whose
  four files of test code take 15 to 20 minutes each to compile at `-O2`,
  and into the 2,000-exchange steady-state run (about 47 minutes on its own
  core). A profile of `make speed` puts about 60 % of the run time in
  Verilator's own work for every time step (sampling about 1,900 values for
  the assertions, evaluating triggers and resuming timed processes), 24 % in
  the two cores and 6 % in the bench models. Jitter puts every edge in its
  own time step (about 13 per local-clock cycle), so no change to the models
  sped the bench up. A check run of an earlier version of `.ci/run` under
  extra load took 122 minutes to its steady-state verdict. The committed
  script builds the plain bench first and runs the rest at a lower priority
  beside the steady-state run, and has not been timed. On a two-core machine
  the CI would exceed its time limit.
- Of the 30 mutants, CI runs the 12 whose tests are unit benches or
  equivalence proofs of a few seconds (all killed or proved equivalent). The
  other 18 need the whole bench verilated again per row, 15 minutes or more
  under load, and run only with `make mutants`. Of those, M04, M06, M10,
  M16, M18 and M26 were killed in runs on an earlier commit with `-O0`
  builds, M27 was proved equivalent by its proof run alone, M01 and M02 are waived (`dv/mutants/waivers.tsv`), and
  M03, M07, M09, M11, M15, M17, M21, M22 and M25 have not yet been run to a
  verdict.
- Mutants that only change a reset value are shown equivalent with a Yosys
  miter of the unit and ABC's `dprove`, not with eqy or mcy as the
  requirements name, because eqy's partitioned check fails on the mutated
  flop's own partition.
- `make pnr` has not passed every unit. The time base, framer, DDMTD
  detector, merger, PPS and event unit, exchange arithmetic and master and
  the servo meet every check. The register file failed twice at clock-tree synthesis, where
  hold repair reached the buffer limit with about 6,000 failing endpoints
  (worst -239 ps at WC) on its record and time-snapshot flops, and those
  runs predate the APB start delay after `presetn`. The exchange table
  (`wtt_xchg_slave`) misses setup at WC by 4.3 ps after one attempt, on the
  recovery check from the `rst_n` port through its buffer tree to the entry
  timers. The exchange engine's own top
  (role decode, request arbitration and counters) is timed only in
  `make synth`.
- `make gl-test` has not run. Three builds of the gate-level two-node bench
  in Verilator were stopped by the machine's memory limit (24 GB shared with
  other builds). `make gl-xcheck` passed on the netlist of an earlier commit,
  before the APB start delay after `presetn` and the master's stop fix.
- `make steady-full` (full ratio, default interval) has not been run.
- Lock at the longest sync interval (design review DR-3) is tested only in
  part. `lock_long_interval` checks frequency lock at S = 24, where no SYNC
  can be sent before it, and the wait in STEP that follows. Phase lock is
  checked at S = 15 instead, because it needs at least 16 records, which at
  S = 24 is over 2.7 x 10^8 cycles, or about 6 to 25 hours at the bench
  speeds that `make speed` measured. Phase lock at S = 24 has not been run.
- `make options` has run on the default, no_port1 and short_ratio builds
  (all pass, on an earlier commit with `-O0` builds). The no_pps, no_events and minimal builds are covered by lint
  and elaboration only.
- The worst clk setup path before placement runs from the exchange engine's
  registered slave-port decode through the port input mux into the slave
  table and the exchange counters, at +233.6 ps.
- The handshake wrapper resets both of its sides when either side's reset
  asserts, and that assertion reaches the other side's logic without a
  synchronizer. A clk reset that asserts within the setup window of a pclk
  edge can therefore upset the APB state machine for that edge, for example
  completing a read without error and without data. Simulation does not
  model it, and the wrapper has not been changed.
- Two bit errors in one marker character can pass the next-word check and
  produce a record that mixes two exchanges (Interface Specification,
  section 11.5). The round-trip bound or the step threshold keeps it from
  steering, as `xchg_marker_seq_double_error` shows at 2^14 and 2^17.
- A DELAY_REQ n still held after its entry was freed, and taken by the
  framer in the cycle that a new entry n opens, marks the new entry as sent.
  A second DELAY_REQ n then goes out and its DELAY_RESP counts
  `unknown_seq`. It needs a repeated SYNC number and is not covered by a
  test or proof.
- With the phase-loop gains for 2^14, a first PHASE entry on an offset of a
  few ns can move the frequency past the unlock threshold, so the servo
  falls back to FREQ once before it locks.
- After two realignments of the link, port 0 counted three link-down events
  in `link_idle_roles`. The cause has not been traced, and the test checks
  that the count rises.
- The cover points `c_rollover_entry_open` (a seconds rollover while an
  exchange entry is open) and `c_dac_rail_high` (the DAC word at its upper
  rail) are reached only by `rollover_entry_open` and `dac_saturation_high`.
  Their hit counts (1 and 4,537,795 cycles) come from single runs of earlier
  versions of the two tests on the `make coverage-build` bench. Neither test
  has been through `make coverage`.
- In both saturation tests (seeds 42 and 75) the last frequency-loop update
  in STEP, made after the error was brought back inside the pull range,
  lifted the word off the rail, and the word returned to the rail when PHASE
  was entered, within 14 us. An earlier version of the tests took that update as the rail
  being left, and `dac_saturation_high` failed because its 330-interval
  relock window started 7.5 ms early. The tests now wait for PHASE, count the
  rail as left only after 16 sync intervals off it, and start the relock
  window at the first cycle of that run. With seed 75 the word left the
  upper rail 243.9 intervals after the error was brought back inside the
  range and PHASE_LOCK followed 133.0 intervals later. With seed 42 the word
  left the lower rail after 134.7 intervals and PHASE_LOCK followed 135.0
  intervals later. Both pass in `make test`.
- Several tests read bench-visible state inside the core (the time base
  value, exchange records, servo status and the active calibration) besides
  the ports and registers.
- The order in which a SYNC's receive stamp reaches the exchange engine
  after its FOLLOW_UP cannot be produced from the ports, because the stamp
  always arrives first. `xchg_same_cycle_stamp_followup` fails for that
  reason and is listed in `dv/known_issues.list`. The same-cycle case is
  covered by the exchange-table proof and by the protocol models.
- The message model takes 198 s of its five-minute limit on this machine.
