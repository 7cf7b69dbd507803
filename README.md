# Wasatch-TTC

Wasatch-TTC is a two-port, sub-nanosecond time-transfer and servo core for
fiber-linked instrument nodes, written in SystemVerilog for the ASAP7 PDK.
The Interface Specification gives its ports, registers and every rule that
verification needs. The Verification Environment document describes the
testbench and the measurement conditions, and the Design Review lists the
review findings with their tests.

## Block diagram

```
                 +--------------------------------------------------------------+
                 |                           wtt_core                           |
  user_tx[p] --->|--> framer tx [p] ------------------------------------------->|---> pcs_tx[p]
                 |       ^ requests      | tx stamps                            |
                 |       |               v                                      |
                 |    +----------------------+    records    +-------------+    |
                 |    |   exchange engine    |-------------->|    servo    |--->|---> dac_word, dac_load
                 |    +----------------------+               +-------------+    |
                 |       ^ messages      ^ t_rx      freq error ^     | steps   |
                 |       |               |                      |     v         |
  pcs_rx[p] ---->|--> framer rx [p] --> merger [p]              |  time base    |
  user_rx[p] <---|<--   (rx_clk[p])     ^ fine phase            |  (time and    |
  dmtd_clk ----->|--> DDMTD detector ---+-----------------------+  epoch to all)|
                 |                                                    v         |
  ev_in -------->|--------------------------------------------> PPS and events  |---> pps_out, pps_delay_code
  APB4, irq <--->|<-> register file (configuration, status, records, FIFOs)     |
                 +--------------------------------------------------------------+
```

## Features

- Two link ports (MASTER, SLAVE or DISABLED, one slave at most) that share an 8b/10b link with user traffic.
- Markers and messages as four-character ordered sets in place of fill words, never inside a frame, stamped to the character.
- Markers with an 8-bit number and a check over type and number, messages of nine words with a 16-bit number under CRC-16.
- DDMTD detector with deglitching, edge tags, fine phase in 1/16384 of a period and exact frequency error over +/-20 ppm.
- Coarse-fine merger that resolves the one-cycle ambiguity near the phase wrap from a table of phase ranges.
- Exchange engine with four exchanges in flight, 8-bit epochs, and delay and offset exact in 64 bits from a 128-bit product.
- Time base of 48-bit seconds, nanoseconds and 16-bit fraction, with rollover, slew and one-cycle steps at 533.33 MHz.
- Servo with a frequency loop and a bounded, frequency-aided phase loop, a 20-bit DAC word, lock detection and holdover.
- PPS with a 9-bit delay code, four event inputs with eight-deep FIFOs, and APB4 registers (`sw/wtt_regs.h`).

## Build options

The top module `wtt_core` has the following parameters. A left-out feature
keeps its ports, drives zeros and reads as zero, and FEATURES reports the build.

| Parameter    | Default | Meaning                                           |
|--------------|---------|---------------------------------------------------|
| `Port1En`    | 1       | Build the second port                             |
| `PpsEn`      | 1       | Build the PPS output                              |
| `EventsEn`   | 1       | Build the event inputs                            |
| `DdmtdLog2N` | 14      | DDMTD ratio N = 2^DdmtdLog2N (10 gives 1024/1025) |

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Verible, Icarus
Verilog, rumur, lcov, NumPy with SciPy, and the OpenROAD flow for ASAP7. The folders are
listed in the Verification Environment, section 1.7. The following table lists the make targets.

