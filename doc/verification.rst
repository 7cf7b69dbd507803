=============================================================================
Wasatch-TTC Verification Environment
=============================================================================

1 Testbench
===========

The top-level testbench (``wtt_tb_top``) joins two nodes, a master node and
a slave node, across a modeled link. Each node (``wtt_tb_node``) holds one
``wtt_core`` with its own oscillator model, APB model and true-time
monitor. Port p of one node is connected to port p of the other by two link
models, one per direction, and each direction carries its own user traffic.
The testbench is module-based SystemVerilog with tasks and bus-functional
models, built by Verilator with ``--timing`` and a timescale of 1 fs, so the
helper clock's period and the 5 ps jitter are held exactly. A test is chosen
at run time by ``+TEST`` and ``+SEED``, and every test ends with one verdict
line, ``TEST <name> SEED <seed> PASS`` or ``FAIL``.

The bench is built once per DDMTD ratio (``LOG2N``, 10 by default and 14 for
the full ratio). The core parameters of the bench top follow the build
options (``DV_PARAMS``), so each shipped build runs on the same bench.
Verilator writes one C++ file per output file, and each is compiled through
ccache when it is installed (``OBJCACHE=`` turns it off), so a copy with one
changed RTL line recompiles only the files that the change touches.

1.1 Models
----------

The following table lists the models of the bench.

===================  =====================  =======================================================
Model                Module                 Contents
===================  =====================  =======================================================
PCS and fiber        ``wtt_link_bfm``       PCS latencies, fiber delay, bitslip and lane, recovered
                                            clock and error injection, one per direction and port
VCXO and DAC         ``wtt_vcxo_bfm``       Local clock with start error, DAC pull, wander and
                                            jitter, and the DDMTD helper clock
User traffic         ``wtt_traffic_bfm``    Frame generator on one side, frame checker on the other
APB                  ``wtt_apb_bfm``        APB4 master with the firmware calls
True time            ``wtt_truetime_mon``   Time base value at every clk edge of one node
Exchange arithmetic  ``wtt_ref_pkg``        Reference model of the round trip, delay and offset
Servo                ``wtt_ref_servo_pkg``  Transaction-level reference model of the servo
===================  =====================  =======================================================

1.2 PCS and Fiber
-----------------

The link model samples the transmitting node's PCS output on its clock and
delivers it to the receiving node after the transmit PCS latency, the fiber
delay, one character and the receive PCS latency. Each direction has its own
fiber delay, so the asymmetry of a port is the ratio of its two fibers. At
bring-up every link gets random PCS latencies between 15 and 40 ns, a random
bitslip from 0 to 19 bits and a random character lane. The loop tests use
a 10 km fiber (49 us each way), and ``exchange_e2e`` draws fibers of 45 to
52 us with up to 2 % asymmetry. The calibration written to both nodes is
computed from the modeled link.

The recovered clock runs at the transmitting node's rate, shifted by the
link delay and the bitslip. A realignment drops ``pcs_rx_aligned``, draws a
new bitslip and lane, and raises alignment again four cycles after the
hold that the test gives. A disabled link stops its receive clock.

Faults are injected on whole words, each armed for one occurrence by the
test. The following table lists them.

=====  ===================================================================
Fault  Effect
=====  ===================================================================
0      The next message of the given kind is dropped
1      The next message of the given kind gets a bad CRC
2      The next message of the given kind gets a new sequence number
3      The next marker of the given kind gets a code error
4      A word of the next message of the given kind gets a code error
5      A FOLLOW_UP is placed in the fill slots right behind its SYNC
6      A number of fill words get code errors
=====  ===================================================================

The marker protection tests also replace chosen characters of single words
and drop whole words.

The model records the transmit edge and stamp of every marker it carries,
and the true arrival of every marker it delivers, corrected for the lane
and the bitslip. These records are the reference for t1 to t4.

1.3 Oscillator and DAC
----------------------

The local clock of each node has a start error in ppm, a pull set by the
last DAC word loaded (50 ppm over 2^19 codes, limited to a pull range of
+/-50 ppm unless a test narrows it), an optional sinusoidal wander and white
Gaussian jitter on every edge. Tests that measure timing use 5 ps RMS. The
DAC loads a word only while the node's clk reset input is released. The
helper clock runs at N/(N+1) of the local clock, with its own jitter.

1.4 Traffic
-----------

The traffic model sends user frames (SOF, up to 528 data words, EOF) between
IDLE words, starting a frame with a given chance per fill word. A test can
make every frame of maximum length. The receiving side checks every frame
word against what was sent and counts frames, words and mismatches. The
tests that carry traffic fail on any mismatch.

1.5 APB and Firmware Calls
--------------------------

The APB model drives one access at a time and queues its callers. A
register access that must succeed and gets ``pslverr`` is counted, and the
count is added to the test's errors at the end. The following table lists the
firmware calls that the tests use.

====================  ========================================================
Call                  Action
====================  ========================================================
``tt_set_role``       Role of one port
``tt_set_roles``      Roles of both ports in one write
``tt_set_calib``      tx_fixed, rx_fixed and alpha of one port
``tt_enable``         Servo, PPS and event enables
``tt_wait_lock``      Wait for FREQ_LOCK, then PHASE_LOCK, with a timeout
``tt_read_record``    The last exchange record
``tt_read_offset``    The offset of the last exchange
``tt_read_time``      The time and epoch snapshot
``tt_pop_event``      One event timestamp
``tt_step``           A relative or absolute step of the time base
``read_count``        One counter of one port
====================  ========================================================

1.6 Random Initial State
------------------------

Every flop of the design starts from a random value drawn
from the run's seed (``--x-initial unique``, ``--x-assign unique`` and
``+verilator+rand+reset+2``), and ``+verilator+rand+reset+0`` starts them at
zero instead. Every reset is asserted at 500 fs, before the first clock
edge, so each flop sees the asynchronous assertion, and the tests start
after it. ``random_init`` runs bring-up and exchanges with two more seeds.

Random values are not given edges at time 0, because that would clock every
bench monitor and assertion on the random state. A flop behind a reset
synchronizer whose output starts at 0 then sees no reset until its clock
runs, so a port whose receive clock starts after its reset is released can
count one link_down at the start of a run. For this reason
``regs_read_clear`` clears the counters after link-up, and the handshake
checker's delivery assertion is checked only while the destination is out
of reset.

1.7 Folders
-----------

The following table lists the folders of the repository.

