# Wasatch-TTC

Wasatch-TTC is a two-port, sub-nanosecond time-transfer and servo core for
fiber-linked instrument nodes, written in SystemVerilog for the ASAP7 PDK.
It shares an 8b/10b link with user traffic, exchanges timing markers and
messages with its neighbours as four-character ordered sets, computes the
one-way delay and the offset to its upstream master, and disciplines the
local oscillator through a 20-bit DAC word. It keeps time as 48-bit seconds,
nanoseconds and a 16-bit fraction of a nanosecond, and drives a PPS output
and four event-timestamp inputs. Firmware controls it over APB4. The
Interface Specification gives the ports, registers and every rule that
verification needs. The testbench and its checks are described in the
Verification Environment document, and the review findings with their tests
in the Design Review.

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
- Markers that carry an 8-bit sequence number and a check character over
  their type and number, and messages of nine ordered sets that carry a
  16-bit sequence number under CRC-16.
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

The repository is laid out as follows.

| Path           | Contents                                                            |
|----------------|---------------------------------------------------------------------|
| `rtl/`         | Design sources and the file lists                                   |
| `rtl/lib/`     | Synchronizer, handshake, RAM and serial arithmetic wrappers         |
| `rtl/sva/`     | Bound assertion checkers                                            |
| `dv/tb/`       | Two-node testbench and true-time monitor                            |
| `dv/bfm/`      | APB, link and PCS, VCXO and traffic models                          |
| `dv/ref/`      | Reference models of the exchange arithmetic and the servo           |
| `dv/unit/`     | Unit benches of the arithmetic, DDMTD with merger and servo         |
| `dv/loop/`     | NumPy and SciPy model of the servo loop and its log check           |
| `dv/tests/`    | Top-level tests                                                     |
| `dv/scripts/`  | Suite runner                                                        |
| `dv/coverage/` | Coverage flow, exclusions and cover points                          |
| `dv/model/`    | Murphi models of the exchange protocol                              |
| `dv/mutants/`  | Mutation table, waivers and script                                  |
| `dv/gl/`       | Gate-level benches of the synthesized netlist                       |
| `formal/`      | SymbiYosys proofs, their properties and their sizes                 |
| `doc/`         | Interface Specification, verification environment and design review |
| `sw/`          | C register header                                                   |
| `syn/`         | Synthesis and layout configuration and constraints                  |
| `.ci/`         | CI entry point                                                      |

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
Verible, Icarus Verilog, rumur, lcov, NumPy with SciPy, and the OpenROAD
flow for ASAP7. The following table lists the make targets.

| Command                                               | What it does                                                                                                                |
|-------------------------------------------------------|-----------------------------------------------------------------------------------------------------------------------------|
| `make lint`                                           | Verilator `-Wall` and slang on every shipped build                                                                          |
| `make elab`                                           | Yosys elaboration, checked for latches, loops and undriven or multiply driven nets                                          |
| `make test`                                           | Unit benches, then the suite of `dv/tests.list`, with a pass and fail count                                                 |
| `make test TEST=phase_sweep SEED=4`                   | One test with one seed (plusargs in `TEST_ARGS`)                                                                            |
| `make test LOG2N=14`                                  | The suite at the full DDMTD ratio (CI uses 10)                                                                              |
| `make unit`                                           | Unit benches of the arithmetic, the DDMTD with the merger, and the servo                                                    |
| `make formal`                                         | SymbiYosys proofs of the crossing, event FIFO, exchange table, master queue, tx framer and time base                        |
| `make coverage`                                       | `make test` once on coverage builds, then line and branch coverage from `verilator_coverage` and lcov, and the cover points |
| `make mutants`                                        | The mutant table, or the rows named by `MUTANTS=M01,M02`                                                                    |
| `make speed`                                          | Simulation speed of the two-node bench                                                                                      |
| `make steady-2000`                                    | Steady state over 2,000 exchanges at N = 2^10 and S = 2^14 (outside CI)                                                     |
| `make steady-full-2000`                               | Steady state over 2,000 exchanges at N = 2^14 and S = 2^14 (outside CI)                                                     |
| `make steady-full`                                    | Steady state at the full ratio and S = 2^17 (outside CI)                                                                    |
| `make loop-check LOOP_LOGS="build/dv_logs_n10/*.csv"` | Exchange logs of the closed-loop tests against the loop model                                                               |
| `make options`                                        | The `build_options` test on every shipped build, each built in its own folder                                               |
| `make model`                                          | Murphi model checks of the exchange protocol (outside CI)                                                                   |
| `make synth`                                          | Synthesis and timing of the full design on ASAP7                                                                            |
| `make pnr`                                            | Layout of each unit alone on ASAP7, or of the units named by `UNITS="wtt_merger"`                                           |
| `make pnr-signoff`                                    | Timing of the routed units of `make pnr` again against the current SDC                                                      |
| `make gl-xcheck`                                      | Synthesized netlist in Icarus from unknown state, outputs checked after reset                                               |
| `make gl-test`                                        | Synthesized netlist in both nodes of the two-node bench, one top-level test                                                 |