| Command                                               | What it does                                                                                                                |
|-------------------------------------------------------|-----------------------------------------------------------------------------------------------------------------------------|
| `make lint`, `make elab`                              | Verilator `-Wall` and slang on every shipped build, and Yosys elaboration checked for latches, loops and bad nets           |
| `make test`                                           | Unit benches, then `dv/tests.list` with pass and fail counts, or one test by `TEST`, `SEED` and `TEST_ARGS`; `LOG2N=14` runs the entries tagged `+LOG2N=14` |
| `make suite TEST_LIST=dv/landing.list`                | The entries of a test list without the unit benches                                                                         |
| `make unit`                                           | Unit benches of the arithmetic, the DDMTD with the merger, and the servo                                                    |
| `make formal`                                         | SymbiYosys proofs of the crossing, event FIFO, exchange table, master queue, tx framer and time base                        |
| `make formal-apb`                                     | SymbiYosys proof of the APB slave and both crossings around presetn, outside CI until its two-core cost is measured        |
| `make coverage`                                       | `make test` once on coverage builds, then line and branch coverage from `verilator_coverage` and lcov, and the cover points |
| `make mutants`                                        | The mutant table, or the rows named by `MUTANTS=M01,M02`                                                                    |
| `make regress`                                        | Full regression before a release and after large RTL changes: every test of `dv/tests.list`, coverage with lcov and the enforced cover points, every mutant row, `lock_full_ratio` at N = 2^14 and the loop check |
| `make speed`                                          | Simulation speed of the two-node bench                                                                                      |
| `make steady-2000`, `steady-full-2000`, `steady-full` | Steady state over 2,000 exchanges at S = 2^14 and N = 2^10 or 2^14, and at the full ratio and S = 2^17                      |
| `make loop-check LOOP_LOGS="build/dv_logs_n10/*.csv"` | Exchange logs of the closed-loop tests against the loop model (`make loop-sweep`: sweep of start error, entry offset and S) |
| `make options`                                        | The `build_options` test on every shipped build, each built in its own folder                                               |
| `make model`                                          | Murphi model checks of the exchange protocol                                                                                |
| `make synth`                                          | Synthesis and timing of the full design on ASAP7                                                                            |
| `make pnr`, `make pnr-signoff`                        | Layout of each unit alone on ASAP7 (or of `UNITS="wtt_merger"`), and the routed units timed again against the current SDC   |
| `make gl-xcheck`, `make gl-test`                      | Synthesized netlist in Icarus from unknown state, checked after reset, and in both nodes for one top-level test            |

`.ci/run` runs lint, elab, formal, the unit benches, `dv/landing.list` and `make loop-check`. `make regress`
holds the rest, and layout, the gate-level checks and the 2,000-exchange runs stay outside CI.

## Measured results

The following table lists the measured figures with the make target and commit of each
run, under the conditions of the Verification Environment, section 10. After d2a6402 the RTL
changed in the APB slave's response path, the framer's count bus and the PPS and event
configuration flops of builds without those features (commits f558b44 to 03436e3). Rows of
earlier commits were not run again on that RTL.