================  ====================================================================
Folder            Contents
================  ====================================================================
``rtl/``          Design sources and the file lists
``rtl/lib/``      Synchronizer, handshake, RAM and serial arithmetic wrappers
``rtl/sva/``      Bound assertion checkers
``dv/tb/``        Two-node testbench and true-time monitor
``dv/bfm/``       APB, link and PCS, VCXO and traffic models
``dv/ref/``       Reference models of the exchange arithmetic and the servo
``dv/unit/``      Unit benches of the arithmetic, DDMTD with merger and servo
``dv/loop/``      NumPy and SciPy model of the servo loop and its log check
``dv/tests/``     Top-level tests
``dv/scripts/``   Suite runner
``dv/coverage/``  Coverage flow, exclusions and cover points
``dv/model/``     Murphi models of the exchange protocol
``dv/mutants/``   Mutation table, waivers and script
``dv/gl/``        Gate-level benches of the synthesized netlist
``formal/``       SymbiYosys proofs, their properties and their sizes
``doc/``          Interface Specification, Verification Environment and Design Review
``sw/``           C register header
``syn/``          Synthesis and layout configuration and constraints
``.ci/``          CI entry point
================  ====================================================================

2 Checks
========

2.1 Exchange Records
--------------------

Every record that the slave node publishes while its clk domain is out of
reset is checked against the reference model, computed from the record's own
t1 to t4 and the slave's calibration. The following table lists the
comparison.

======================================  ===========================================
Field                                   Rule
======================================  ===========================================
rtt                                     Equal
delay, offset                           Within one LSB
offset_wide, offset_sec, offset_subsec  Equal
Discard                                 A record that the model discards for its
                                        round trip must not be published
======================================  ===========================================

The master node must publish no record. Records equal to the model in delay
and offset are counted as exact, and the count is printed at the end of
every test. ``exchange_e2e`` also compares the APB view of the last record
with the record seen inside the core.

2.2 True Time
-------------

The true-time monitor stores, for the last 2^18 clk edges of its node, the
edge time and the time base value and epoch of that cycle. From it and the
link records the bench finds what each timestamp of a record should have
been. The following table lists the checks. t2, t4 and the offset are
checked only for records that are not coarse.

=======  ====================================================  ===============
Value    Reference                                             Limit
=======  ====================================================  ===============
t1       Master time at the SYNC's transmit edge plus its      Equal
         tx_fixed, with its epoch
t3       Slave time at the DELAY_REQ's transmit edge, with     Equal
         its epoch
t2       Slave time at the SYNC's true arrival                 30 ps
t4       Master time at the DELAY_REQ's true arrival, less     30 ps
         its rx_fixed
offset   Slave minus master time at the SYNC's arrival from    50 ps
         the fiber
=======  ====================================================  ===============

The limits of t2, t4 and the offset are widened by the drift of the
frequency difference between the nodes over the age of the averaged DDMTD
phase. A test can set other limits or turn the true-time checks off, as
``exchange_e2e`` does for its part that checks the arithmetic alone.

2.3 Assertions
--------------

The checkers in ``rtl/sva`` are bound into the units and carry the
concurrent assertions on handshakes, FIFOs and invariants. The property
modules of the formal proofs are bound as well, in their concurrent form.
Both run in every simulation, the unit benches included, and a failing
assertion stops the run. Every test also has a watchdog on master clock
cycles.

2.4 Servo and Loop Models
-------------------------

The servo's transaction-level reference model (``wtt_ref_servo_pkg``) gives
the expected behaviour in the servo unit bench, which compares the unit
with it after every input change and counts the rules the model takes. The
bench's directed sequence for the bound, the aid and the entry also steps a
second instance of the model one loop rule at a time and compares the
unit's integrator and output at their full 36 bits with it. Three directed
sequences follow the random events and are checked the same way. The first
takes phase steps at abs(P0) = B and B + 1 of either sign (PHASE_KP = 1 and
PHASE_BOUND = 1). The second takes aid steps at the upper and the lower
clamp of the aid error with FREQ_KI = 1, where the clamped and the
unclamped error give different integrator changes. The third takes
recovery steps of either sign after a coarse record in PHASE with FREQ_KP
set, where a proportional term would move the output. They come after the
random events, so a seed draws the same random events as before.

In the two-node bench the loop tests check the servo through its registers
and outputs, and each writes an exchange log (CSV) with the record, the
true offset, the frequency error, the DAC word and the servo state of every
update.

The loop model in ``dv/loop`` is a NumPy and SciPy floating-point model of
the servo on the VCXO. ``check_loop.py`` reads an exchange log and checks
the DAC word's range, each update's word step against the PI law, the
frequency loop's settling and the phase loop's step response envelope and
steady state against the model, together with the phase-term bound, the aid
and recovery steps and the PHASE entry rule. ``make unit`` runs its
self-test, in which a generated good log must pass and eight logs with a
planted fault must fail (a wrong frequency or phase gain, a loop that does
not move, no bound, no aid, no recovery step, a coarse record used, and an
entry at too large a frequency error). ``make loop-check`` runs it on the
logs named by ``LOOP_LOGS``, and CI runs it as its last step.
``make loop-sweep`` runs the model itself over S = 2^14 to 2^23 from five
start errors with forced PHASE entries up to STEP_THRESH, and fails on a run
that ends without PHASE_LOCK, reaches HOLDOVER or FREQ, steps more than once
in PHASE, or is a natural entry that needs more than 300 records.

3 Unit Benches
==============

The hardest units have benches of their own, run by ``make unit``. Each run
prints one verdict line. The following table lists them.

===============  ==========================  =====================================  ==============================
Target           Unit                        Runs                                   Reference
===============  ==========================  =====================================  ==============================
``unit-arith``   Exchange arithmetic         Two seeds of 1,500 exchanges, corners  Independent 192-bit model in
                                             and random over the full alpha and     the bench, cross-checked with
                                             round-trip ranges, inputs changed      ``wtt_ref_pkg``
                                             while busy
``unit-ddmtd``   DDMTD detector and merger   +20 and -20 ppm and a phase sweep      True edge times of the bench
                                             over a period and the wrap at N =      clocks, with an error budget
                                             2^10, and +20 and -20 ppm and four     from the jitter
                                             phase points at N = 2^14
``unit-servo``   Servo                       Two seeds, each a directed sequence    ``wtt_ref_servo_pkg``, every
                                             through the rules, 3,000 random        rule of the model taken
                                             events, then the edges of the bound,
                                             the aid clamp and the recovery step
``unit-loop``    Loop model                  Self-test on generated logs            Planted faults must fail
===============  ==========================  =====================================  ==============================

4 Test Suite
============

4.1 Running
-----------

``make test`` builds the bench, runs the unit benches and then every line
of ``dv/tests.list`` (test name, seed and plusargs), ``DV_JOBS`` at a time.
A run passes when its log holds its PASS line and the simulator exits with
0. A failing test that is named in ``dv/known_issues.list`` with its reason
is reported as KNOWN and does not fail the target. Every other failure
does. The summary gives the pass and fail counts. ``make test TEST=<name>
SEED=<seed>`` runs one test, with plusargs in ``TEST_ARGS``. Logs go to
``build/dv_logs_n<LOG2N>``.

The following table lists the tests that run outside the suite or, in the
suite, at a shorter length than their default.