CI (`.ci/run`) runs `make lint`, `make elab` and `make formal`, then
`make coverage` (the unit benches and the suite, once), a steady-state run
shortened to at least 200 exchanges, `lock_full_ratio` at the full ratio and
`make mutants`. The 2,000-exchange steady-state runs, the protocol models,
synthesis, layout and the gate-level benches run outside CI.

## Measured results

The following table lists the measured figures. They were measured on the
RTL of commit 79b5de0, which later commits have not changed, except where a
row says earlier RTL or names another commit.
Simulation figures come from two nodes across a modeled 10 km link with 5 ps
RMS jitter on every clock edge, every flop starting from a random value, at
the DDMTD ratio N and the sync interval S (in cycles) given. Lock and
steady-state figures come from single seeds, measured while other builds
loaded the machine.

| Quantity                                                                         | Target                                                 | Measured                                                                                                                                                                                | N                       | S          | make target                                                                       |
|----------------------------------------------------------------------------------|--------------------------------------------------------|-----------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------|-------------------------|------------|-----------------------------------------------------------------------------------|
| Frequency lock from link-up, +20 / -20 ppm                                       | 2 ms                                                   | 0.171 / 0.212 ms (earlier RTL)                                                                                                                                                          | 2^10                    | 2^14       | `make test TEST=lock_10km SEED=43`                                                |
| Phase lock after frequency lock, +20 / -20 ppm                                   | 300 exchanges                                          | 62.3 / 32.0 sync intervals, 57 / 30 records (earlier RTL)                                                                                                                               | 2^10                    | 2^14       | `make test TEST=lock_10km SEED=43`                                                |
| Frequency lock at the full ratio, +20 / -20 ppm                                  | 2 ms                                                   | 0.691 / 0.501 ms                                                                                                                                                                        | 2^14                    | 2^14       | `make test TEST=lock_full_ratio LOG2N=14 SEED=45`                                 |
| Frequency lock at the longest interval from +20 ppm, then phase lock at S = 2^15 | 2 ms, 300 exchanges                                    | 0.186 ms with no SYNC sent, then 58.3 sync intervals (56 records), held over 8 more (earlier RTL, coverage bench)                                                                       | 2^10                    | 2^24, 2^15 | `make test TEST=lock_long_interval SEED=74`                                       |
| Steady-state offset over 2,000 exchanges after phase lock (mean, RMS, worst)     | mean within 50 ps, RMS at most 15 ps                   | 0.01 ps, 5.12 ps, 19.40 ps in 3,700 s of simulation                                                                                                                                     | 2^10                    | 2^14       | `make steady-2000`                                                                |
| Steady-state offset at the full ratio (mean, RMS, worst)                         | mean within 50 ps, RMS at most 15 ps                   | -0.09 ps, 5.48 ps, 12.39 ps over 95 exchanges in 2,712 s of simulation (RTL of commit 9c1c7da)                                                                                          | 2^14                    | 2^17       | `make steady-full`                                                                |
| Delay and offset against the reference model                                     | one LSB                                                | exact on every exchange (earlier RTL)                                                                                                                                                   | 2^10                    | 2^14       | `make unit-arith`, `make test TEST=exchange_e2e`                                  |
| Marker arrival across rx resets on random bitslips                               | constant to the character                              | -1.56 to +0.39 ps from true arrival over 10 resets, the same range over 50 (earlier RTL)                                                                                                | 2^10                    | 2^14       | `make test TEST=latency_resets SEED=3` (50 resets, `TEST_ARGS=+RESETS=10` for 10) |
| Arrival error over a phase sweep across the wrap (t2, t4, offset)                |                                                        | 10.26, 9.58, 8.72 ps worst (earlier RTL)                                                                                                                                                | 2^10                    | 2^14       | `make test TEST=phase_sweep SEED=4`                                               |
| Phase lock after the DAC word leaves the lower / upper rail                      |                                                        | 135.0 / 133.0 sync intervals (the test allows 330)                                                                                                                                      | 2^10                    | 2^14       | `make test TEST=dac_saturation SEED=42`, `dac_saturation_high SEED=75`            |
| Exchanges stamped before a slave seconds rollover and published after it         | exact, none lost                                       | 3 exchanges, exact, offset within 0.03 ps of true time, none lost                                                                                                                       | 2^10                    | 2^14       | `make test TEST=rollover_entry_open SEED=76`                                      |
| Mixed record from a double marker error does not steer, in PHASE                 | no step, no DAC load                                   | passes in the CI check run                                                                                                                                                              | 2^10                    | 2^14, 2^17 | `make test TEST=xchg_marker_seq_double_error SEED=54`, `..._s17`                  |
| APB outcome by start edge around `rst_n` and `presetn`                           | Interface Specification, section 4.3                   | every edge as specified                                                                                                                                                                 | 2^10                    | 2^14       | `make test TEST=apb_window_rst SEED=71`, `apb_window_presetn SEED=72`             |
| `build_options` on the shipped builds                                            | every build                                            | 6 of 6 pass, 97 to 127 s build and 25 to 39 s test each                                                                                                                                 | 2^14 (short_ratio 2^10) | 2^14       | `make options`                                                                    |
| Suite of `dv/tests.list` on the coverage build                                   | every test passes                                      | 56 passed, 3 failed, each listed as a known issue at the time (`xchg_same_cycle_stamp_followup`, and `dac_saturation_high` and `regs_read_clear`, both changed since and passing alone) | 2^10                    | 2^14       | `make coverage`                                                                   |
| Line / branch coverage of the RTL                                                | 90 % / 90 %                                            | 97.7 % / 96.2 %, cover points 11 of 12 (`c_dac_rail_high` missed)                                                                                                                       | 2^10                    | 2^14       | `make coverage`                                                                   |
| Formal proofs                                                                    |                                                        | 13 of 13 tasks pass, 6 of 6 unbounded, the crossing's two round bounds to depth 50, every cover reached                                                                                 |                         |            | `make formal`                                                                     |
| Mutants, all 30 rows                                                             | each killed, proved equivalent or waived (two at most) | 23 killed, 3 proved equivalent (M05, M27, M29), 2 undecided and waived (M01, M02), 2 lines gone (M15, M22)                                                                              | 2^10                    | 2^14       | `make mutants`                                                                    |
| Top-level mutant rows on the schema bench (13 rows)                              |                                                        | 13 killed, 10 in 0 to 20 s each in the CI check run, and M18, M21 and M26 after the `regs_read_clear` change (75 s for five rows with the schema build)                                 | 2^10                    | 2^14       | `make mutants MUTANTS=M03,M04,M18,M21,M26`                                        |
| Unit-bench mutant rows (10 rows)                                                 |                                                        | 10 killed, 7 to 143 s each including the unit bench build (earlier RTL)                                                                                                                 |                         |            | `make mutants MUTANTS=M08,M12,M13,M14,M19,M20,M23,M24,M28,M30`                    |
| Mutant proofs (M05, M29, M27, M01, M02)                                          |                                                        | equivalent in 7, 4 and 12 s, undecided in 471 and 418 s                                                                                                                                 |                         |            | `make mutants MUTANTS=M05,M29,M27,M01,M02`                                        |
| Per-landing CI on a clean clone, eight cores                                     | 30 min                                                 | 76 min beside a layout run, failed on four mutant rows fixed since                                                                                                                      |                         |            | `bash .ci/run`                                                                    |
| Bench speed, two nodes                                                           |                                                        | 4,323 local-clock cycles/s at a load average of 12 to 14, 9,428 at about 7 (earlier RTL)                                                                                                | 2^10                    |            | `make speed`                                                                      |
| Clean bench build, three compile jobs, no compiler cache                         |                                                        | 2 min 12 s (verilation 12 s), peak 377 MB, at a load average of about 13 (earlier RTL)                                                                                                  | 2^10                    |            | `make dv-build DV_JOBS=3 OBJCACHE=`                                               |
| Worst setup slack before placement, slow corner (clk, rx_clk, dmtd_clk, pclk)    | 0 ps or more                                           | +306.2, +1149.3, +1098.7, +3558.2 ps, synthesis in 369 s                                                                                                                                |                         |            | `make synth`                                                                      |
| Cells after synthesis, default build                                             |                                                        | 141,084                                                                                                                                                                                 |                         |            | `make synth`                                                                      |
| Layout per unit                                                                  | all routed, no violation, slack 0 ps or more           | see the table below                                                                                                                                                                     |                         |            | `make pnr`                                                                        |
| Synthesized netlist from unknown state, outputs known after reset                | every output                                           | 43 passed, 0 failed, in 1,425 s of Icarus at 2.0 GB                                                                                                                                     | 2^14                    |            | `make gl-xcheck`                                                                  |
| Synthesized netlist in both nodes, `build_options` seed 36                       | passes                                                 | passes, 15 records, all exact, worst offset error 12.47 ps against true time, 380,929 cycles per node in 312 to 401 s                                                                   | 2^14                    | 2^14       | `make gl-test`                                                                    |
| Gate-level bench build, three compile jobs                                       |                                                        | 732 s, 103 MB of C++, peak 4.6 GB, at a load average of 12 to 13                                                                                                                        | 2^14                    |            | `make gl-build GL_JOBS=3`                                                         |
| Protocol models, message / table states and run time                             | five minutes each                                      | 10,197,664 states in 198 s / 519,664 in 120 s                                                                                                                                           |                         |            | `make model`                                                                      |

