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

The top-level mutant rows do not use copies of their own. `make mutants`
writes one copy under `build/mutants/schema` in which the drawn line of every
such row chooses between its old and new text on a package variable, and
the bench sets that variable from `+MUTANT=N` (0, or no plusarg, selects the
product's text everywhere). The bench is built once for all of these rows,
every test they use also runs with `+MUTANT=0` and must pass, and each row
then costs one run of its test. `dv/mutants/mutants.py` states how each
line is rewritten. The product files are never changed.

Every task of the testbench carries `/*verilator no_inline_task*/`, so
Verilator compiles it once as a called function instead of copying it into
each caller. With the tasks inlined, the tests' `initial` blocks became
coroutines of several megabytes each, which filled four C++ files of 14 to
15 MB and made up 74 MB of the 86 MB of generated C++. With called tasks
the generated C++ is 21 MB and no file of test code exceeds 1.1 MB. The tasks read and
write bench and node state, which Verilator reports as IMPURE, so the
warning is waived for the bench files in `dv/tb/wtt_tb.vlt`. Note that a
called task writes its output arguments through a reference while it runs
rather than copying them out at its end.

The gate-level bench (`make gl-build`, `make gl-test`) puts the synthesized
netlist of the default build into both nodes, under a shell named
`wtt_core`. The combinational cells are modelled by their TT Liberty
functions and the two flop types by small models in `dv/gl/`. The netlist
and its units are kept as modules of their own (`dv/gl/wtt_gl.vlt`), so
each unit becomes one C++ class shared by both nodes, with its cells
inlined. With everything inlined into the bench, every net carried its whole
hierarchical name and each node had its own copy of the logic. That build
wrote 692 MB of C++, of which the compiler managed 3 files in 4 minutes. It
now writes 103 MB. Keeping every cell as a class of its own was tried on the
netlist alone and was stopped after 12 minutes of verilation at 3.9 GB,
before any C++ had been written. The cell models carry no delays or timing
checks, so the test checks the netlist's function and not its timing.
With one XOR2 cell of the exchange arithmetic changed to an XNOR2 in a copy
of the netlist, the same test fails (no record exact, 68 errors).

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
delay. It is set as source latency, because clock-tree synthesis marks
every clock propagated, virtual ones included, and a propagated clock loses
its ideal network latency. `syn/report.py` reads each unit's routed nets, the router's last
violation count and the setup and hold slack at the slow (WC) and fast (BC)
corners, and fails on any report it cannot read. `make pnr-signoff` times
the routed units of `build/pnr` again against the current SDC without a new
layout.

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
| Frequency lock at the full ratio, +20 / -20 ppm | 2 ms | 0.691 / 0.501 ms (CI check run, seed 45), 0.703 / 0.509 ms (seed 1) | 2^14 | 2^14 | `make test TEST=lock_full_ratio LOG2N=14 SEED=45` |
| Phase lock after frequency lock, +20 / -20 ppm | 300 exchanges | 62.3 / 32.0 sync intervals (57 / 30 records) | 2^10 | 2^14 | `make test TEST=lock_10km SEED=43` |
| Frequency lock at the longest interval from +20 ppm, then phase lock after the interval is set to 2^15 | 2 ms, 300 exchanges | 0.186 ms with no SYNC sent, then 58.3 sync intervals (56 records), held over 8 more | 2^10 | 2^24, 2^15 | `lock_long_interval` seed 74 (`+LOCK_SYNC_LOG2=15`) on the `make coverage-build` bench, 411 s wall |
| Steady-state offset over 2,000 exchanges after phase lock (mean, RMS, worst) | within 50 ps, at most 15 ps | 0.01 ps, 5.12 ps, 19.40 ps (3,700 s of simulation in the CI check run) | 2^10 | 2^14 | `make test TEST=steady_state SEED=44` |
| Steady-state offset at the full ratio and the default interval (mean, RMS, worst) | within 50 ps, at most 15 ps | -0.09 ps, 5.48 ps, 12.39 ps over 95 exchanges, not 2,000, because the bench speed then measured fits about 95 into two hours (2,712 s of simulation at a load average of about 15, on the RTL of commit 9c1c7da) | 2^14 | 2^17 | `make steady-full` |
| Delay and offset against the reference model | one LSB | exact on every exchange | 2^10 | 2^14 | `make unit-arith`, `make test TEST=exchange_e2e` |
| Marker arrival across rx resets on random bitslips | constant to the character | -1.56 to +0.39 ps from true arrival over 10 resets (50 in an earlier run, same range) | 2^10 | 2^14 | `make test TEST=latency_resets SEED=3` (`+RESETS=10`) |
| Arrival error over a phase sweep across the wrap (t2, t4, offset) | | 10.26, 9.58, 8.72 ps worst | 2^10 | 2^14 | `make test TEST=phase_sweep SEED=4` |
| Phase lock after the DAC word leaves the lower / upper rail, error back inside the pull range | | 135.0 / 133.0 sync intervals (the test allows 330) | 2^10 | 2^14 | `make test TEST=dac_saturation SEED=42`, `dac_saturation_high SEED=75` |
| Exchanges stamped before a slave seconds rollover and published after it | exact, none freed, discarded or timed out | 3 exchanges, exact, offset within 0.03 ps of true time, none lost | 2^10 | 2^14 | `make test TEST=rollover_entry_open SEED=76` |
| Mixed record from a double marker error does not steer, in PHASE | no step, no DAC load | passes | 2^10 | 2^14, 2^17 | `make test TEST=xchg_marker_seq_double_error SEED=54`, `..._s17` |
| APB outcome by start edge around `rst_n` and `presetn` | Interface Specification, section 4.3 | every edge as specified | 2^10 | 2^14 | `make test TEST=apb_window_rst SEED=71`, `apb_window_presetn` |
| `build_options` on the shipped builds | every build | 6 of 6 pass (default, no_port1, no_pps, no_events, minimal, short_ratio), 97 to 127 s build and 25 to 39 s test each | 2^14 (short_ratio 2^10) | 2^14 | `make options` |
| Bench speed, two nodes, tasks inlined | | 12,000 local-clock cycles/s unloaded, 3,131 at a load average of 18, 8,827 at a load average of about 7 beside the bench with called tasks | 2^10 | | `make speed` |
| Bench speed, two nodes, tasks called | | 9,428 local-clock cycles/s at a load average of about 7 beside the inlined bench (same output), 4,323 at a load average of 12 to 14 | 2^10 | | `make speed` |
| Clean bench build, ccache off, `DV_JOBS=3`, tasks inlined | | 31 min 56 s in all (verilation 4 min 49 s at a load average of 1 to 14, C++ compile 27 min 7 s at about 13), peak 1.77 GB | 2^10 | | `make dv-build` |
| Clean bench build, ccache off, `DV_JOBS=3`, tasks called | | 2 min 12 s in all (verilation 12 s), peak 377 MB, at a load average of about 13 | 2^10 | | `make dv-build` |
| Line / branch coverage of the RTL | 90 % / 90 % | 97.7 % / 96.2 %, test-plan cover points 11 of 12 (`c_dac_rail_high` missed, because the earlier version of its test failed and failing runs are not merged) | 2^10 | 2^14 | `make coverage` |
| Formal proofs (crossing, event FIFO, exchange table, master queue, tx framer, time base) | | 13 of 13 tasks pass: 6 of 6 unbounded, the crossing's two round waits to depth 50 only, every cover reached | | | `make formal` |
| Suite of `dv/tests.list` on the coverage build | every test passes | 56 passed, 3 failed, each listed in `dv/known_issues.list` at the time (`xchg_same_cycle_stamp_followup`, the earlier `dac_saturation_high` and `regs_read_clear`, both changed since and passing alone) | 2^10 | 2^14 | `make coverage` |
| Mutants, all 30 rows | every one killed, proved equivalent or waived (two at most) | 23 killed, 3 proved equivalent (M05, M27, M29), 2 undecided and waived (M01, M02), 2 lines gone (M15, M22), from the CI check run and the reruns of M27, M18, M21 and M26 in the next rows | 2^10 | 2^14 | `make mutants` |
| Top-level mutant rows on the schema bench (13 rows) | | CI check run: M03, M04, M06, M07, M09, M10, M11, M16, M17, M25 killed in 0 to 20 s each. After the `regs_read_clear` change: M03, M04, M18, M21, M26 killed, 75 s with the schema build | 2^10 | 2^14 | `make mutants MUTANTS=M03,M04,M18,M21,M26` |
| Unit-bench mutant rows (10 rows) | | 10 killed, 7 to 143 s each including the unit bench build, 309 s one at a time | 2^10 | 2^14 | `make mutants MUTANTS=M08,M12,M13,M14,M19,M20,M23,M24,M28,M30` |
| Schema bench build | | 2,146 s with two compile jobs at a load average of 14 to 19 and inlined tasks | 2^10 | | `make mutants` |
| Mutant proofs (M05, M29, M27; M01 and M02) | | equivalent in 7, 4 and 12 s (M27 on the master with its role register); undecided in 471 and 418 s, waived | | | `make mutants MUTANTS=M05,M29,M27,M01,M02` |
| Per-landing CI on a clean clone, eight cores | 30 min | 76 min, failed on four mutant rows fixed since (see the known issues), with a layout run beside it | | | `bash .ci/run` |
| Worst setup slack, slow corner, before placement (clk, rx_clk, dmtd_clk, pclk) | 0 ps or more | +306.2, +1149.3, +1098.7, +3558.2 ps on the RTL of commit 79b5de0, synthesis in 369 s | | | `make synth` |
| Cells after synthesis, default build | | 141,084 on the RTL of commit 79b5de0 | | | `make synth` |
| Layout per unit, routed nets, router violations, worst setup and hold slack at WC and BC | all routed, none, 0 ps or more | see the table below | | | `make pnr` |
| Synthesized netlist from unknown state: outputs known after reset | every output | 43 passed, 0 failed on the netlist of commit 79b5de0, in 1,425 s of Icarus at 2.0 GB | 2^14 | | `make gl-xcheck` |
| Synthesized netlist in both nodes, `build_options` seed 36 | passes | passes on the netlist of commit 79b5de0: 15 records, all exact, worst offset error 12.47 ps against true time, 380,929 cycles per node in 401 s and in 312 s in two runs (950 to 1,220 cycles/s) at 28 MB | 2^14 | 2^14 | `make gl-test` |
| Gate-level bench build, three compile jobs | | 732 s in all (`-O1` compile 237 s), 103 MB of C++ in 615 files, peak 4.6 GB in verilation, at a load average of 12 to 13 | 2^14 | | `make gl-build GL_JOBS=3` |
| Protocol models: message / table states and run time | five minutes each | 10,197,664 in 198 s / 519,664 in 120 s | | | `make model` |

The following table lists the units laid out by `make pnr`. The merger,
the framer and the exchange table were laid out with the committed SDC,
the merger and the framer on the current RTL and the table before its held
DELAY_REQ fix. The other units
were laid out while the virtual clocks still carried their latency as
network latency, which clock-tree synthesis dropped. Their figures below
come from `make pnr-signoff` on those layouts with the 200 ps source
latency, and their unrouted nets and router violations from those layouts'
own runs. The DDMTD detector was laid out before the handshake restart
and before its reset was sampled as data. No other unit's RTL has changed since its layout.

| Unit | Cells | Unrouted nets | Router violations | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) |
|------|-------|---------------|-------------------|---------------|--------------|---------------|--------------|
| `wtt_pps_event` | 1,654 | 0 | 0 | +984.2 | +58.1 | +1161.2 | +10.1 |
| `wtt_merger` | 5,594 | 0 | 0 | +450.8 | +62.8 | +406.3 | +14.2 |
| `wtt_timebase` | 6,159 | 0 | 0 | +634.2 | +70.9 | +1010.1 | +14.6 |
| `wtt_framer` | 6,889 | 0 | 0 | +894.1 | +57.8 | +1133.5 | +12.7 |
| `wtt_xchg_arith` | 15,819 | 0 | 0 | +141.8 | +84.0 | +1039.7 | +38.3 |
| `wtt_xchg_master` | 6,128 | 0 | 0 | +561.5 | +83.4 | +986.0 | +15.5 |
| `wtt_ddmtd` | 14,979 | 0 | 0 | +788.8 | +55.8 | +1153.6 | +17.4 |
| `wtt_servo` | 16,431 | 0 | 0 | +156.4 | +81.0 | +968.4 | +36.4 |
| `wtt_xchg_slave` | 11,713 | 0 | 0 | +19.0 | +82.7 | +605.7 | +37.1 |
| `wtt_regs` | third attempt stopped in detailed routing, see the known issues | | | | | | |