========================  ===============================================================
Test                      Use
========================  ===============================================================
``steady_state``          Offset against true time over ``+SS_EXCHANGES`` exchanges
                          (default 2,000) after phase lock, at ``+SS_SYNC_LOG2``
                          (default 14). The suite runs it at 200 exchanges.
``speed``                 Simulation speed of the two nodes over 10 km with traffic
                          (``make speed``)
``link_selftest``         The link and traffic models against their own contract
========================  ===============================================================

``make suite`` runs the tests of ``TEST_LIST`` (``dv/tests.list`` by
default) without the unit benches. An entry that carries ``+LOG2N=14``
belongs to the bench at the full ratio and runs only on it, and every other
entry runs on the bench at N = 2^10. ``DV_SELECT=`` runs every entry of the
list on the bench of ``LOG2N``.

The 2,000-exchange runs (``make steady-2000`` and ``make steady-full-2000``),
``make steady-full`` at the full ratio and S = 2^17, and ``make options``,
which runs ``build_options`` on every shipped build, run outside CI and
outside ``make regress``.

4.2 Per-Landing CI and Full Regression
--------------------------------------

Every landing runs ``.ci/run``, which must finish within 60 minutes on two
cores. It runs ``make lint``, ``make elab``, ``make formal`` and the unit
benches, builds the bench at N = 2^10 and at N = 2^14, and runs the entries
of ``dv/landing.list`` on them. It then runs ``make loop-check`` on every
exchange log that those tests wrote. It fails on a failing step and on a
failing test that is not listed in ``dv/known_issues.list``, and its last
line gives the pass and fail counts of the unit-bench runs and list
entries. The number of parallel jobs follows the cores and memory found,
and nothing else changes between machines.

``dv/landing.list`` has the format of ``dv/tests.list``. It takes each test
once, and where a test has a length plusarg, a shorter run than the full
suite. Every feature of the README and every finding of the Design Review is
exercised by at least one entry, and a comment line above each entry names
the features and findings that it covers. The following table lists the
plusargs that shorten a test for the list. Each shortened run keeps every
check of the full run.

==========================  ======================  ==============================================
Test                        Plusarg                 Full run in ``dv/tests.list``
==========================  ======================  ==============================================
``marker_header_as_sync``   ``+MK_WRAP=1``          Stops before the 8-bit marker wrap. With the
                                                    plusarg it goes on past the wrap with the
                                                    checks of ``marker_seq_wrap``, so one run
                                                    stands for both
``latency_resets``          ``+RESETS=4``           50 resets
``lock_full_ratio``         ``+FULL_STARTS=2``      Three starts, from +20 ppm, -20 ppm and a
                                                    random error within 0.5 ppm
``collisions``              ``+STEPPED_LOCK=1``     Phase lock from a start within 3 ns, pulled
                                                    in by the bounded phase loop
==========================  ======================  ==============================================

With ``+STEPPED_LOCK=1`` the master's time is set 1 s ahead at link-up, so
the slave steps at its first valid record and reaches PHASE_LOCK within a
few tens of sync intervals. The pull-in from a start within STEP_THRESH is
still run by ``master_step_bound`` and ``dac_saturation``.

``servo_one_lock`` takes the place of ``freq_lock_kept``,
``steady_state``, ``coarse_holdover``, ``master_step_relock`` and
``holdover_relink`` in the list. It locks once as ``freq_lock_kept`` does,
with the master 1 s ahead, and then runs in turn the brief link drop, a
steady-state measurement of 50 records (``+SS_EXCHANGES``), the coarse
records of a DDMTD reset, the master's 1 s step and the four causes of
HOLDOVER. Each part keeps the checks of its own test, and each test still
runs alone in ``dv/tests.list``.

``make regress`` is the full regression, run outside the per-landing CI. It
runs ``make coverage``, which runs the unit benches and every untagged entry
of ``dv/tests.list`` on the coverage builds with the verdicts of
``make test``, then the entries tagged for N = 2^14 (``lock_full_ratio``
among them), ``make mutants`` and ``make loop-check`` on the exchange logs
of every closed-loop test. It fails on a failing step and on a failing
test that is not a known issue, and it ends with its figures and the commit
it ran on. ``TEST_LIST`` and ``MUTANTS`` narrow it to a subset.

4.3 Contents
------------

The following table lists the tests of the suite by area. The tests that
cover each finding of the design review are named in the Design Review.

=======================  ====================================================================
Area                     Tests
=======================  ====================================================================
Exchange and timing      exchange_e2e, latency_resets, phase_sweep, marker_behind_frame,
                         followup_behind_sync, rollover_exchange, rollover_entry_open
Steps and resets         master_step_frame, slave_step_merger, master_reset_midexchange,
                         reset_each_domain, random_init, apb_window_rst, apb_window_presetn
Link faults              link_drop_midexchange, bad_crc, code_errors, unknown_seq,
                         exchange_timeout, marker_bit_error, link_idle_roles
Servo and lock           lock_10km, lock_long_interval, holdover_relink, master_step_relock,
                         coarse_holdover, freq_lock_kept, servo_one_lock, dac_saturation,
                         dac_saturation_high, lock_full_ratio (N = 2^14)
Exchange engine          xchg_master_reset_sync_alias, xchg_master_reset_stale_dreq,
                         xchg_master_reset_old_followup, xchg_marker_seq_double_error,
                         xchg_marker_seq_double_error_s17, xchg_master_step_followup_late,
                         xchg_slave_step_sync_in_merger, xchg_slave_step_during_arith,
                         xchg_timeout_while_ready, xchg_slot_claim_during_arith,
                         xchg_followup_first, xchg_stamp_first,
                         xchg_same_cycle_stamp_followup, xchg_followup_claims_slot,
                         xchg_ready_slot_busy_arith, xchg_late_delay_resp,
                         xchg_old_sync_stamp_after_newer, xchg_event_crossing_busy,
                         xchg_master_queue_full, xchg_role_loss_mid_exchange,
                         xchg_ready_order
Periphery                irq, events, pps, both_slave, collisions, regs_read_clear
Marker protection        marker_single_char, marker_lost_replaced, marker_master_discard,
                         marker_header_as_sync, marker_fixed_primitives, marker_seq_wrap,
                         marker_resp_extension
Build                    build_options
=======================  ====================================================================

Several tests also read state inside the core (the time base value,
exchange records, servo status and the active calibration) besides the
ports and registers.

5 Coverage
==========

``make coverage`` builds the bench of ``make test`` once more with line and
user coverage and the cover points of ``dv/coverage/wtt_cov_points.sv``,
keeping its assertions, random initial state and parameters, and builds the
unit benches with line coverage. It runs the unit benches and the suite
once, with the verdicts of ``make test``, and then reports. Only passing
runs are merged, and a passing run that leaves no readable coverage data
fails the report. The step fails on a test failure that is not a known
issue and on a line or branch figure below 90 %.

Figures cover ``rtl/`` without ``rtl/sva/``, in the default build, with every
instance of a source line merged. They are lines and branches as lcov counts
them in the export of ``verilator_coverage``. The following table lists the
definitions.