## Layout

The default build synthesizes to about 141,000 cells, above the 40,000 cells
up to which the flow is run on a whole block here, so `make pnr` lays out the
units one at a time from one configuration (`syn/config.mk`) and one SDC
(`syn/constraints.sdc`). A unit's ports get separate minimum and maximum
delays, taken from virtual clocks that carry a 200 ps source latency for the
clock tree of the neighbouring units. The following table lists the units
that were routed. The merger, the framer and the exchange table were laid
out with the current SDC, the first two on the current RTL and the table
before its held DELAY_REQ fix. The other units were laid out while the
virtual clocks carried their latency as network latency, which clock-tree
synthesis drops, and their figures come from `make pnr-signoff` with the
current SDC. Of these, the DDMTD detector was laid out before the handshake
restart and before its resets were sampled as data. The register file is
missing, because its layout did not finish.

| Unit              | Cells  | Unrouted nets | Router violations | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) |
|-------------------|--------|---------------|-------------------|---------------|--------------|---------------|--------------|
| `wtt_pps_event`   | 1,654  | 0             | 0                 | +984.2        | +58.1        | +1161.2       | +10.1        |
| `wtt_merger`      | 5,594  | 0             | 0                 | +450.8        | +62.8        | +406.3        | +14.2        |
| `wtt_timebase`    | 6,159  | 0             | 0                 | +634.2        | +70.9        | +1010.1       | +14.6        |
| `wtt_framer`      | 6,889  | 0             | 0                 | +894.1        | +57.8        | +1133.5       | +12.7        |
| `wtt_xchg_arith`  | 15,819 | 0             | 0                 | +141.8        | +84.0        | +1039.7       | +38.3        |
| `wtt_xchg_master` | 6,128  | 0             | 0                 | +561.5        | +83.4        | +986.0        | +15.5        |
| `wtt_ddmtd`       | 14,979 | 0             | 0                 | +788.8        | +55.8        | +1153.6       | +17.4        |
| `wtt_servo`       | 16,431 | 0             | 0                 | +156.4        | +81.0        | +968.4        | +36.4        |
| `wtt_xchg_slave`  | 11,713 | 0             | 0                 | +19.0         | +82.7        | +605.7        | +37.1        |