| Quantity | Target | Measured | N | S | make target | Commit |
|----------|--------|----------|---|---|-------------|--------|
| Frequency lock from link-up, then phase lock, +20 / -20 / -0.1 ppm | 2 ms, 300 exchanges | 0.692 / 0.501 / 0.578 ms, then 30 / 30 / 31 records, one step each, no return to FREQ | 2^14 | 2^14 | `make test TEST=lock_full_ratio LOG2N=14 SEED=45` | f417444 |
| The same at S = 2^17, +20 / -20 ppm | 2 ms, 300 exchanges | 0.704 / 0.513 ms, then 46 / 43 records, one step each, no return to FREQ | 2^14 | 2^17 | `lock_full_ratio` seeds 46 and 47 of `dv/tests.list` | f417444 |
| Master time step under a locked slave, +100 / -100 ps | stays in PHASE, records fine | PHASE_LOCK held, back inside PHASE_THRESH after 43 / 42 exchanges, peak 106.0 / 99.7 ps, no coarse record | 2^14 | 2^14 | `master_step_bound` seeds 91, 92 | f417444 |
| Master time step, +2 / -2 / +2.9 ns (STEP_THRESH 3 ns), and +3.2 ns | stays in PHASE and relocks, or one step | PHASE_LOCK falls after 5 records, locked again after 199 / 196 / 275 exchanges, 163 / 163 / 238 records at the bound, every record fine, no slave step; at 3.2 ns one step after 4 large records, relock 16 exchanges later | 2^14 | 2^14 | `master_step_bound` seeds 93 to 96 | f417444 |
| Master oscillator change, +0.5 / -0.5 ppm | follows, records fine | PHASE_LOCK held, back inside PHASE_THRESH after 58 / 59 exchanges, peak 115.4 / 140.3 ps, no coarse record | 2^14 | 2^14 | `master_freq_change` seeds 97, 98 | f417444 |
| Loop-model sweep, S = 2^14 to 2^23, residual error and entry offsets up to STEP_THRESH | PHASE_LOCK, no HOLDOVER or FREQ | passes, 960 runs per S: natural entries 51 to 123 records, forced entries 327 to 380 | 2^14 | 2^14 to 2^23 | `make loop-sweep` | 248f0bf |
| Phase lock at the spacing of S = 2^24 on the servo unit bench, +20 / -20 / +0.3 ppm | 300 exchanges | 101 / 100 / 44 records, one step each | 2^14 | 2^24 | `make unit-servo` | 9cbf066 |
| Steady-state offset over 2,000 exchanges (mean, RMS about the mean, worst) | within 50 ps, at most 15 ps | 0.04 ps, 5.15 ps, 19.60 ps, after PHASE_LOCK in 122 records with no step | 2^10 | 2^14 | `make steady-2000` | d2a6402 |
| The same at the full ratio | within 50 ps, at most 15 ps | 0.12 ps, 5.32 ps, 21.18 ps, after PHASE_LOCK in 89 records with no step | 2^14 | 2^14 | `make steady-full-2000` | d2a6402 |
| Delay and offset against the reference model | one LSB | within one LSB on every exchange of the unit bench, of `exchange_e2e` and of `marker_seq_wrap` | 2^10 | 2^14 | `make unit-arith`, `make test TEST=exchange_e2e SEED=1` | 05b35a8 |
| Marker arrival across rx resets on random bitslips | constant to the character | -1.56 to +0.39 ps from true arrival over 50 resets, 14 and 15 bitslips | 2^10 | 2^14 | `make test TEST=latency_resets SEED=3` | 59122fa |
| Marker protection: records over the 8-bit wrap / single-character damage / header damaged into SYNC | every record exact / refused, no mixed record | 263 records, all exact / 48 cases refused / 48 headers changed, one with a valid check, refused | 2^10 | 2^14 | `marker_seq_wrap` 81, `marker_single_char` 84, `marker_header_as_sync` 83 | 0153b08 |
| XCHG_TIMEOUT at 0xFFFFFFFF with DELAY_RESPs lost over 2^7 sync numbers | no mixed record | 165 records judged, none mixed, three entries timed out 983,686 to 983,759 cycles after their SYNC | 2^10 | 2^14 | `make test TEST=xchg_timeout_limit SEED=88` | 8d2f4eb |
| Per-landing CI on two cores (`taskset -c 0,1`, clean clone, empty HOME) | 60 min | 55.3 min (3,318 s), every step passes, 48 runs pass and one known issue corrected since, on a loaded machine (section 10.4) | | | `bash .ci/run` | fee7f78 |
| Full regression: `dv/tests.list` on coverage builds, entries at N = 2^14, mutant rows | every test, mutant and log passes | 78 of 80 entries pass (`xchg_same_cycle_stamp_followup` known, `xchg_ready_order` stimulus fixed later), lines 98.0 %, branches 97.5 %, 12 of 12 cover points; mutant rows M01 to M32: 24 killed, 3 proved equivalent, none survived, M06 not run (M06 and M33 to M44 killed alone, section 10.2); loop check fails on three `master_step_bound` logs | 2^10, 2^14 | | `make regress` | 08ef899 |
| Formal proofs | | 13 of 13 tasks pass, 416 s in the two-core CI run | | | `make formal` | fee7f78 |
| Two-node bench speed | | 7,436 local-clock cycles/s at a load of 22, about 20 % above the bench before | 2^10 | | `make speed` | 8df1bd9 |
| Worst setup slack before placement, slow corner, clk | 0 ps or more | +334.4 ps (rx_clk +1175.9, dmtd_clk +1098.7, pclk +3558.2 ps), 141,907 cells | | | `make synth` | 9cbf066 |
| Synthesized netlist from unknown state, Icarus | every output known after reset | 43 passed, 0 failed | 2^14 | | `make gl-xcheck` | 9cbf066 |
| Synthesized netlist in both nodes of the two-node bench, `build_options` seed 36 | passes | 15 records, all exact, largest error 12.68 ps (t2), 12.39 ps (t4), 12.47 ps (offset) | 2^14 | 2^14 | `make gl-test` | 9cbf066 |
| Protocol models, message / table states and run time | five minutes each | 10,197,664 states in 799 s / 519,664 in 284 s | | | `make model` | ce05f0e |