========  ========================================================  ======================
Figure    Counted items                                             Hit when
========  ========================================================  ======================
Lines     Source lines that carry a Verilator line or branch        A point on the line
          point                                                     was reached
Branches  Every arm of an ``if`` or ``else if`` chain (with the     The arm was taken
          implied arm of a chain without ``else``), every ``case``
          item and both arms of ``?:``
========  ========================================================  ======================

A ``case`` without ``default`` has no point for the value that matches no
item, and conditions inside an expression are not counted. Each line of
``dv/coverage/exclusions.txt`` names an RTL line by its file, its number and
its text, the point kinds left out and the reason. Only points that cannot
be reached in the default build are excluded (defensive defaults of state
encodings that are never assigned, the arms of left-out features, and a
constant function), and the report fails if an excluded point is reached or
an exclusion matches no point.

Cover points are reported with their hit counts from the coverage data,
because ``get_coverage()`` returns 0 under Verilator. A cover point that is
never hit fails the step unless the point is listed by name in
``dv/known_issues.list``, where it is reported as KNOWN. The following table
lists the cover points.

===============================  ===========================================================
Cover point                      Reached when
===============================  ===========================================================
c_ddmtd_phase_across_wrap        The DDMTD beat phase crosses the wrap
c_merger_stamp_below_wrap        A merger stamp lies within 1/16 period below the wrap
c_merger_stamp_above_wrap        A merger stamp lies within 1/16 period above the wrap
c_marker_behind_max_frame        A marker waits behind a frame of at least 500 words
c_rollover_in_record             A published record spans a seconds rollover
c_rollover_entry_open            A seconds rollover occurs while an exchange entry is open
c_dac_rail_high                  The DAC word is at its upper rail in FREQ or PHASE
c_dac_rail_low                   The DAC word is at its lower rail in FREQ or PHASE
c_link_drop_mid_exchange         The slave port's link drops while an entry is open
c_followup_opens_slot            A FOLLOW_UP opens a table entry ahead of its SYNC stamp
c_sync_stamp_after_followup      A SYNC stamp joins an entry that its FOLLOW_UP opened
c_event_fifo_overflow            An event FIFO drops a capture
===============================  ===========================================================

6 Mutants
=========

6.1 Table
---------

``dv/mutants/mutants.tsv`` holds 44 one-line faults (M01 to M44). M01 to
M30 were drawn once by ``mutants.py draw`` with ``shuf`` and a fixed seed
from the RTL lines outside ``rtl/sva``, the package and the top, half of
them in control logic. Declarations, comments and reset branches are not
drawn. The fault of each drawn line is the first operator of a fixed list
that the line contains. The pairs ``==`` and ``!=``, ``&&`` and ``||``,
``+`` and ``-``, ``<`` and ``>``, ``&`` and ``|``, and ``1'b1`` and
``1'b0`` are swapped, ``^`` becomes ``|``, and ``!`` or ``~`` is dropped.
M31 and M32 were drawn the same way in place of M15 and M22, whose lines in
the handshake crossing are gone.

M33 to M44 were chosen by hand on the logic of the bounded phase loop and
of the slave's 16-bit pairing, which no drawn row reached. M33 and M34 are
on the PHASE entry rule, M35 and M36 on the aid error and its clamp, M37 to
M39 on the bound compare, the held phase step and the bound flag, M40 and
M41 on the recovery step and its flag, M42 and M43 on the 16-bit agreement
of DELAY_RESP and FOLLOW_UP numbers, and M44 on the timeout limit. Each is a
fault that a designer could make on that line (an inverted condition, an
off-by-one or reversed compare, a wrong sign, a lost term or a step taken in
the wrong cycle), and each builds. Rows are only ever added. The following
table lists the columns.

=======  ==============================================================
Column   Contents
=======  ==============================================================
id       M01 to M44
file     RTL file
line     Line number when the row was added
kind     control or data
test     A suite test, a unit bench target (``unit-...``), or
         ``equiv:<module>`` for a proof of equivalence
old      The line as it stood when the row was added
new      The line with its fault
=======  ==============================================================

The line of a row is followed through every later change of its file with
``git diff`` from the commit that added the row. A row whose line was itself
changed is reported as gone and leaves the count, because its fault no
longer exists.

6.2 Runs
--------

``make mutants`` runs every row, or the rows named by ``MUTANTS``, with a
limit of 3,600 s each. A unit bench row and a proof row run on a copy of the
repository with the fault applied. The product files are never changed.

