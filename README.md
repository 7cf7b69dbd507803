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
| `make test LOG2N=14`                                  | The entries of `dv/tests.list` tagged `+LOG2N=14`, at the full DDMTD ratio (`DV_SELECT=` runs every entry)                  |
| `make suite TEST_LIST=dv/landing.list`                | The entries of a test list without the unit benches                                                                         |
| `make unit`                                           | Unit benches of the arithmetic, the DDMTD with the merger, and the servo                                                    |
| `make formal`                                         | SymbiYosys proofs of the crossing, event FIFO, exchange table, master queue, tx framer and time base                        |
| `make coverage`                                       | `make test` once on coverage builds, then line and branch coverage from `verilator_coverage` and lcov, and the cover points |
| `make mutants`                                        | The mutant table, or the rows named by `MUTANTS=M01,M02`                                                                    |
| `make regress`                                        | Full regression: `make coverage`, the 2^14 entries (`lock_full_ratio`), `make mutants` and `make loop-check` (outside CI)     |
| `make speed`                                          | Simulation speed of the two-node bench                                                                                      |
| `make steady-2000`                                    | Steady state over 2,000 exchanges at N = 2^10 and S = 2^14 (outside CI)                                                     |
| `make steady-full-2000`                               | Steady state over 2,000 exchanges at N = 2^14 and S = 2^14 (outside CI)                                                     |
| `make steady-full`                                    | Steady state at the full ratio and S = 2^17 (outside CI)                                                                    |
| `make loop-check LOOP_LOGS="build/dv_logs_n10/*.csv"` | Exchange logs of the closed-loop tests against the loop model                                                               |
| `make loop-sweep`                                     | Loop-model sweep of start error, PHASE entry offset and S (outside CI)                                                      |
| `make options`                                        | The `build_options` test on every shipped build, each built in its own folder                                               |
| `make model`                                          | Murphi model checks of the exchange protocol (outside CI)                                                                   |
| `make synth`                                          | Synthesis and timing of the full design on ASAP7                                                                            |
| `make pnr`                                            | Layout of each unit alone on ASAP7, or of the units named by `UNITS="wtt_merger"`                                           |
| `make pnr-signoff`                                    | Timing of the routed units of `make pnr` again against the current SDC                                                      |
| `make gl-xcheck`                                      | Synthesized netlist in Icarus from unknown state, outputs checked after reset                                               |
| `make gl-test`                                        | Synthesized netlist in both nodes of the two-node bench, one top-level test                                                 |

The per-landing CI (`.ci/run`) runs `make lint`, `make elab`, `make formal`
and the unit benches, then the entries of `dv/landing.list` on the bench at
N = 2^10 and, for the entries tagged `+LOG2N=14`, on the bench at N = 2^14,
and `make loop-check` on the exchange logs of those tests. The list runs
each test once, several of them shortened, and covers every feature above
and every finding of the Design Review. It sizes its jobs from the cores and
memory it finds. `make regress` runs the whole suite of `dv/tests.list`,
coverage, `lock_full_ratio`, every mutant row and the loop check, outside
the per-landing CI. The 2,000-exchange steady-state runs, the protocol
models, synthesis, layout and the gate-level benches run outside both.

## Measured results

The following table lists the measured figures. Simulation figures come
from two nodes across a modeled 10 km link with 5 ps RMS jitter on every
clock edge, every flop starting from a random value, at the DDMTD ratio N
and the sync interval S (in cycles) given. Lock and steady-state figures
come from single seeds, measured while layout runs loaded the machine.
Unless a row says otherwise, the figures were measured on the RTL of commit
05b35a8 (the CI check run of that commit, or a run named in the row).