## Release

This is not yet release 1.0, because the known issues below still hold a
data corruption case. Two bit errors in one marker character can give a
published exchange record that mixes two exchanges (Interface
Specification, section 11.5). The servo is protected from it, but the
record that software reads is wrong.

A release also needs `make pnr` to pass on every unit, which the register
file has not done.

## Known issues

- The per-landing CI has not been shown within its 30-minute aim, because
  its only full run took 76 minutes on eight cores beside a layout run. That
  run spent 3,700 s in the 2,000-exchange steady state, which CI now
  shortens, and `.ci/run` has not been timed again since.
- M01 and M02 are waived (`dv/mutants/waivers.tsv`), because their
  equivalence proofs on `wtt_framer` end undecided. An earlier proof of M01
  found a counterexample at depth 46 that was not examined and that later
  runs did not reproduce.
- M27 is proved equivalent on the master with the exchange engine's
  registered role (`formal/wtt_xchg_master_env.sv`), because the proof on
  the whole engine did not finish within the 3,600 s row limit.
- Reset-value mutants are proved equivalent with a Yosys miter and ABC's
  `dprove` instead of eqy or mcy, because eqy's partitioned check fails on
  the partition of the mutated flop.
- The schema bench with `+MUTANT=0` is checked only by its tests passing,
  not by comparing its logs with those of the product bench.