The top-level rows share one bench, the schema bench, under
``build/mutants/schema``. In that copy the drawn line of every such row
chooses between its old and new text on a package variable, which the bench
sets from ``+MUTANT=N`` (N is the row's number, and 0 or no plusarg selects
the product's text everywhere). The bench is built once for all of these
rows, each row costs one run of its test, and the log must show the number
that the bench read. Every test that a row uses also runs with
``+MUTANT=0`` and must pass, or its rows count as not run. A row whose line
cannot be written as such a choice runs on a copy of its own.

A mutant is killed only by a failing check, the cycle watchdog or an
assertion. A crash, a missing verdict, a build failure or a time-out is
reported as not run and fails the target, as does a survivor.

6.3 Proofs and Waivers
----------------------

A row marked ``equiv:<module>`` changes only a reset value and is proved
equivalent on that module by a Yosys miter of the unit as in the repository
and as mutated, with every flop free at the start and every reset held low
in the first cycle, followed by ABC's ``dprove``. The module may be a
wrapper in ``formal/`` that models the unit's environment, as
``wtt_xchg_master_env`` does for M27. A proof that ends undecided counts as
a survivor. At most two survivors may be waived, each with its reason in
``dv/mutants/waivers.tsv``. M01 and M02 are waived there.

7 Formal Proofs
===============

``make formal`` runs the SymbiYosys proofs of the handshake crossing, the
event FIFO, the slave exchange table, the master response queue, the
transmit framer and the time base, each with a cover task, and counts only
an explicit PASS. Every property is written once as a one-expression
assertion for Yosys and once as concurrent SVA, which is bound into the unit
and runs in every Verilator simulation. The Formal Proofs document in
``formal/`` gives each proof's size, mode and depth, its properties and the
faults the proofs found.

8 Protocol Models
=================

``make model`` checks the exchange protocol and the slave table with two
Murphi models under rumur, outside CI. Each model is kept small enough to
finish within five minutes.

The message model joins a master port and a slave port by two ordered links
that lose words, with a 3-bit sequence number, a two-entry table, two
epochs per side, timeouts, steps on either side, master reset, role loss
and link loss. It checks that every published exchange uses the four times
of one SYNC of one master incarnation with matching epochs, that no
timestamp is used twice, and that exchanges can always complete. The table
model runs the slave engine cycle by cycle, with every input of one cycle
taken in a fixed order, and checks that the arithmetic never reads an entry
that changes under it and that only current-epoch records steer the servo.

Besides the two models, variants with a planted fault or a rule removed
must each fail with their own message. The following table lists them.

==============  ==============================================  ==============================================
Variant         Change                                          Expected failure
==============  ==============================================  ==============================================
msg_no_quiet    A reset master sends at once                    SYNC stamp for an entry that has t2
msg_corrupt     A SYNC number can change undetected             Record mixes exchanges
msg_fault1      A FOLLOW_UP carries the current epoch           Record mixes exchanges
msg_fault2      The slave keeps a SYNC stamp of an old epoch    Entry is not one exchange
table_fault1    A record takes the epoch at publish             Servo uses a record of an old epoch
table_fault2    A ready entry can time out                      Arithmetic starts on a freed entry
table_fault3    The arithmetic reads the entry when done        Entry changed under the arithmetic
table_fault4    No epoch check on SYNC stamps                   Waiting entries hold stamps of another epoch
==============  ==============================================  ==============================================

The models leave out timestamp values and the arithmetic, which the
reference model covers. They leave out real time, so timeouts, merger
latency and the quiet period after reset are free events with guards. Link
depths beyond two words and a master queue beyond one entry are left out,
because larger sizes ran past five minutes, as are the second port and the
message CRC.

9 Gate-Level Benches
====================

The gate-level benches take the netlist of the default build from
``make synth``. ``make gl-xcheck`` runs it in Icarus Verilog with the ASAP7
cell models, from unknown state and with IDLE words on both ports. Every
reset is asserted from the start and released away from clock edges. The
bench checks the outputs held in reset against the reset values of the
Interface Specification, reads registers after reset and checks their
reset values or that they are known, and checks that every output is known
once its domain has been out of reset for ten edges of its clock.

``make gl-test`` puts the netlist into both nodes of the two-node bench
under a shell named ``wtt_core``, which takes the signals that the bench
observes inside the core from the ports of the netlist's own units. It runs
one top-level test (``build_options`` with seed 36 at N = 2^14). The
combinational cells are modelled by their TT Liberty functions and the two
flop types by small models in ``dv/gl``. The netlist and its units are kept
as modules of their own, so each unit is compiled once and shared by both
nodes. The cell models carry no delays or timing checks, so the test checks
the netlist's function and not its timing.

10 Measurement Conditions
=========================

10.1 Lock, Steady State and Arithmetic
--------------------------------------

The simulation figures of the README come from the two-node bench, with a
modeled 10 km link and 5 ps RMS jitter on every clock edge, and with every
flop starting from a random value (section 1.6). Each figure is taken at the
DDMTD ratio N, the sync interval S (in cycles) and the commit given in its
row. The figures of commit 05b35a8 come from the CI check run of that commit
or from the run named in the row. Lock and steady-state figures come from
single seeds and were measured while layout runs loaded the machine.

Frequency lock is counted from the slave port's link-up, and phase lock from
frequency lock. ``lock_long_interval`` reaches FREQ_LOCK at S = 2^24 before
the master has sent a SYNC, and then locks its phase at S = 2^15, because
phase lock at S = 2^24 takes hours of simulation on this bench. On the servo
unit bench the records reach the servo at the spacing of S = 2^24. That run
used commit c760692, whose servo RTL is the same as that of commit 05b35a8.

Steady-state figures are the mean, the RMS about the mean and the worst
offset against true time (section 2.2). The 2,000-exchange runs of
``make steady-2000`` and ``make steady-full-2000`` ran on the release RTL
(commit d2a6402) side by side, beside layout runs and other simulations at a
load average of 15 to 30 on eight cores. Each measured 2,000 exchanges after
PHASE_LOCK, and took about 6,600 s of wall time (5,800 s of processor
time) at about 10 us of simulated time per second.

The figures at the full ratio for the master step, the master oscillator
change and ``lock_full_ratio`` come from one run of the eleven entries
tagged ``+LOG2N=14`` in ``dv/tests.list`` on a bench built from commit
f417444, whose RTL is the release RTL. A master step of 2 ns lets
PHASE_LOCK fall after five records, because the offset passes
PHASE_UNLOCK, and the tests require that every record after the step is
fine and that the slave stays in PHASE until PHASE_LOCK returns. The
loop-model sweep runs 960 starts per S, from five start errors, fifteen
forced entry offsets from -STEP_THRESH to +STEP_THRESH and natural entries,
with twelve noise draws each.

The latency figure is the marker arrival less the true arrival over 50
receive resets, 25 per direction, each on a bitslip other than the one
before it, taken with the test of commit 0ef7d1a. They covered 14 bitslips
at the slave, with errors of -1.56 to -0.09 ps, and 15 at the master, with
errors of -1.07 to +0.39 ps. The marker protection figures were taken on
commit 0153b08. In ``marker_header_as_sync`` one of the 48 changed headers
has a valid check, and it is refused by its info word.

10.2 Suite, Coverage and Mutants
--------------------------------

The suite, coverage and mutant figures come from ``make regress`` on commit
08ef899, whose RTL is the release RTL, with five jobs on a machine shared
with a layout run, the two-core CI run and other simulations. Its coverage
step ran the 69 entries of ``dv/tests.list`` at N = 2^10 and the unit benches
on the coverage builds in 2,986 s. 67 entries passed.
``xchg_same_cycle_stamp_followup`` failed as listed (section 11.3), and
``xchg_ready_order`` failed because its stimulus numbered two exchanges
ahead of the master's SYNC count (section 11.3). Its stimulus was corrected
after the run, and it passed alone at seeds 73, 11 and 2027. Line coverage
was 98.0 % (3,261 of 3,328 lines), branch coverage 97.5 % (5,387 of 5,523),
and all 12 cover points of the test plan were hit. Its 11 entries at N = 2^14, ``lock_full_ratio`` among them, passed on the
bench at the full ratio in 1,710 s. The mutant step ran rows M01 to M32
of that commit in 2,143 s: 24 killed, 3 proved equivalent, none survived,
M01 and M02 waived (section 6.3), M15 and M22 gone (section 6.1), and M06
not run, because its test ``xchg_ready_order`` failed without a mutant. M06
was killed in 9 s on commit e348442, where that test's stimulus is
corrected. The loop check passed on every exchange log of the run except
those of ``master_step_bound`` seeds 93 to 95 (section 11.7). The whole
regression took 6,845 s.

M33 to M44 were added after commit 08ef899 and ran alone with ``mutants.py run
--only`` on commit bce9ed5, whose RTL is the release RTL. The slave rows ran
on the schema bench, whose build took 307 s, and their two tests passed with
``+MUTANT=0`` in 32 s and 579 s. The unit rows ran on copies of their own,
two at a time, at a load average of 20 to 28 on eight cores. The time of a
unit row in the following table includes its own bench build, and that of
a slave row is its test run alone.

=====  ======================  ==================================================  ======================  ========  ========
Row    Line                    Fault                                               Test                    Result    Time (s)
=====  ======================  ==================================================  ======================  ========  ========
M33    wtt_servo.sv:240        Entry allowed at abs(FREQ_ERROR) = ENTRY_THRESH     ``unit-servo``          killed    381
M34    wtt_servo.sv:429        Large record steps STEP without an allowed entry    ``unit-servo``          killed    383
M35    wtt_servo.sv:266        Sign of h x BOUND_FREQ in the aid error reversed    ``unit-servo``          killed    376
M36    wtt_servo.sv:279        Upper aid clamp only with bits 32 and 31 both set   ``unit-servo``          killed    1111
M37    wtt_servo_calc.sv:175   Bound compare reversed                              ``unit-servo``          killed    362
M38    wtt_servo_calc.sv:195   Held step keeps P0, as the flag is read early       ``unit-servo``          killed    648
M39    wtt_servo.sv:805        Bound flag cleared by aid steps, kept by recovery   ``unit-servo``          killed    634
M40    wtt_servo.sv:355        Recovery step with FREQ_KP as well as FREQ_KI       ``unit-servo``          killed    1109
M41    wtt_servo.sv:458        Recovery and aid steps only with both flags set     ``unit-servo``          killed    724
M42    wtt_xchg_slave.sv:235   Message numbers compared on their low byte          ``unknown_seq``         killed    19
M43    wtt_xchg_slave.sv:397   High byte of DELAY_RESP unchecked after FOLLOW_UP   ``unknown_seq``         killed    16
M44    wtt_xchg_slave.sv:519   XCHG_TIMEOUT truncated to 20 bits, not limited      ``xchg_timeout_limit``  killed    17
=====  ======================  ==================================================  ======================  ========  ========

The slave rows were all stopped by assertions of the exchange-table
properties (``a_resp_counted`` for M42 and M43, ``a_timer_sane`` for M44)
before their tests reached their own checks. M33 and M38 were stopped by
servo checker assertions, and the other killed servo rows by the unit
bench's comparison with its model.

M36 and M40 survived the first runs, on the unit bench of commit bce9ed5.
That bench took the aid clamp only at the reset FREQ_KI, where any error
above about 3.1 x 10^8 already saturates dI at 2^36, so the clamped error
(2^31 - 1 in the Interface Specification, section 13) and the mutant's
2^31 + 429,496 gave the same I and W. Its recovery steps ran with FREQ_KP
zero in the reset configuration and in four of the six random choices. The
bench has since gained aid steps at both clamps with FREQ_KI = 1 and
recovery steps with FREQ_KP set (section 2.4), and both rows were killed on
it (commit d78ac07). Their times in the table are those of these runs.

10.3 Formal Proofs
------------------

All 13 tasks passed in 287 s in the two-core CI run of commit cb38d15. In
the eight-core run of commit 05b35a8, the cover task of the crossing reached
its 300 s wall-clock limit at a load average of about 25. Since commit
0a981c6 ``formal/run.sh`` limits each task by processor time and keeps a
wall-clock limit for hangs only. With that limit all 13 tasks pass, and the
crossing's bounds took 1,554 s of wall time at the same load.

10.4 CI Run Time
----------------

The two-core figure comes from ``taskset -c 0,1 bash .ci/run`` on a clean
clone of commit fee7f78 with an empty HOME. Every other process of the
machine was moved to its other six cores, where a layout run and other
simulations ran at a load average of 12 to 20, so the run shared the memory
system with a loaded machine. It passed in 3,318 s with the 35 entries of
``dv/landing.list`` at that commit (4,325 processor seconds), one of them
(``apb_presetn_traffic`` seed 84) reported as a known issue, which a later
commit of the test corrected. Later commits change that test and documents
only. The following table lists the steps of the
run, with their start and length in seconds.

==============================  ==========  ==========  =======
Step                            Start (s)   Length (s)  Result
==============================  ==========  ==========  =======
Packages and tool checks        0           12          pass
Lint                            12          12          pass
Elaboration                     24          45          pass
Formal proofs, in background    12          416         pass
Bench build, N = 2^14           69          360         pass
Bench build, N = 2^10           429         210         pass
Tests at N = 2^14 (3 entries)   639         950         pass
Unit benches (14 runs)          639         2,120       pass
Tests at N = 2^10 (32 entries)  639         2,675       pass
Loop check                      3,314       4           pass
Whole run                       0           3,318       pass
==============================  ==========  ==========  =======

The unit benches' time is almost all the builds of the arithmetic and servo
benches, whose 14 runs take about 110 processor seconds together. The
longest landing entries are ``servo_one_lock`` (704 s of processor time),
``dac_saturation``, ``master_freq_change`` and ``marker_header_as_sync``
(502 s). The new APB and exchange entries take 49 processor seconds
together.

10.5 Synthesis, Layout and Gate Level
-------------------------------------

``make synth``, ``make gl-xcheck`` and ``make gl-test`` ran on commit
9cbf066, whose RTL is the release RTL. The worst clk path lies in the serial
multiplier of the exchange arithmetic. ``make gl-xcheck`` found 43 of 43
outputs known after reset. ``make gl-test`` ran ``build_options`` seed 36
with the netlist in both nodes. Its bench build took 3,439 s at a peak of
4.7 GB, and the run 20 min 38 s.

The default build synthesizes to about 142,000 cells, above the 40,000 cells
up to which the flow is run on a whole block. ``make pnr`` therefore lays out
the units one at a time from one configuration and one SDC. The exchange
engine (``wtt_exchange``) is laid out whole, with its master sequencers,
slave table, arithmetic and counters in one run. A unit's ports get separate
minimum and maximum delays, taken from virtual clocks that carry a 200 ps
source latency for the clock tree of the neighbouring units.

The nets that the timestamps are made of have bounds of their own in the
same SDC, which replace the port delays on their ports. ``make pnr`` and
``make pnr-signoff`` report them for every unit that contains them, and fail
when a bound is exceeded or its registers or paths cannot be found. The
DDMTD samplers take clk and ``rx_clk[p]`` as data, so any difference
between a port's two sampler delays enters its fine phase, and with it every
receive stamp. The offset error is half the difference between the slave's
t2 error and the master's t4 error, which cancel only when both nodes use
the same port at the same voltage and temperature. Stamp errors within 10 ps
therefore move the offset by at most 10 ps, a fifth of the 50 ps target.
The toggle delay, the clock skews at its two ends and the stamp error must
together stay below the quarter period (469 ps) by which the chosen sampling
edge clears the launching ``rx_clk`` edge (Interface Specification, section
10.2). Their bounds below add up to 370 ps, which leaves 99 ps for clock
jitter and the error of the averaged phase. The event bus is first used when
the merger takes the event, more than three clk periods after its launch,
and is held to one period.

The following table lists the bounds, which hold at both corners. A maximum
includes the setup time of the capture flop and a minimum its hold time.
Skews and differences are bounds on the magnitude.

===================  ==================  ==========================  =================================================
Quantity             Bound (ps)          Checked in                  Measured
===================  ==================  ==========================  =================================================
Sampler delay        60 max, -50 min     ``wtt_ddmtd``               From the sample port to the first sampler stage
Sampler difference   4                   ``wtt_ddmtd``               ``rx_clk_sample[p]`` delay less ``clk_sample``
                                                                     delay
Stamp error          10                  whole core                  Each sampler arrival less its clock's arrival at
                                                                     the framer's input register (``rx_clk[p]``) or
                                                                     at the merger's rising capture (clk),
                                                                     ``rx_clk[p]`` less clk
Event toggle         280 max, 0 min      whole core                  From the toggle register to the rising and
                                                                     falling captures
Event bus            1,875 max, 0 min    whole core                  From the bus registers to the merger's flops
Framer share         180 max, 30 min     ``wtt_framer``              From the toggle and bus registers to the output
                                                                     ports
Merger toggle share  70 max, -30 min     ``wtt_merger``              From the toggle input port to the captures
Merger bus share     1,600 max, -30 min  ``wtt_merger``              From the bus input ports to the merger's flops
Launch skew          40                  ``wtt_framer``, whole core  ``rx_clk[p]`` at the toggle register less at each
                                                                     input register
Capture skew         40                  ``wtt_merger``, whole core  clk at the falling capture less at the rising
                                                                     capture
===================  ==================  ==========================  =================================================

The framer's share holds the buffer that the flow puts on every port of a
unit laid out alone. The shares of the framer and the merger leave 30 ps of
the toggle bound and 95 ps of the bus bound to the nets between the units,
and the sampler difference leaves 6 ps of the stamp error to the clock trees
of the core. The sampler minimum lies below every hold time, so that no hold
buffer is placed on one sampler alone. OpenSTA drops every path between
asynchronous clock groups, path delays included, so in the whole core each
``rx_clk[p]`` is paired with clk through a one-period bound instead of a
group, which every other crossing of the pair meets in ``make synth``. The
stamp error and the nets between the units depend on the clock trees and
routes of a layout of the whole core, which has not been run. Sign-off
computes the stamp error from the clock arrivals of such a layout.

The DDMTD, the merger and the framer were laid out from the RTL of commit
8f2ad31 with the SDC of commit 0d063b3. All three routed with no violation
and meet every bound of the timestamp nets at both corners, as the following
table gives (figures in ps). Their worst setup slack is the margin of a
timestamp-net bound (60 ps less 47.5 ps on a DDMTD sampler, 70 ps less
52.0 ps on the merger's toggle and 180 ps less 144.7 ps on the framer's
bus), not a register-to-register path.

==============================  ==============  ==============  ========
Path                            Slow corner     Fast corner     Bound
==============================  ==============  ==============  ========
DDMTD samplers, maximum         47.0 to 47.5    22.2 to 22.5    60
DDMTD samplers, minimum         0.9 to 1.4      -1.6 to -1.4    -50
DDMTD sampler difference        -0.2, +0.1      -0.1, +0.1      4
Merger toggle, maximum          52.0            24.3            70
Merger toggle, minimum          2.8             -0.8            -30
Merger bus, maximum             872.2           399.1           1,600
Merger capture skew             21.8            8.2             40
Framer toggle, maximum          137.6           61.0            180
Framer toggle, minimum          123.5           57.2            30
Framer bus, maximum             144.7           64.5            180
Framer launch skew              -4.5            -2.9            40
==============================  ==============  ==============  ========

The source files of every other routed unit are the same at its RTL commit
as at the current RTL. The time base and the PPS unit come from
``make pnr-signoff`` on layouts of earlier rounds, and the commit in their
rows is the last change of their RTL. The servo's layout on the release RTL
reached global routing with two cores, and its detailed routing was run
again from the saved global-routing database on a less loaded machine. It
ended with no violation after five passes (3,926, 341, 143, 3 and 0
violations).

The detailed router holds a quarter of the die's routing tiles in memory at
once, so its memory follows the die area rather than the cell count or the
number of threads. Its first pass leaves about 0.066 violations per cell pin
in every unit, the servo included. The register file is mostly flops, each
with a tie cell, and routes without congestion (13 % of the routing
resources after global routing). At 40 % utilization its first pass ended
with 11,203 violations at 13.4 GB, and at 25 % with 10,451 violations at a
peak of 18.3 GB after 1 h 44 min, where global routing gave +571.2 ps setup
and +16.7 ps hold slack. Neither run finished its later passes in the hours
it was given beside the other runs. ``syn/config.mk`` places the register
file at 60 % utilization and 0.75 placement density. At that setting, on
the RTL of commit 03436e3 with all eight cores, global routing gave
+565.3 ps setup and +20.9 ps hold slack, and the first detailed-routing pass
ended after 54 min with 8,403 violations at a peak of 13.6 GB. The run was
stopped 10 % into its second pass, at 13,248 violations, to free the memory
for the two-core CI run.

The whole exchange engine passed global routing on the release RTL with
+27.4 ps setup and +31.4 ps hold slack, using 19.1 % of the routing
resources with no overflow. Its detailed routing reused the pin access of
global routing (``DETAILED_ROUTE_ARGS`` with ``-no_pin_access``, given on
the command line). It was in its fourth pass when the figures were
collected, after 12,502, 1,486 and 1,050 violations at the end of the first
three, at a peak of about 13.3 GB. The run is not finished, and the pin
access setting is not in ``syn/config.mk``.

10.6 Protocol Models
--------------------

The model figures were taken on commit ce05f0e at a load average of 27 to
37. The message model ran in 799 s in that run and in 3,091 s in another at
the same load, against 198 s on an unloaded machine before its extension
check was added.

11 Known Issues
===============

11.1 Release Status
-------------------

This is not release 1.0. The bounded, frequency-aided phase loop, the 16-bit
DELAY_RESP check with the hardware timeout limit, the 2,000-exchange figures
at both ratios and the per-landing CI within 60 minutes on two cores are in,
but the release still lacks the following:

* the finished layout of the register file and of the whole exchange engine
  (section 11.2),
* a layout of the whole core, without which the stamp error and the nets
  between units of the timestamp budget (section 10.5) are not measured,
* a passing ``make regress`` on the release commit (section 11.2).

11.2 Layout and Regression
--------------------------

``make pnr`` has not finished the register file or the whole exchange engine
(section 10.5). The register file has been started seven times. Five runs at
40 % and 25 % utilization reached detailed routing, and none finished it
in the hours it was given beside the other work of the machine. The sixth, at the
60 % now in ``syn/config.mk``, was stopped in floorplanning, because the
machine's memory could hold the detailed routing of only one large unit and
the exchange engine had passed global routing. The seventh, at 60 % on the
current RTL of the register file, was stopped in its second detailed-routing
pass after 8,403 violations in the first.
The exchange engine has run three times. The third run passed global
routing and was in its fourth detailed-routing pass, with 1,050
violations after the third, when the figures were collected. The README lists
both with their best figures.

``make regress`` ran on commit 08ef899 and failed in three steps (section
10.2): the coverage step on ``xchg_ready_order``, whose stimulus was
corrected afterwards (section 11.3), the mutant step on M06, which could not
run for the same test and was killed on the corrected commit, and the loop
check on three logs of ``master_step_bound`` (section 11.7). It has not run
again since. The tests changed after that commit (``latency_resets`` at
50 resets with its bitslip check, ``dac_saturation``, ``marker_bit_error``,
``master_reset_midexchange``, the new ``master_step_relock`` entry at a
1.7e9 s step, ``xchg_ready_order`` and the directed steps of the servo unit
bench) ran alone or in the CI run of the final commit, not in a whole
regression.

11.3 Failing Tests
------------------

``xchg_same_cycle_stamp_followup`` fails and is listed in
``dv/known_issues.list``, because the ports cannot bring a SYNC's receive
stamp and its FOLLOW_UP into one cycle. The exchange-table proof and the
protocol models cover that case.

The exchange tests that failed after markers came to carry 8-bit numbers
were analysed, and each fault lay in the stimulus or in the servo, not in
the exchange engine. ``unknown_seq`` passes since the slave pairs a
DELAY_RESP with its FOLLOW_UP on all 16 bits. ``xchg_late_delay_resp`` sent
its frames with single IDLE words between them, where a message header
needs two (Interface Specification, section 8.1), so its DELAY_RESP never
left. ``xchg_slave_step_during_arith`` failed on the servo before the
phase-term bound, whose 2 ns step commanded about 9.7 ppm in PHASE and fell
back to FREQ. ``xchg_ready_slot_busy_arith``, ``xchg_slot_claim_during_arith``
and ``xchg_timeout_while_ready`` injected exchanges numbered ahead of the
master's own SYNC count, which the master extends to the number 256 below
and the slave then refuses. They now inject the numbers that the master
extends to, with the same low byte. Each passed alone at its seed of
``dv/tests.list``: ``unknown_seq``, ``xchg_late_delay_resp`` and
``xchg_event_crossing_busy`` on the exchange RTL of this release before the
servo was merged, and the other four on the merged RTL.
``xchg_ready_order`` failed the same way, with exchanges a and b numbered
61 to 99 ahead of SYNC n. It now injects them 157 to 195 behind n with the
same low bytes and passes on the merged RTL at its seed and at seeds 11
and 2027, while a copy that expects the records in slot order fails.

11.4 Link and Protocol Limits
-----------------------------

A message header needs an IDLE word directly followed by another fill word
(Interface Specification, section 8.1). A user stream whose frames are
separated by single IDLE words therefore holds every message, and the SYNCs
behind it, for as long as it lasts. ``marker_behind_frame``,
``master_step_frame`` and ``xchg_master_step_followup_late`` ran with single
IDLE gaps before the marker check and now run with two.

A user word that starts with K28.5 D21.4 but is not IDLE, sent right after
the IDLE word that takes a message header, is replaced by the info word.
The header's slot is decided before the second half of the next word is
seen (Interface Specification, section 8.1).

A user ordered set with variable data characters that is damaged into a
marker passes the check with probability 2^-8, and errors in two or more
characters of one word can pass it. Both are stated as residual rates in the
Interface Specification, section 11.5.

A DELAY_REQ held after its entry was freed can pair two markers in one
record if a SYNC number repeats within about one round trip. The operating
conditions of the Interface Specification, section 11.2, exclude that case,
and no test or proof covers it. A held DELAY_REQ n taken while a new entry n
holds t2 is proved to count as that entry's own (``one_request`` and
``held_request``), but no test of the two-node bench reaches the case.