## Release

This is not yet release 1.0, because the known-issues list below still
holds a data corruption case. Two bit errors in one marker character can
give a published exchange record that mixes two exchanges (Interface
Specification, section 11.5). The servo is protected from it, but the record
that software reads is wrong. A stale DELAY_REQ can likewise pair two
markers in one record, though only outside the operating conditions of
section 11.2. The other misses listed below (the register file's layout,
units laid out on earlier RTL and phase lock at the longest sync
interval) are stated with their best figures and do not by
themselves hold the release back.

## Known issues

- The per-landing CI misses its 30-minute aim. One check run of `.ci/run`
  on a clean clone of an earlier commit of this RTL, with an empty HOME,
  took 76 minutes on eight cores while a unit layout and the build-options
  runs shared the machine. Lint, elaboration and formal took 3 minutes and
  the bench build 1.5 minutes. The 2,000-exchange steady-state run then took
  3,700 s of simulation on its own core and set the length of the run. The
  coverage build and suite took 47 minutes beside it, and the mutant stage
  69 minutes, of which the M27 proof on the whole exchange engine took the
  full 3,600 s row limit. With the bench tasks called instead of inlined, a
  clean build takes about 2 minutes instead of 32, and the schema bench
  makes the 13 top-level mutant rows cost one build and a few seconds of
  simulation each. A profile of `make speed` puts about 60 % of the run
  time in Verilator's own work for every time step (sampling about 1,900
  values for the assertions, evaluating triggers and resuming timed
  processes), 24 % in the two cores and 6 % in the bench models. Jitter puts
  every edge in its own time step (about 13 per local-clock cycle), so no
  change to the models sped the bench up, and the steady-state run keeps
  the CI above 60 minutes. The C++ optimization level (`-O1`, `-Os`,
  per-file flags), `--threads 2` and `--no-sched-zero-delay` have not been
  measured. On a two-core machine the CI would exceed its time limit.
