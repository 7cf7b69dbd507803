=============================================================================
Wasatch-TTC Design Review
=============================================================================

1 Method
========

The architecture was reviewed before any design work, with only the
requirements and the architecture as input and by reviewers who had no part
in the plan. Concrete cases were worked through the plan step by step, with
operations meeting on the same state, full queues, errors and resets in
mid-operation, and its budgets were recomputed. Only faults that could be
shown with a failing case were reported. The plan was fixed for each
finding (DR-1 to DR-10). A second review of the fixed plan found five more
cases (SR-1 to SR-5), and their rules are part of the Interface
Specification. The later changes to marker protection (section 4) and to
the phase loop with the 16-bit DELAY_RESP check (section 5) were reviewed in
the same way.

2 Findings
==========

The following table lists every finding with its failing case, its
severity, the fix taken or the reason for none, and the test or run that
covers it. Test names are those of the top-level suite. The unit benches
run as make unit-arith, unit-ddmtd and unit-servo, steady_state runs in the
suite shortened to 200 exchanges, and lock_full_ratio runs beside the suite
at N = 2^14 in make regress. A case marked "not covered" has no test yet.

+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| ID           | Failing case                               | Severity | Fix                                    | Covered by                       |
+==============+============================================+==========+========================================+==================================+
| DR-1         | The merger's falling capture was given one | High     | The falling capture uses the phase as  | phase_sweep and unit-ddmtd: the  |
|              | fixed latency. For a phase just below the  |          | a signed value in its upper range. The | rx phase is moved across a whole |
|              | wrap the falling sample lies a whole       |          | rule is given as a table of phase      | period, the capture boundaries   |
|              | period later than for a phase just above   |          | ranges, capture and correction         | and both sides of the wrap, and  |
|              | it, so the two sides of the wrap give      |          | (Interface Specification, section 10). | each arrival is checked against  |
|              | arrival times one clk period (1.875 ns)    |          |                                        | the true edge time.              |
|              | apart, about 0.94 ns of offset, and a      |          |                                        |                                  |
|              | phase that jitters across the wrap toggles |          |                                        |                                  |
|              | between them.                              |          |                                        |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| DR-2         | At the full ratio and +20 ppm the rx phase | High     | Frequency and phase have separate      | unit-ddmtd at +20 ppm and -20    |
|              | moves by a third of a period per beat, so  |          | valid flags. Beat periods are counted  | ppm at both ratios,              |
|              | a validity rule that requires consecutive  |          | by unwrapped 20-bit counters, and the  | lock_full_ratio and lock_10km.   |
|              | phases to agree clears the frequency error |          | frequency error is the exact ratio     |                                  |
|              | on every beat and the frequency loop never |          | (P_local - P_rx) / ((N + 1) x P_rx)    |                                  |
|              | starts. A beat period counted modulo N     |          | from a serial divider.                 |                                  |
|              | also wraps near -20.3 ppm, and a linear    |          |                                        |                                  |
|              | period-to-frequency scale reads -20 ppm as |          |                                        |                                  |
|              | -29.7 ppm.                                 |          |                                        |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| DR-3         | The frequency loop could start only after  | High     | The frequency loop starts at the slave | lock_10km: lock time from        |
|              | a complete exchange, which costs up to one |          | port's link-up from the DDMTD alone.   | link-up from +20 ppm and from    |
|              | sync interval plus the round trip (about   |          | The time step is taken at the first    | -20 ppm. lock_long_interval:     |
|              | 345 us at the default interval and over 2  |          | valid exchange after FREQ_LOCK.        | FREQ_LOCK at S = 24 before any   |
|              | ms at S = 20). The 2 ms frequency-lock     |          |                                        | SYNC, then phase lock at S = 15. |
|              | target could not be met, and the first     |          |                                        | Phase lock at S = 24 needs hours |
|              | step was taken while the frequency was     |          |                                        | of simulation and is not run.    |
|              | still 20 ppm off.                          |          |                                        |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| DR-4         | Timestamps carried no epoch of their own.  | High     | An 8-bit epoch is latched with every   | master_step_frame,               |
|              | A master step while a FOLLOW_UP waits      |          | timestamp. An entry completes only     | slave_step_merger,               |
|              | behind a frame sends the pre-step t1 with  |          | with equal remote epochs and the       | master_reset_midexchange,        |
|              | the new epoch, and the round trip absorbs  |          | current local epoch, the servo drops   | xchg_master_step_followup_late,  |
|              | the step. A slave step while a SYNC is in  |          | records of an old local epoch, and     | xchg_slave_step_sync_in_merger   |
|              | the merger, or while a complete exchange   |          | exchanges with a negative or too large | and                              |
|              | waits for the arithmetic, publishes a      |          | round trip are discarded.              | xchg_slave_step_during_arith.    |
|              | pre-step offset and causes a second step.  |          |                                        |                                  |
|              | A 2-bit epoch also repeats after four      |          |                                        |                                  |
|              | steps and restarts at a master reset.      |          |                                        |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| DR-5         | Exchanges stop while the link stays up (a  | High     | HOLDOVER has an exit for every cause   | holdover_relink: holdover        |
|              | burst of bad messages or the master's      |          | of entry (refined by SR-5), and the    | entered by link loss, by missed  |
|              | local reset), or firmware moves the slave  |          | roles of both ports are held in one    | exchanges and by a role change,  |
|              | role in two writes. The servo enters       |          | register that is written as a whole.   | each followed by relock.         |
|              | HOLDOVER and could leave it only by a      |          |                                        | xchg_role_loss_mid_exchange.     |
|              | relink, which never comes.                 |          |                                        |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| DR-6         | The master's time is set forward by 1.7e9  | High     | In PHASE a programmed run of exchanges | master_step_relock, with a step  |
|              | s while downstream slaves are in PHASE.    |          | above the step threshold causes a step | of 1 s and one of 1.7e9 s, whose |
|              | Later exchanges are valid with a huge      |          | and clears PHASE_LOCK. An offset       | offset is wide.                  |
|              | offset, but a slave stepped only before    |          | outside 64 bits is kept as seconds and |                                  |
|              | PHASE, so its phase loop stays on the      |          | subsecond, so a step of any size is    |                                  |
|              | rail.                                      |          | possible.                              |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| DR-7         | A FOLLOW_UP sent right behind its SYNC can | Medium   | A table entry is opened by whichever   | The exchange models of make      |
|              | reach the exchange engine before the       |          | of the SYNC's receive stamp and its    | model, which take both orders.   |
|              | merger's receive stamp of that SYNC. It    |          | FOLLOW_UP arrives first.               | xchg_followup_first and          |
|              | was dropped as unknown, and every exchange |          |                                        | xchg_stamp_first give the two    |
|              | timed out.                                 |          |                                        | orders at the slave table, and   |
|              |                                            |          |                                        | followup_behind_sync sends the   |
|              |                                            |          |                                        | FOLLOW_UP right behind its SYNC. |
|              |                                            |          |                                        |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| DR-8         | At 10 km the round trip is about 6.4e9 LSB | High     | The ratio (1 + alpha) / (2 + alpha) is | unit-arith (corners and random   |
|              | (2^32.6), so rtt x (2^32 + alpha) exceeds  |          | formed in Q0.64 from a 97-bit          | over the full alpha and          |
|              | 2^64 for any round trip above about 33 us  |          | dividend, and the delay is taken from  | round-trip ranges, against an    |
|              | and the delay wraps. Truncating alpha      |          | the full 128-bit product with the      | independent 192-bit reference),  |
|              | instead misses the one-LSB target.         |          | rounding given in the Interface        | and exchange_e2e, which checks   |
|              |                                            |          | Specification, section 12. The         | every record against the         |
|              |                                            |          | reference model uses the same rule.    | reference model.                 |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| DR-9         | At the 2^15 interval the 2,000-exchange    | Medium   | The interval range starts at 2^14,     | steady_state, which prints its   |
|              | measurement and lock take about 143 ms of  |          | which four table entries allow on 10   | wall time, at 50 exchanges in    |
|              | simulated time, 150 million cycles of two  |          | km. The measurement runs as its own    | the per-landing run and 200 in   |
|              | instances with at least four unrelated     |          | job on instances built without unused  | the suite. The 2,000-exchange    |
|              | clock edges per period each, which is tens |          | features, with an interval chosen from | figures are taken by make        |
|              | of minutes under Verilator with timing.    |          | the measured simulation speed.         | steady-2000 and make             |
|              |                                            |          |                                        | steady-full-2000 outside CI,     |
|              |                                            |          |                                        | because each takes about 6,600   |
|              |                                            |          |                                        | s.                               |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| DR-10        | With the oscillator's pull range equal to  | Medium   | Lock is judged from the measured error | dac_saturation (lower rail),     |
|              | the start error the DAC word sits on a     |          | alone, integration stops only against  | dac_saturation_high (upper       |
|              | rail, and a rule that declares no lock     |          | the rail, and each rail has its own    | rail), and unit-servo with rails |
|              | while saturated never gives FREQ_LOCK.     |          | status bit. The reference VCXO model's | at a +/-70 ppm start.            |
|              |                                            |          | pull range is wider than the start     |                                  |
|              |                                            |          | error, and the saturation case narrows |                                  |
|              |                                            |          | it.                                    |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| SR-1 Coarse  | A coarse stamp (fine phase not yet valid,  | High     | The coarse mark travels in the         | coarse_holdover (helper-domain   |
| timestamps   | rising capture used) can be off by most of |          | DELAY_RESP flags and in the exchange   | reset alone on a locked slave),  |
|              | a clk period. After a helper-domain reset  |          | record. In PHASE a coarse record is    | and unit-servo against the servo |
|              | on the master its t4 is coarse, the slave  |          | not used for steering or lock and      | reference model.                 |
|              | could not see it, and a phase loop fed     |          | counts as a missed exchange.           |                                  |
|              | with such an exchange moves the offset by  |          |                                        |                                  |
|              | up to about 0.9 ns and can make or break   |          |                                        |                                  |
|              | PHASE_LOCK.                                |          |                                        |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| SR-2 Master  | In PHASE the records above the step        | High     | A record above the step threshold in   | master_step_relock, and          |
| step and the | threshold that come before the step would  |          | PHASE is only counted. The integrator  | unit-servo (large records hold   |
| phase loop   | drive the PI loop with a huge offset, wind |          | and the DAC word hold until the step   | the word).                       |
|              | the integrator to the rail and leave the   |          | or a record below the threshold.       |                                  |
|              | loop far off frequency when the step is    |          |                                        |                                  |
|              | taken.                                     |          |                                        |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| SR-3         | A step that cleared both lock flags forced | Medium   | A step clears only PHASE_LOCK.         | freq_lock_kept (FREQ_LOCK across |
| FREQ_LOCK    | a new frequency lock after every master    |          | FREQ_LOCK is set when HOLDOVER is left | the first step and a short link  |
| across a     | step, and a HOLDOVER exit straight to the  |          | directly for the step check, and falls | drop), and unit-servo.           |
| step         | step check, which skips FREQ, left         |          | only on HOLDOVER, on SERVO_EN low or   |                                  |
|              | FREQ_LOCK low for good.                    |          | after the unlock run.                  |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| SR-4 Marker  | A bit error can turn a data word into a    | Medium   | A marker is accepted only when its own | marker_bit_error (sequence       |
| acceptance   | marker or shift the word boundary, and a   |          | characters and the next word's K28.5   | number changed, with the check   |
|              | timing event launched at the K28.5 alone   |          | arrive without code error, and the PCS | left as sent, and with a check   |
|              | then timestamps a false marker with a      |          | code error flag includes disparity     | matching the new number, which   |
|              | valid sequence number.                     |          | errors. The event still leaves exactly | only the code error on the next  |
|              |                                            |          | six rx cycles after the K28.5 edge, so | K28.5 refuses) and code_errors.  |
|              |                                            |          | latency stays constant.                |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| SR-5         | Under the DR-5 exit rule a HOLDOVER caused | Medium   | A HOLDOVER entered by missed exchanges | holdover_relink (missed          |
| HOLDOVER     | by missed exchanges is left at once,       |          | is left only by a valid exchange (not  | exchanges with the link up), and |
| after missed | because the link is still up and the       |          | coarse, current epoch). A HOLDOVER     | unit-servo.                      |
| exchanges    | frequency error is valid. The servo then   |          | entered by link or role loss is left   |                                  |
|              | cycles between HOLDOVER and FREQ every     |          | once the slave port is up and its      |                                  |
|              | missed run while no exchange arrives.      |          | frequency error is valid.              |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+