11.5 Phase Lock at the Longest Interval
---------------------------------------

Phase lock within 300 exchanges is specified up to S = 2^23. The servo unit
bench at the spacing of S = 2^24, with STEP_THRESH scaled to the interval,
locked from +20, -20 and +0.3 ppm after 101, 100 and 44 records. Phase lock
at S = 2^24 has not run on the two-node bench.

11.6 Verification Method
------------------------

M01 and M02 are waived in ``dv/mutants/waivers.tsv``. M01 shows only with an
rx_clk at a third of its rate, which lies outside the clock table, and its
depth-46 counterexample was not reproduced (a bounded run passed depth 42
and was stopped). The drop branch of M02 cannot change what is resent.

M27 is proved equivalent on the master with the registered role of the
exchange engine (``formal/wtt_xchg_master_env.sv``), because the proof on the
whole engine did not finish within the 3,600 s row limit. Reset-value
mutants are proved equivalent with a Yosys miter and ABC's ``dprove``
instead of eqy or mcy, because the partitioned check of eqy fails on the
partition of the mutated flop.

The schema bench with ``+MUTANT=0`` is checked only by its tests passing,
not by comparing its logs with those of the product bench.

The handshake restart after a reset of one side is argued and not checked,
because metastability is modeled neither in simulation nor in the handshake
proof.