- Of the 30 mutants, M01 and M02 are waived (`dv/mutants/waivers.tsv`).
  Their proofs on `wtt_framer` end undecided (471 and 418 s in the CI check
  run). The waiver of M01 names a counterexample at depth 46 from an
  earlier proof, which later runs did not reproduce. M15 and M22 have left
  the table, because the handshake restart rewrote their lines.
- M25 survived `xchg_followup_first`, in which no FOLLOW_UP claims the
  slot of an older open entry. The record check of
  `xchg_followup_claims_slot` kills it (wrong t1 on exchange n+4), and the
  row now names that test. M07, M09, M11 and M17 now name
  `xchg_master_queue_full`, which kills each in about 20 s against 36 to
  92 s for `xchg_followup_first` (`make mutants`).
- `+MUTANT=0` on the schema bench was checked only by the seven tests of
  the top-level rows passing, not by comparing its logs with those of the
  product bench.
- M27 (a reset value in the master) is proved equivalent on
  `formal/wtt_xchg_master_env.sv`, the master with the exchange engine's
  registered role and every other input free, in 12 s. On the whole engine
  the proof took 1,208 s on an earlier RTL and did not finish within the
  3,600 s row limit on the current one, which failed the CI check run. On
  the master alone, without the role register, the mutant is observable.