3 Model-Checking Findings
=========================

The exchange protocol and the slave table were model-checked before their
RTL was written. The following table lists the findings that changed the
design or are accepted as they are.

+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| ID           | Failing case                               | Severity | Fix                                    | Covered by                       |
+==============+============================================+==========+========================================+==================================+
| MC-1 Master  | Model checking of the exchange protocol:   | High     | After a reset a master port waits 2 x  | xchg_master_reset_sync_alias,    |
| restart      | after a master's clk reset its sequence    |          | XCHG_TIMEOUT cycles in the MASTER role | xchg_master_reset_stale_dreq and |
|              | number and epoch restart at 0, so a SYNC,  |          | before its first SYNC and drops every  | xchg_master_reset_old_followup.  |
|              | FOLLOW_UP or DELAY_REQ of the previous     |          | DELAY_REQ received before it           | The message model fails without  |
|              | incarnation carries the same number and    |          | (Interface Specification, section      | the rule and passes with it.     |
|              | epoch as a new one, and the slave          |          | 11.2).                                 |                                  |
|              | publishes an exchange that mixes the two.  |          |                                        |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| MC-2 Double  | Model checking: two bit errors in one      | Low      | None at first. The round-trip check    | xchg_marker_seq_double_error and |
| bit error in | character can change a SYNC's sequence     |          | discards the record when the sync      | xchg_marker_seq_double_error_s17 |
| a marker     | number without a code or disparity error.  |          | interval exceeds the round trip, and   | in the suite. The model's        |
|              | After a lost SYNC n, a corrupted SYNC n+1  |          | otherwise its offset of about half an  | corruption variant shows the     |
|              | read as n gives a record whose t1 and t2   |          | interval only counts toward step_run   | case.                            |
|              | come from different SYNCs.                 |          | in PHASE. Superseded by MC-2 reopened  |                                  |
|              |                                            |          | (section 4), whose fix is the check    |                                  |
|              |                                            |          | character.                             |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+