- `make pnr` has not passed the register file. Its third attempt was
  stopped in detailed routing at 13.4 GB with 11,203 violations left, on RTL
  before the handshake restart.
- The exchange table and the DDMTD detector were laid out on earlier RTL,
  and six units were timed again with `make pnr-signoff` instead of being
  laid out again, so the layout table is not a sign-off of the current RTL.
- The exchange engine's own top (role decode, request arbitration and
  counters) is not laid out as a unit and is timed only in `make synth`.
- Phase lock at S = 2^24 has not been run on the two-node bench, because
  its 16 records need over 2.7 x 10^8 cycles (6 to 25 hours of simulation),
  so `lock_long_interval` checks phase lock at S = 2^15.
- The full-ratio steady state has measured 95 exchanges, not 2,000,
  because only about 95 fit into two hours at the measured bench speed.
- The handshake restart after a reset of one side is argued, not checked,
  because metastability is modeled neither in simulation nor in the
  handshake proof.
- Two bit errors in one marker character can pass the next-word check and
  give a record that mixes two exchanges (Interface Specification, section
  11.5). The round-trip bound or the step threshold keeps it from steering,
  as `xchg_marker_seq_double_error` shows at S = 2^14 and 2^17.
- A DELAY_REQ held after its entry was freed can pair two markers in one
  record if a SYNC number repeats within about one round trip, which the
  operating conditions of the Interface Specification, section 11.2,
  exclude. No test or proof covers that case.
- A held DELAY_REQ n taken while a new entry n holds t2 is proved to count
  as that entry's own (`one_request`, `held_request`), but no test of the
  two-node bench reaches the case.
- With the phase-loop gains for N = 2^14, the first PHASE entry on an
  offset of a few ns can move the frequency past the unlock threshold, so
  the servo falls back to FREQ once before it locks.
- The cover point `c_dac_rail_high` is reached only by
  `dac_saturation_high`, whose passing version has not been through
  `make coverage`, so the coverage figure counts 11 of 12 cover points.
- The rule that no link_down is counted before the first link-up is not
  checked in simulation, because a framer flop can start from a random 1
  that counts as a fall once its reset acts, so `regs_read_clear` clears
  the counters after link-up.
  For the same reason the handshake checker's delivery assertion runs only
  while the destination is out of reset.
- Several tests read state inside the core (the time base value, exchange
  records, servo status and the active calibration), which the Interface
  Specification does not define, besides the ports and registers.
- `xchg_same_cycle_stamp_followup` fails and is listed in
  `dv/known_issues.list`, because the ports cannot bring a SYNC's receive
  stamp and its FOLLOW_UP into one cycle. The exchange-table proof and the
  protocol models cover that case.
- The message model takes 198 s of its five-minute limit on this machine,
  so it has little room to grow before it must be cut down.
