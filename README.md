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
- Servo with frequency and phase loops with anti-windup, a 20-bit DAC word, lock detection and holdover.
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

`.ci/run` runs `make lint`, `make elab`, `make formal`, the unit benches and the per-landing
list `dv/landing.list` (at N = 2^10 and its N = 2^14 entries), then `make loop-check`.
`make regress` holds the rest. Layout, the gate-level checks and the 2,000-exchange runs
stay outside CI as make targets.

## Measured results

The following table lists the measured figures with the make target and commit
of each run. Their conditions are given in the Verification Environment, section 10.

| Quantity | Target | Measured | N | S | make target | Commit |
|----------|--------|----------|---|---|-------------|--------|
| Frequency lock from link-up, then phase lock, +20 / -20 ppm | 2 ms, 300 exchanges | 0.171 / 0.184 ms, then 25.3 / 21.0 sync intervals (17 / 18 records), no return to FREQ | 2^10 | 2^14 | `make test TEST=lock_10km SEED=43` | 05b35a8 |
| Frequency and phase lock at the full ratio, +20 / -20 / -0.1 ppm | 2 ms, 300 exchanges | 0.692 / 0.501 / 0.579 ms, then 32 / 45 / 47 records (34.3 / 47.6 / 49.1 sync intervals), one step each, no return to FREQ | 2^14 | 2^14 | `make test TEST=lock_full_ratio LOG2N=14 SEED=45` | 05b35a8 |
| Frequency lock at S = 2^24 from +20 ppm, then phase lock at S = 2^15 | 2 ms, 300 exchanges | 0.186 ms with no SYNC sent, then 22.3 sync intervals (19 records, one step), held over 8 more | 2^10 | 2^24, 2^15 | `make test TEST=lock_long_interval SEED=74` | 05b35a8 |
| Phase lock at the spacing of S = 2^24 on the servo unit bench, +20 / -20 / +0.3 ppm | 300 exchanges | 105 / 100 / 44 records (2 / 1 / 1 steps), loop-model bound 198 | 2^14 | 2^24 | `make unit-servo` | c760692 |
| Steady-state offset, 200 exchanges (mean, RMS about the mean, worst) | within 50 ps, at most 15 ps | -0.08 ps, 5.06 ps, 14.34 ps | 2^10 | 2^14 | `make test TEST=steady_state SEED=44 TEST_ARGS=+SS_EXCHANGES=200` | 05b35a8 |
| Steady-state offset over 2,000 exchanges | within 50 ps, at most 15 ps | not reached: 0.22 ps, 5.75 ps, 17.60 ps over the first 603 exchanges | 2^10 | 2^14 | `make steady-2000` | cb38d15 |
| Steady-state offset over 2,000 exchanges at the full ratio | within 50 ps, at most 15 ps | not reached: -0.39 ps, 5.98 to 6.10 ps, 17.01 to 20.05 ps over the first 509 and 967 exchanges | 2^14 | 2^14 | `make steady-full-2000` | cb38d15, c760692 |
| Delay and offset against the reference model | one LSB | within one LSB on every exchange of the unit bench, of `exchange_e2e` and of `marker_seq_wrap` | 2^10 | 2^14 | `make unit-arith`, `make test TEST=exchange_e2e SEED=1` | 05b35a8 |
| Marker arrival across rx resets on random bitslips | constant to the character | -1.56 to +0.03 ps from true arrival over 10 resets | 2^10 | 2^14 | `make test TEST=latency_resets SEED=3 TEST_ARGS=+RESETS=10` | 05b35a8 |
| Marker protection: records over the 8-bit wrap / single-character damage of SYNC and DELAY_REQ / FOLLOW_UP header damaged into SYNC | every record exact / refused, no mixed record | 263 records, all exact, none lost / 48 cases refused / 48 headers changed, one with a valid check, refused by its info word | 2^10 | 2^14 | `make test TEST=marker_seq_wrap SEED=81`, `TEST=marker_single_char SEED=84`, `TEST=marker_header_as_sync SEED=83` | 0153b08 |
| Suite of `dv/tests.list`, line / branch coverage of `rtl/` without `rtl/sva/` from lcov, cover points | every test passes, 90 % / 90 % | 59 passed, 8 failed, 98.0 % (3,171 of 3,237) / 97.6 % (5,187 of 5,317), 12 of 12 | 2^10 | 2^14 | `make coverage` | 05b35a8 |
| Formal proofs | | 13 of 13 tasks pass (287 s), and again with the limit taken as processor time | | | `make formal` | cb38d15, 0a981c6 |
| Mutants, 32 rows | each killed, proved equivalent or waived (two at most) | 25 killed, 3 proved equivalent (M05, M27, M29), 2 waived (M01, M02), 2 lines gone (M15, M22), in 923 s | 2^10 | 2^14 | `make mutants` | 05b35a8 |
| Per-landing CI, two cores (`taskset -c 0,1`) / eight cores | 90 min / 30 min | not met: stopped after 52 min / 59.8 min | | | `bash .ci/run` | cb38d15 / 05b35a8 |
| Worst setup slack before placement, slow corner, clk | 0 ps or more | +334.4 ps (rx_clk +1173.5, dmtd_clk +1098.7, pclk +3558.2 ps), 140,539 cells | | | `make synth` | cb38d15 |
| Synthesized netlist from unknown state / in both nodes, `build_options` seed 36 | every output known after reset / passes | 43 passed, 0 failed / passes, 15 records, all exact, worst offset error 12.47 ps against true time | 2^14 | 2^14 | `make gl-xcheck` / `make gl-test` | cb38d15 |
| Protocol models, message / table states and run time | five minutes each | 10,197,664 states in 799 s / 519,664 in 284 s | | | `make model` | ce05f0e |