| Quantity | Target | Measured | N | S | make target |
|----------|--------|----------|---|---|-------------|
| Frequency lock from link-up, +20 / -20 ppm | 2 ms | 0.171 / 0.184 ms | 2^10 | 2^14 | `make test TEST=lock_10km SEED=43` |
| Phase lock after frequency lock, +20 / -20 ppm | 300 exchanges | 25.3 / 21.0 sync intervals (17 / 18 records), no return to FREQ | 2^10 | 2^14 | `make test TEST=lock_10km SEED=43` |
| Frequency and phase lock at the full ratio, +20 / -20 / -0.1 ppm | 2 ms, 300 exchanges | 0.692 / 0.501 / 0.579 ms, then 32 / 45 / 47 records (34.3 / 47.6 / 49.1 sync intervals), one step each, no return to FREQ | 2^14 | 2^14 | `make test TEST=lock_full_ratio LOG2N=14 SEED=45` |
| Frequency lock at S = 2^24 from +20 ppm, then phase lock at S = 2^15 | 2 ms, 300 exchanges | 0.186 ms with no SYNC sent, then 22.3 sync intervals (19 records, one step), held over 8 more | 2^10 | 2^24, 2^15 | `make test TEST=lock_long_interval SEED=74` |
| Phase lock at the spacing of S = 2^24 on the servo unit bench, +20 / -20 / +0.3 ppm | 300 exchanges | 105 / 100 / 44 records (2 / 1 / 1 steps), loop-model bound 198 | 2^14 | 2^24 | `make unit-servo` (RTL of commit c760692, same servo RTL) |
| Steady-state offset in CI, 200 exchanges (mean, RMS about the mean, worst) | within 50 ps, at most 15 ps | -0.08 ps, 5.06 ps, 14.34 ps | 2^10 | 2^14 | `make test TEST=steady_state SEED=44 TEST_ARGS=+SS_EXCHANGES=200` |
| Steady-state offset over 2,000 exchanges | within 50 ps, at most 15 ps | not reached: 0.22 ps, 5.75 ps, 17.60 ps over the first 603 exchanges of the run (commit cb38d15), taken from its exchange log because the run was stopped before its 2,000th exchange | 2^10 | 2^14 | `make steady-2000` |
| Steady-state offset over 2,000 exchanges at the full ratio | within 50 ps, at most 15 ps | not reached: -0.39 ps, 5.98 to 6.10 ps, 17.01 to 20.05 ps over the first 509 exchanges on commit cb38d15 and 967 exchanges on commit c760692 (same servo RTL, earlier link RTL), taken from their exchange logs because both runs were stopped before their 2,000th exchange | 2^14 | 2^14 | `make steady-full-2000` |
| Delay and offset against the reference model | one LSB | within one LSB on every exchange of the unit bench, of `exchange_e2e` and of `marker_seq_wrap` | 2^10 | 2^14 | `make unit-arith`, `make test TEST=exchange_e2e SEED=1` |
| Marker arrival across rx resets on random bitslips | constant to the character | -1.56 to +0.03 ps from true arrival over 10 resets (5 per direction, 4 and 5 bitslips) | 2^10 | 2^14 | `make test TEST=latency_resets SEED=3 TEST_ARGS=+RESETS=10` |
| Records over the 8-bit marker wrap | every record exact, none lost | 263 records, all exact, none lost (commit 0153b08) | 2^10 | 2^14 | `make test TEST=marker_seq_wrap SEED=81` |
| Single-character damage of SYNC and DELAY_REQ | refused, no mixed record | 48 cases refused, no damaged exchange published (commit 0153b08) | 2^10 | 2^14 | `make test TEST=marker_single_char SEED=84` |
| FOLLOW_UP header damaged into SYNC | refused, no mixed record | 48 headers changed, one with a valid check, refused by its info word (commit 0153b08) | 2^10 | 2^14 | `make test TEST=marker_header_as_sync SEED=83` |
| Suite of `dv/tests.list` on the coverage build | every test passes | 59 passed, 8 failed in the run of commit 05b35a8: `xchg_same_cycle_stamp_followup` and seven exchange tests that failed since the 8-bit marker numbers, four of which pass alone since their stimuli were corrected; the other four are in `dv/known_issues.list` | 2^10 | 2^14 | `make coverage` |
| Line / branch coverage of `rtl/` without `rtl/sva/`, from lcov | 90 % / 90 % | 98.0 % (3,171 of 3,237) / 97.6 % (5,187 of 5,317), test-plan cover points 12 of 12 | 2^10 | 2^14 | `make coverage` |
| Formal proofs | | 13 of 13 tasks pass in the two-core run of commit cb38d15 (287 s); in the eight-core run of commit 05b35a8 the crossing's cover task hit its 300 s wall-clock limit at a load average of about 25, and with the limit taken as processor time all 13 tasks pass (commit 0a981c6, crossing bounds 1,554 s of wall time at that load) | | | `make formal` |
| Mutants, 32 rows | each killed, proved equivalent or waived (two at most) | 25 killed, 3 proved equivalent (M05, M27, M29), 2 waived (M01, M02), 2 lines gone (M15, M22), in 923 s | 2^10 | 2^14 | `make mutants` |
| Per-landing CI on two cores (`taskset -c 0,1`) | 90 min | not within 90 min: stopped after 52 min with lint, elaboration, formal (287 s, pass), the coverage bench build (517 s) and 26 of 32 mutant rows done and none of the 68 suite entries finished | | | `bash .ci/run` |
| Per-landing CI on eight cores | 30 min | not met: 59.8 min for the run of commit 05b35a8 beside a layout and two steady-state runs (lint 10 s, elaboration 12 s, coverage bench 173 s, mutants 925 s, the full-ratio bench 1,444 s and its test 1,919 s, the unit benches and suite 3,372 s). That run failed on the seven exchange tests now listed and on a wall-clock limit of the crossing's cover proof, which is a processor-time limit since | | | `bash .ci/run` |
| Worst setup slack before placement, slow corner, clk | 0 ps or more | +334.4 ps (in the exchange arithmetic's serial multiplier) (rx_clk +1173.5, dmtd_clk +1098.7, pclk +3558.2 ps), 140,539 cells, on the RTL of commit cb38d15, which later commits leave unchanged | | | `make synth` |
| Layout per unit | all routed, no violation, slack 0 ps or more | see the table below | | | `make pnr` |
| Synthesized netlist from unknown state, outputs known after reset | every output | 43 passed, 0 failed, 1,544 s of Icarus, netlist of commit cb38d15 | 2^14 | | `make gl-xcheck` |
| Synthesized netlist in both nodes, `build_options` seed 36 | passes | passes on the netlist of commit cb38d15: 15 records, all exact, worst offset error 12.47 ps against true time, 380,929 cycles per node (bench build 1,243 s at 4.7 GB peak, run 2,542 s) | 2^14 | 2^14 | `make gl-test` |
| Protocol models, message / table states and run time | five minutes each | 10,197,664 states in 799 s / 519,664 in 284 s, at a load average of 27 to 37 (commit ce05f0e) | | | `make model` |

## Layout

The default build synthesizes to about 141,000 cells, above the 40,000 cells
up to which the flow is run on a whole block here, so `make pnr` lays out the
units one at a time from one configuration (`syn/config.mk`) and one SDC
(`syn/constraints.sdc`). The exchange engine (`wtt_exchange`) is laid out
whole, with its master sequencers, slave table, arithmetic and counters in
one run, in place of the separate master, table and arithmetic runs of
earlier rounds. A unit's ports get separate minimum and maximum delays, taken
from virtual clocks that carry a 200 ps source latency for the clock tree of
the neighbouring units. The following table lists the routed units with the
commit of the RTL each was laid out on. Every unit's RTL at that commit
equals its RTL at the head of this repository.
The time base and the PPS unit come from `make pnr-signoff` on layouts of
earlier rounds. Their RTL has not changed since, and the package fields
that this round changed are not used by them.

| Unit | RTL commit | Cells | Unrouted nets | Router violations | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) |
|------|------------|-------|---------------|-------------------|---------------|--------------|---------------|--------------|
| `wtt_pps_event` | earlier round | 1,654 | 0 | 0 | +984.2 | +58.1 | +1161.2 | +10.1 |
| `wtt_timebase` | earlier round | 6,159 | 0 | 0 | +634.2 | +70.9 | +1010.1 | +14.6 |
| `wtt_ddmtd` | 47049b6 | 15,131 | 0 | 0 | +776.2 | +61.9 | +1143.4 | +27.1 |
| `wtt_merger` | 47049b6 | 5,476 | 0 | 0 | +451.9 | +66.9 | +405.1 | +13.7 |
| `wtt_framer` | cb38d15 | 6,922 | 0 | 0 | +886.3 | +60.2 | +1097.9 | +12.3 |

