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
| `dv/mutants/`  | Mutation table and script                                   |
| `formal/`      | SymbiYosys proofs and their properties                      |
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
| `make formal`                       | SymbiYosys proofs of the handshake, event FIFO, exchange table and time base       |
| `make coverage`                     | Line and branch coverage of the RTL over the suite and unit benches (outside CI)   |
| `make mutants`                      | Runs the mutant table, or the rows named by `MUTANTS=M01,M02`                      |
| `make speed`                        | Simulation speed of the two-node bench                                             |
| `make options`                      | The `build_options` test on every shipped build, each built in its own folder      |
| `make model`                        | Murphi model checks of the exchange protocol (outside CI)                          |
| `make synth`                        | Synthesis and timing of the full design on ASAP7                                   |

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

## Measured results

The following table lists the figures measured so far, each with the make
target that measured it. Simulation figures were taken at the short DDMTD
ratio (1024/1025) unless stated, with two nodes across a modeled 10 km link
and 5 ps RMS jitter on every clock edge. Lock and steady-state figures come
from single seeds, measured while other builds were loading the machine.

| Quantity | Target | Measured | make target |
|----------|--------|----------|-------------|
| Frequency lock from link-up, +20 / -20 ppm | 2 ms | 0.156 / 0.138 ms | `make test TEST=lock_10km SEED=1` |
| Frequency lock at the full ratio, +20 / -20 ppm | 2 ms | 0.703 / 0.509 ms | `make test TEST=lock_full_ratio LOG2N=14 SEED=1` |
| Phase lock after frequency lock, +20 / -20 ppm | 300 exchanges | 66 / 23 exchanges | `make test TEST=lock_10km SEED=1` |
| Steady-state offset, 200 exchanges (mean, RMS) | within 50 ps, at most 15 ps | 0.04 ps, 5.36 ps | `make test TEST=steady_state SEED=1` with plusarg `+SS_EXCHANGES=200` |
| Steady-state offset over 2,000 exchanges after phase lock (mean, RMS, worst) | within 50 ps, at most 15 ps | 0.05 ps, 5.37 ps, 19.0 ps (2,800 s wall) | `make test TEST=steady_state SEED=44` |
| Delay and offset against the reference model | one LSB | exact on every exchange | `make unit-arith`, `make test TEST=exchange_e2e` |
| Marker arrival across 50 rx resets on random bitslips | constant to the character | -1.56 to +0.39 ps from true arrival | `make test TEST=latency_resets SEED=3` (CI runs 10 resets) |
| Arrival error over a phase sweep across the wrap | | 5.3 ps worst | `make test TEST=phase_sweep SEED=4` |
| Bench speed, two nodes | | about 12,000 local-clock cycles/s | `make speed` |
| Line / branch coverage of the RTL | 90 % / 90 % | 95.8 % / 93.9 % | `make coverage` |
| Formal proofs (handshake, event FIFO, exchange table, time base) | | 4 of 4 unbounded | `make formal` |
| Mutants with unit-bench tests | | 10 of 10 killed | `make mutants MUTANTS=M08,M12,M13,M14,M19,M20,M23,M24,M28,M30` |
| Worst setup slack, slow corner, before placement (clk, rx_clk, dmtd_clk, pclk) | 0 ps or more | +212, +1149, +1099, +3739 ps | `make synth` |
| Cells after synthesis, default build | | 140,639 | `make synth` |
| Protocol models: message / table states and run time | five minutes each | 10,197,664 in 198 s / 519,664 in 120 s | `make model` |

## Known issues

- The 2,000-exchange steady-state measurement runs in CI beside the suite and
  takes most of the CI time (about 47 minutes on a loaded machine).
- Coverage (`make coverage`) is not part of the per-landing CI because it
  doubles the simulation time. Its figures above come from one run of the
  suite and the unit benches.
- Of the 30 mutants in `dv/mutants/mutants.tsv`, the 20 whose catching test
  is a top-level test have not been run, because each needs its own two-node
  build. CI runs the 10 caught by the unit benches.
- `make pnr` and the gate-level test of the synthesized netlist have not been
  run. The default build synthesizes to about 141,000 cells, well above the
  40,000 cells up to which the flow is run whole, so layout has to be done
  unit by unit or at reduced sizes.
- The top-level suite starts every flop at zero. Only `random_init` starts
  from a random state.
- `build_options` runs on the default build only. The testbench does not yet
  build the left-out variants, which are covered by lint and elaboration.
- The order in which a SYNC's receive stamp reaches the exchange engine after
  its FOLLOW_UP cannot be produced from the ports, because the stamp always
  arrives first. It is covered by the protocol models only.
- Two bit errors in one marker character can pass the next-word check and
  produce a record that mixes two exchanges (Interface Specification, section
  11.5). The round-trip bound or the step threshold keeps it from steering.
- An APB access that starts within about six pclk cycles after the clk reset
  ends can still complete with PSLVERR.
- The message model takes 198 s of its five-minute limit on this machine.
- `xchg_marker_seq_double_error` (seed 54) and `xchg_event_crossing_busy`
  (seed 67) fail and are listed in `dv/known_issues.list` with their
  symptoms. `xchg_same_cycle_stamp_followup` fails because the ports cannot
  bring the two inputs into one cycle.