- The CI check run also failed M18, M21 and M26, because their test
  `regs_read_clear` failed without a mutant on the schema bench (its
  link-down check, see below). The test now clears the counters after
  link-up and passed with seeds 72 and 81 to 85, and the three rows were
  killed by it. The full `.ci/run` has not been run again after these
  changes.
- Mutants that only change a reset value are shown equivalent with a Yosys
  miter of the unit and ABC's `dprove`, not with eqy or mcy as the
  requirements name, because eqy's partitioned check fails on the mutated
  flop's own partition.
- `make pnr` has not passed every unit. The register file failed twice at
  clock-tree synthesis, where hold repair reached the buffer limit with
  about 6,000 failing endpoints (worst -239 ps at WC). The cause was the
  SDC. Clock-tree synthesis marked the virtual clocks propagated, which
  dropped their 200 ps latency, so every port path was timed against a
  launch at 0 ps while the unit's five-level clock tree reaches its flops
  after 300 to 345 ps at WC. With the latency given as source latency, the
  third attempt passed clock-tree synthesis with 444 hold buffers (worst
  hold slack +0.02 ps there) and global routing with no setup violation,
  but it was stopped in detailed routing, at 13.4 GB in its first
  optimization pass with 11,203 violations left, when its working time
  ended. It was laid out before the handshake restart, so the register file
  has no signed-off figure on any RTL. The exchange
  table (`wtt_xchg_slave`) meets every check on its second attempt, after
  its entry timers were taken off the asynchronous reset. Its worst setup
  path at WC is not that reset, which has over 1 ns of slack, but the
  combinational path from `merger_slave_stamp` through the table update to
  the count output `slave_top_epoch_bad`. The same path gave the -4.3 ps of
  the first attempt and now has +19.0 ps, after the resizer. Registering the
  count outputs inside the table would give it a whole cycle. The exchange
  engine's own top (role decode, request arbitration and counters) is timed
  only in `make synth`.