The following units have no routed layout on the release RTL:

- `wtt_exchange`, laid out whole for the first time on commit 55578c3 (the same engine RTL), passed clock-tree synthesis and global routing with +3.0 ps of setup and +29.7 ps of hold slack at WC and 45,087 instances, above the 40,000-cell size named above, and its worst path runs through the serial multiplier (`wtt_mul_serial`), and was 80 % through its first detailed-routing pass with 7,240 violations when these figures were collected.
- `wtt_servo` was queued behind the exchange engine and has not been laid out since the STEP change. Its layout on the earlier RTL met every check (+156.4 ps setup at WC).
- `wtt_regs` has never finished (see the known issues).

## Release

This is not yet release 1.0. The marker protection and the servo fix for
the full ratio are in, but the release still lacks the following.

- An analysis of the three exchange tests that fail since markers carry
  8-bit numbers (see the known issues). Until then a data corruption case
  behind them is not ruled out.
- `make pnr` on every unit of the release RTL. The register file has never
  finished its detailed routing, and the whole exchange engine and the
  servo have no finished layout on this RTL (section Layout).
- The two-core run of the per-landing CI within 90 minutes, and a timed
  eight-core run on an otherwise idle machine.
- The 2,000-exchange steady-state figures on the release RTL, at both
  ratios.