4 Marker Protection Review
==========================

The marker protection change was reviewed once more against the
requirements, the whole architecture and the Interface Specification, by a
reviewer who had no part in it. The draft under review had the check
character and the 8-bit marker number only. The following table lists the
case that led to the change, which reopens MC-2, and the three faults found
in the draft.

+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| ID           | Failing case                               | Severity | Fix                                    | Covered by                       |
+==============+============================================+==========+========================================+==================================+
| MC-2 Mixed   | Two bit errors in one 8b/10b character can | High     | Byte 2 of a marker is a check over its | marker_lost_replaced (SYNC n     |
| record,      | turn SYNC n+1 into SYNC n after SYNC n was |          | type and the low eight bits of its     | lost and SYNC n+1 changed into   |
| reopened     | lost, with no code or disparity error. The |          | sequence number (type ^ seq[7:0] ^     | SYNC n, with RTT_MAX at its      |
|              | slave pairs t1 of SYNC n with t2 of SYNC   |          | 0x5A), so any change confined to one   | reset value of 1 ms) and         |
|              | n+1 and publishes a record that is wrong   |          | data character fails it. Markers carry | marker_single_char (one          |
|              | by about one sync interval. The round-trip |          | 8-bit numbers, and messages keep       | character of a SYNC or DELAY_REQ |
|              | check misses it whenever RTT_MAX exceeds   |          | 16-bit numbers under their CRC         | replaced).                       |
|              | the sync interval, which the default       |          | (Interface Specification, sections     |                                  |
|              | always does. A DELAY_REQ whose number is   |          | 7.1, 8.3 and 11).                      |                                  |
|              | damaged gives the same.                    |          |                                        |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| MR-1 Master  | A DELAY_REQ reaches the master with a code | High     | An IDLE word ends BUSY (counted        | marker_master_discard: a         |
| stuck in     | error in byte 2, and its receiver enters   |          | msg_bad, because the message is        | DELAY_REQ with a code error in   |
| discard      | DISCARD, which only a header or link loss  |          | unfinished) and ends DISCARD, because  | byte 2 at the master and a       |
|              | ended. The master never receives a header, |          | the words of a message take            | FOLLOW_UP whose check word lost  |
|              | so with markers refused during DISCARD     |          | consecutive fill slots. A marker is    | its K28.5 at the slave, each     |
|              | every later DELAY_REQ is refused, every    |          | refused in BUSY and in DISCARD and     | followed by exchanges that       |
|              | slave entry times out, and the slave stays |          | counted marker_refused (Interface      | complete from the next SYNC.     |
|              | in HOLDOVER with the link up. With only    |          | Specification, section 8.4).           |                                  |
|              | BUSY refusing, an IDLE damaged into a      |          |                                        |                                  |
|              | DELAY_RESP header, or a FOLLOW_UP whose    |          |                                        |                                  |
|              | check word lost its K28.5, refuses the     |          |                                        |                                  |
|              | next marker.                               |          |                                        |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| MR-2         | 0xE4 (D4.7) and 0xE1 (D1.7) differ in two  | High     | The transmit framer places a header    | marker_header_as_sync: FOLLOW_UP |
| FOLLOW_UP    | bits of the 6b code with the same          |          | only in a fill slot whose next word is | headers changed into SYNC codes, |
| header as    | disparity, so BC E4 h l turns into BC E1 h |          | also a fill word, and the info word    | one of them with a valid check,  |
| SYNC         | l with no code error. For one number in    |          | takes that slot (section 8.1). The     | with short user frames offered   |
|              | 256, l equals the check of (E1, h). A user |          | receiver refuses a marker whose next   | behind them, and no record may   |
|              | frame may follow the header, so the        |          | word is a core word other than a       | mix two SYNCs.                   |
|              | next-word rule sees no message word and    |          | marker or a header, or whose next word |                                  |
|              | SYNC h is accepted. At S = 14 on 10 km,    |          | has a code error in its K28.5 or type  |                                  |
|              | with h = N+1 to N+3 for a last SYNC N, the |          | character (section 8.3).               |                                  |
|              | older entry of the slot is reused,         |          |                                        |                                  |
|              | DELAY_REQ h is answered, the real SYNC N+j |          |                                        |                                  |
|              | is dropped as a duplicate, and a record    |          |                                        |                                  |
|              | with an offset about j/2 sync intervals    |          |                                        |                                  |
|              | wrong (15 to 46 us) is published with a    |          |                                        |                                  |
|              | round trip of 6 to 67 us, below RTT_MAX.   |          |                                        |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| MR-3 Check   | A fixed ordered set BC T a b of the        | Medium   | The check of type t and number a never | marker_fixed_primitives: the     |
| against IDLE | product's table, with b equal to the check |          | equals a, so no ordered set whose last | type character of IDLE, SOF and  |
| only         | of (E1, a), becomes SYNC a with certainty  |          | two data characters are equal (IDLE    | EOF changed into each marker     |
|              | through one damaged type character.        |          | and the usual fixed primitives) can    | type.                            |
|              |                                            |          | become a marker through one damaged    |                                  |
|              |                                            |          | character. A user set with variable    |                                  |
|              |                                            |          | bytes passes with probability 2^-8,    |                                  |
|              |                                            |          | which is stated as the residual rate.  |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+