- Lock at the longest sync interval (design review DR-3) is tested only in
  part. `lock_long_interval` checks frequency lock at S = 24, where no SYNC
  can be sent before it, and the wait in STEP that follows. Phase lock is
  checked at S = 15 instead, because it needs at least 16 records, which at
  S = 24 is over 2.7 x 10^8 cycles, or about 6 to 25 hours at the bench
  speeds that `make speed` measured. Phase lock at S = 24 has not been run.
- The worst clk setup path before placement runs from the exchange
  engine's registered slave-port decode into the exchange counters and the
  slave table, at +306.2 ps (`make synth` on commit 79b5de0).
- The handshake restart after a reset of one side relies on the
  destination changing one level at a time and on the source acting only
  on two agreeing samples. Metastability is modeled neither in simulation
  nor in the handshake proof, so that argument is not checked by a tool.
- Two bit errors in one marker character can pass the next-word check and
  produce a record that mixes two exchanges (Interface Specification,
  section 11.5). The round-trip bound or the step threshold keeps it from
  steering, as `xchg_marker_seq_double_error` shows at 2^14 and 2^17.
- A DELAY_REQ n still held after its entry was freed, and taken by the
  framer while no entry n holds t2, goes out with no entry to claim it. If a
  new entry n then has its own t3 when the master's answer arrives, that
  DELAY_RESP is stored as its t4 and the record pairs two different markers.
  This needs a SYNC number repeated within about one round trip. After a
  master reset, its quiet period of twice XCHG_TIMEOUT keeps the numbers
  apart when XCHG_TIMEOUT exceeds the round trip and the slave's
  XCHG_TIMEOUT is not above the master's, which are the operating conditions
  of the Interface Specification, section 11.2. No test or proof covers
  the case. A held DELAY_REQ n taken while a new entry n holds t2 is
  counted as that entry's own, which the exchange-table proof checks
  (`one_request` and `held_request` in `make formal`), but no test of the
  two-node bench reaches it.
- With the phase-loop gains for 2^14, a first PHASE entry on an offset of a
  few ns can move the frequency past the unlock threshold, so the servo
  falls back to FREQ once before it locks.
- The cover point `c_dac_rail_high` (the DAC word at its upper rail) is
  reached only by `dac_saturation_high`. Its fixed version passed alone on
  the `make coverage-build` bench but has not been through a
  `make coverage` run, so the figure in the results still counts 11 of 12.
  `c_rollover_entry_open` was hit once in the CI check run.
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
- In simulation a port whose receive clock starts after its reset is
  released can count one link-down event at the start of the run. Every
  flop starts from a random value, and a flop behind a reset synchronizer
  whose output starts at 0 sees no reset edge until its clock runs, so the
  framer's link-up flop can hold a random 1 that the clk side counts as a
  fall once the reset acts. Silicon resets on the level. `regs_read_clear`
  therefore clears the counters after link-up and then checks the exact
  counts of the Interface Specification (two falls on port 0, one on port
  1), so the rule that no link_down is counted before the first link-up is
  not checked in simulation. Verilator's `--x-initial-edge` removes the
  effect but also clocks every bench monitor and assertion on the random
  state at time 0, which failed `random_init`, so it is not used. For the
  same reason the handshake checker's delivery assertion is checked only
  while the destination is out of reset (`build_options` at 2^14 failed on
  it before).
- Several tests read bench-visible state inside the core (the time base
  value, exchange records, servo status and the active calibration) besides
  the ports and registers.
- The order in which a SYNC's receive stamp reaches the exchange engine
  after its FOLLOW_UP cannot be produced from the ports, because the stamp
  always arrives first. `xchg_same_cycle_stamp_followup` fails for that
  reason and is listed in `dv/known_issues.list`. The same-cycle case is
  covered by the exchange-table proof and by the protocol models.
- The message model takes 198 s of its five-minute limit on this machine.