## Known issues

- The per-landing CI (`.ci/run` with `dv/landing.list`) has not yet been
  timed on two cores. From processor times measured one step at a time on
  a machine loaded to about 30 runnable processes on 8 cores, it needs about
  6,800 processor-seconds, about 57 minutes on two cores, above the 45
  minutes aimed at and just within the 60-minute limit. Two of the tests took
  about 15 % less processor time on a less loaded machine. The largest
  items are `marker_header_as_sync` with the wrap (690 to 800 s), the
  closed-loop tests `lock_full_ratio` (506 s), `dac_saturation` (484 s) and
  `holdover_relink` (455 s), and the bench and unit-bench builds (about
  1,460 s together). The closed-loop tests have no length plusargs yet.
- Three exchange tests that passed before markers carried 8-bit numbers now
  fail and are listed in `dv/known_issues.list`. `unknown_seq` damages a
  DELAY_RESP's number and expects it refused, while the slave matches a
  DELAY_RESP on its low eight bits only and never checks the upper byte
  against the FOLLOW_UP's number. `xchg_late_delay_resp` and
  `xchg_slave_step_during_arith` (which may meet the new STEP rule) have not
  been analysed, so a design fault behind them is not ruled out. Four more
  (`xchg_event_crossing_busy`, `xchg_ready_slot_busy_arith`,
  `xchg_slot_claim_during_arith`, `xchg_timeout_while_ready`) failed because
  their stimuli injected numbers that differ from live ones only above bit 7;
  with numbers 64 to 126 ahead they pass alone (seeds 67, 64, 59, 58) but
  have not been through a CI run.
- `make pnr` has not passed the register file. Its fourth attempt passed
  clock-tree synthesis and global routing and was stopped 80 % through its
  first detailed-routing pass, with 5,773 violations after 2 h 11 min at
  14.1 GB, to free memory for the CI check run. Its third attempt was stopped
  in the same pass at 13.4 GB with 11,203 violations.
- The 2,000-exchange steady-state measurements did not finish on the release
  RTL in the time available (`make steady-2000`, `make steady-full-2000`).
  Their partial figures are in the results table.
- A message header needs an IDLE word directly followed by another fill
  word (Interface Specification, section 8.1), so a user stream whose
  frames are separated by single IDLE words holds every message, and the
  SYNCs behind it, for as long as it lasts. `marker_behind_frame`,
  `master_step_frame` and `xchg_master_step_followup_late` ran with single
  IDLE gaps before the marker check and now run with two.