The rule that no link_down is counted before the first link-up is not
checked in simulation. A framer flop can start from a random 1 that counts
as a fall once its reset acts (section 1.6), so ``regs_read_clear`` clears
the counters after link-up.

Several tests read state inside the core (the time base value, exchange
records, servo status and the active calibration) besides the ports and
registers.

The message model ran past its five-minute limit on a loaded machine
(section 10.6) and has not been timed on an unloaded machine since its
extension check was added.

11.7 Phase Loop
---------------

An entry into PHASE with an offset just below STEP_THRESH takes 319 to 380
records to PHASE_LOCK in the loop model (``make loop-sweep``, S = 2^14 to
2^23), above the 300 exchanges of the lock target, which the natural entries
after lock from +20 and -20 ppm meet (45 to 128 records in the model). Such
an entry follows a relock after HOLDOVER with an offset of a few
nanoseconds at S = 2^14 (Interface Specification, section 13.10).

A frequency error left at entry that moves the offset outward can carry an
entry just below STEP_THRESH past it, so the servo steps once in PHASE (40
of 960 runs of the loop model at S = 2^14).

``make loop-check`` fails on the exchange logs of ``master_step_bound``
seeds 93 to 95, whose master steps of 2 to 2.9 ns under a locked slave hold
the phase term at its bound for about 160 to 240 records. The loop check
fits a linear PI loop to each PHASE stretch and has no model of the bound
or of a step of the master's time inside a stretch, so it reads the step as
offsets outside its envelope. The tests' own checks (every record fine, no
slave step, PHASE_LOCK regained) pass. These logs were first checked in the
full regression, because the per-landing list runs only the 100 ps step.

``rtl/wtt_servo.sv`` holds about 700 lines of logic with its declarations,
above the split guide of about 600 lines.

The slave-port rules of the Interface Specification, section 11.3, give no
outcome for an arrival exactly 128 numbers away from an entry's number,
which only a damaged marker that passes the check can bring.