## Layout

The default build synthesizes to about 142,000 cells, so `make pnr` lays out the units one at a
time from one configuration and SDC (`syn/`). Each row names the RTL commit that the unit was laid
out from. The DDMTD, merger and framer rows use the SDC of commit 0d063b3 with the bounds on the
timestamp nets, which all three meet (Verification Environment, section 10.5).

| Unit | RTL commit | Cells | Unrouted nets | Router violations | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) |
|------|------------|-------|---------------|-------------------|---------------|--------------|---------------|--------------|
| `wtt_pps_event` | f933538 | 1,654 | 0 | 0 | +984.2 | +58.1 | +1161.2 | +10.1 |
| `wtt_timebase` | 5f1e889 | 6,159 | 0 | 0 | +634.2 | +70.9 | +1010.1 | +14.6 |
| `wtt_ddmtd` | 8f2ad31 | 15,148 | 0 | 0 | +12.5 | +50.9 | +37.5 | +20.9 |
| `wtt_merger` | 8f2ad31 | 5,477 | 0 | 0 | +18.0 | +32.8 | +45.7 | +12.9 |
| `wtt_framer` | 8f2ad31 | 6,927 | 0 | 0 | +35.3 | +59.6 | +115.5 | +11.7 |
| `wtt_servo` | d2a6402 | 16,630 | 0 | 0 | +145.2 | +80.9 | +944.3 | +36.4 |

The register file and the whole exchange engine have no finished layout (section 11.2). Their
best figures on the release RTL, with slack from the last finished stage, are below.

| Unit | Cells | Last stage reached | Setup WC (ps) | Hold WC (ps) | Router violations |
|------|-------|--------------------|---------------|--------------|-------------------|
| `wtt_regs` | 49,387 | second detailed-routing pass at 60 % utilization (peak 13.6 GB), RTL of 03436e3 | +565.3 | +20.9 | 8,403 after the first pass |
| `wtt_exchange` | 38,782 | fourth detailed-routing pass (peak 13.3 GB) | +27.4 | +31.4 | 1,050 after the third pass |

## Known issues

This is not release 1.0 (section 11.1). Sections are those of the Verification Environment.

- `make pnr` has not finished the register file or the whole exchange engine, and the whole core has not been laid out, so the stamp error and the nets between units of the timestamp budget are not measured (sections 10.5, 11.2).
- `make regress` has not run since the APB slave, framer and register-storage changes. On commit 08ef899 it failed on `xchg_ready_order` (stimulus, corrected since), on mutant M06 for that test, and in the loop check of `master_step_bound` seeds 93 to 95, whose model has no phase-term bound (section 11.2).
- `xchg_same_cycle_stamp_followup` fails, because the ports cannot bring a SYNC stamp and its FOLLOW_UP into one cycle (section 11.3).
- A header needs two fill words in a row, and a user K28.5 D21.4 word right after its IDLE is replaced (section 11.4).
- A damaged user ordered set can pass the marker check, and two held-DELAY_REQ cases lack a two-node test (section 11.4).
- Waived mutants M01 and M02, proofs by a Yosys miter, and other method limits (section 11.6).
- Phase lock within 300 exchanges is specified up to S = 2^23, and S = 2^24 has not run on the two-node bench (section 11.5).
- An entry into PHASE just below STEP_THRESH takes 319 to 380 records to PHASE_LOCK in the loop model (section 11.7).
- `rtl/wtt_servo.sv` is past the split guide (section 11.7).