## Layout

The default build synthesizes to about 141,000 cells, so `make pnr` lays out
the units one at a time from one configuration (`syn/config.mk`) and one SDC
(`syn/constraints.sdc`). The following table lists the routed units and the
commit of their RTL, with conditions in the Verification Environment, section 10.5.

| Unit | RTL commit | Cells | Unrouted nets | Router violations | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) |
|------|------------|-------|---------------|-------------------|---------------|--------------|---------------|--------------|
| `wtt_pps_event` | earlier round | 1,654 | 0 | 0 | +984.2 | +58.1 | +1161.2 | +10.1 |
| `wtt_timebase` | earlier round | 6,159 | 0 | 0 | +634.2 | +70.9 | +1010.1 | +14.6 |
| `wtt_ddmtd` | 47049b6 | 15,131 | 0 | 0 | +776.2 | +61.9 | +1143.4 | +27.1 |
| `wtt_merger` | 47049b6 | 5,476 | 0 | 0 | +451.9 | +66.9 | +405.1 | +13.7 |
| `wtt_framer` | cb38d15 | 6,922 | 0 | 0 | +886.3 | +60.2 | +1097.9 | +12.3 |

## Known issues

This is not yet release 1.0 (section 11.1). Each line names the section of the
Verification Environment document that explains it.

- The per-landing CI does not finish within 90 minutes on two cores or 30 minutes on eight (section 11.2).
- `make pnr` has not passed the register file, and the exchange engine and the servo have no finished layout (section 11.2).
- The 2,000-exchange steady-state runs did not finish on the release RTL (section 11.2).
- Three exchange tests fail since markers carry 8-bit numbers, and four with corrected stimuli await a CI run (section 11.3).
- `xchg_same_cycle_stamp_followup` fails, because the ports cannot bring a SYNC stamp and its FOLLOW_UP into one cycle (section 11.3).
- A message header needs two consecutive fill words, so single IDLE gaps hold messages and SYNCs back (section 11.4).
- A user word starting with K28.5 D21.4 right after a header's IDLE word is replaced by the info word (section 11.4).
- A damaged user ordered set, or errors in two or more characters, can pass the marker check (section 11.4).
- Two cases of a held DELAY_REQ are reached by no two-node test, and one of them by no proof (section 11.4).
- Phase lock within 300 exchanges is specified up to S = 2^23, and S = 2^24 has not run on the two-node bench (section 11.5).
- M01 and M02 are waived, and the equivalence proofs use a Yosys miter, M27's on the master alone (section 11.6).
- The schema bench with `+MUTANT=0` is checked only by its tests passing (section 11.6).
- The handshake restart after a reset of one side is argued, not checked (section 11.6).
- The rule that no link_down is counted before the first link-up is not checked in simulation (section 11.6).
- Several tests read state inside the core besides the ports and registers (section 11.6).
- The message model ran past its five-minute limit on a loaded machine (section 11.6).
- A DELAY_RESP is matched on the low eight bits of its number, and no hardware enforces the XCHG_TIMEOUT limit (section 11.7).
- A disturbance below STEP_THRESH in PHASE at N = 2^14 leaves the fine-phase range, and no test covers it (section 11.7).
- The first PHASE entry at S = 2^14 and N = 2^14 has little margin, and `make loop-sweep` fails (section 11.7).
- STEP steps the time base at every relock after HOLDOVER (section 11.7).