The budgets were recomputed and show no fault. The check and the next
word's type character are sampled before the receive event's fixed latency
(E + 6) in both lanes. At S = 14 on 10 km the exchange timeout must lie
between about 100 us and 2^20 cycles, and the default of 2^19 cycles does.
The 2^8 marker numbers last 7.9 ms at S = 14.

5 Phase-Loop Bound and DELAY_RESP Check Review
==============================================

The bound on the phase loop and the 16-bit DELAY_RESP check were reviewed by
one reviewer who had no part in them. The input was the requirements, the
new servo and marker protection text of the architecture, and the DDMTD,
merger, exchange and servo sections of the Interface Specification. Faults
were sought in ordinary operation, at limits and mode changes, and against
the budgets. The following table lists the two faults found in the first
draft of the bound, and the check, in which no fault was found.

+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| ID           | Failing case                               | Severity | Fix                                    | Covered by                       |
+==============+============================================+==========+========================================+==================================+
| SB-1         | Lock from +20 ppm at S = 14 with 0.3 ppm   | High     | While the phase term is held at the    | make loop-sweep with residual    |
| Integrator   | of frequency error left at PHASE entry,    |          | bound, the integrator follows the      | frequency error and entry        |
| frozen at    | which happens in about one lock in ten     |          | frequency error measured by the DDMTD. | offsets of both signs at         |
| the bound    | with 0.36 ppm of noise per frequency       |          | PHASE is entered without a step only   | S = 14 to 23, and                |
|              | update. The entry step leaves about 35 ps, |          | below ENTRY_THRESH, which is tighter   | lock_full_ratio at               |
|              | growing by 9.2 ps per interval. By the     |          | than FREQ_THRESH. The Interface        | S = 14 and 17.                   |
|              | second record the output sits at a bound   |          | Specification, section 13.10, states   |                                  |
|              | of 0.2 ppm and the integrator stops        |          | the budget of entry error plus bound   |                                  |
|              | charging, so the node still runs 0.1 ppm   |          | plus overshoot inside the fine-phase   |                                  |
|              | off and the offset grows for about         |          | range.                                 |                                  |
|              | 530 records until it steps. Phase lock     |          |                                        |                                  |
|              | misses 300 exchanges, and a relock steps   |          |                                        |                                  |
|              | the time base. A bound above the residual  |          |                                        |                                  |
|              | instead lets entries of the other sign     |          |                                        |                                  |
|              | leave the fine-phase range (in the loop    |          |                                        |                                  |
|              | model, forced entries above 62.5 ps at     |          |                                        |                                  |
|              | S = 14 already fail), so no single bound   |          |                                        |                                  |
|              | serves both.                               |          |                                        |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| SB-2 Chain:  | A master, node A and node B run at S = 14  | High     | The frequency aid of SB-1, so the      | master_freq_change at +0.5 and   |
| bound taken  | with a 0.2 ppm bound. A relinks after 60 s |          | bound limits the difference that the   | -0.5 ppm, and master_step_bound  |
| from the     | of holdover, 0.5 ppm and 30 us off, and    |          | DDMTD sees against the present clock   | at +/-100 ps, +/-2 ns and just   |
| node's own   | its frequency loop moves its clock by      |          | of the upstream node.                  | below and above STEP_THRESH, all |
| integrator   | 0.5 ppm within five updates. The output of |          |                                        | at N = 2^14.                     |
|              | B sits at its bound with the integrator    |          |                                        |                                  |
|              | frozen, so B runs 0.3 ppm slow. After the  |          |                                        |                                  |
|              | 30 us step of A, B steps, reloads its      |          |                                        |                                  |
|              | integrator from the DAC word and again     |          |                                        |                                  |
|              | slides for about 550 records before a      |          |                                        |                                  |
|              | second step of 1.7 ns, which the node      |          |                                        |                                  |
|              | below B also takes as a step. Every node   |          |                                        |                                  |
|              | below is out of lock for about             |          |                                        |                                  |
|              | 550 records.                               |          |                                        |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+
| 16-bit       | A DELAY_RESP damaged above bit 7 or        | No fault | The slave completes an entry only when | unknown_seq,                     |
| DELAY_RESP   | extended by the master to the wrong        |          | the 16-bit number of the DELAY_RESP    | marker_resp_extension and        |
| check        | number, or an XCHG_TIMEOUT above 2^6 sync  |          | equals that of the FOLLOW_UP, and the  | xchg_timeout_limit.              |
|              | intervals that lets 8-bit numbers repeat   |          | hardware enforces the timeout limit    |                                  |
|              | within the life of one entry. The review   |          | (Interface Specification, sections     |                                  |
|              | worked through a DELAY_REQ taken from a    |          | 11.3 and 11.4).                        |                                  |
|              | SYNC with the same low byte, which the     |          |                                        |                                  |
|              | master extends to the number of that SYNC, |          |                                        |                                  |
|              | also with a lost FOLLOW_UP, with the       |          |                                        |                                  |
|              | DELAY_RESP first and across the 16-bit     |          |                                        |                                  |
|              | wrap, and found no fault in the check.     |          |                                        |                                  |
+--------------+--------------------------------------------+----------+----------------------------------------+----------------------------------+