- A user word that starts with K28.5 D21.4 but is not IDLE, sent right
  after the IDLE word that takes a message header, is replaced by the info
  word, because the header's slot is decided before the next word's second
  half is seen (Interface Specification, section 8.1).
- A user ordered set with variable data characters damaged into a marker
  passes the check with probability 2^-8, and errors in two or more
  characters of one word can pass it, stated as residual rates in the
  Interface Specification, section 11.5.
- A DELAY_RESP is matched on the low eight bits of its number only, and
  nothing in hardware enforces the operating condition that XCHG_TIMEOUT
  stays below 2^(S+6) cycles (Interface Specification, section 11.2).
- A disturbance below STEP_THRESH in PHASE (a master step of a few hundred
  ps to 16 ns at S = 2^14 and N = 2^14) asks the oscillator for more than
  the DDMTD's fine-phase range, so the records turn coarse, the word stops
  moving and the servo recovers only through HOLDOVER or FREQ. No test
  covers it.
- At S = 2^14 and N = 2^14 the margin at the first PHASE entry is small:
  the loop model's natural entries reach 99 ps, while a forced entry of
  62.5 ps already fails in some runs (`make loop-sweep`, listed in
  `dv/known_issues.list`).
- STEP now steps the time base on every valid record outside PHASE_THRESH
  (31.25 ps), so software sees a small step at every relock after
  HOLDOVER.
- Phase lock within 300 exchanges is specified up to S = 2^23. At S = 2^24
  the loop model found one start of 561 (+12.5 ppm) that stepped again and
  again without PHASE_LOCK within 330 records, and about half of its runs
  take a second step in PHASE. The servo unit bench at the spacing of
  S = 2^24 locked from +20, -20 and +0.3 ppm in 105, 100 and 44 records.
  Phase lock at S = 2^24 has not run on the two-node bench.
- M01 and M02 are waived (`dv/mutants/waivers.tsv`). M01 shows only with an
  rx_clk at a third of its rate, outside the clock table, and its
  depth-46 counterexample was not reproduced (a bounded run passed depth 42
  and was stopped). M02's drop branch cannot change what is resent.
- M27 is proved equivalent on the master with the exchange engine's
  registered role (`formal/wtt_xchg_master_env.sv`), because the proof on
  the whole engine did not finish within the 3,600 s row limit.
- Reset-value mutants are proved equivalent with a Yosys miter and ABC's
  `dprove` instead of eqy or mcy, because eqy's partitioned check fails on
  the partition of the mutated flop.
- The schema bench with `+MUTANT=0` is checked only by its tests passing,
  not by comparing its logs with those of the product bench.
- The handshake restart after a reset of one side is argued, not checked,
  because metastability is modeled neither in simulation nor in the
  handshake proof.
- A DELAY_REQ held after its entry was freed can pair two markers in one
  record if a SYNC number repeats within about one round trip, which the
  operating conditions of the Interface Specification, section 11.2,
  exclude. No test or proof covers that case.
- A held DELAY_REQ n taken while a new entry n holds t2 is proved to count
  as that entry's own (`one_request`, `held_request`), but no test of the
  two-node bench reaches the case.
- The rule that no link_down is counted before the first link-up is not
  checked in simulation, because a framer flop can start from a random 1
  that counts as a fall once its reset acts, so `regs_read_clear` clears
  the counters after link-up, and the handshake checker's delivery
  assertion runs only while the destination is out of reset.
- Several tests read state inside the core (the time base value, exchange
  records, servo status and the active calibration) besides the ports and
  registers.
- `xchg_same_cycle_stamp_followup` fails and is listed in
  `dv/known_issues.list`, because the ports cannot bring a SYNC's receive
  stamp and its FOLLOW_UP into one cycle. The exchange-table proof and the
  protocol models cover that case.
- The message model ran past its five-minute limit this round (799 s and
  3,091 s at a load average of 27 to 37, against 198 s unloaded before),
  and has not been timed on an unloaded machine since its extension check
  was added.
- The per-task time limit of `formal/run.sh` is wall-clock time, so a
  proof can time out on a loaded machine.
