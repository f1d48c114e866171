Design review
=============

The plan was reviewed before design work started, from three sides: ordinary
operation, limits and errors, and the budgets. A second review later worked
further cases through the plan. Each row below is a fault that held for the
plan, with the failing case, its severity, the fix taken into the
specification, and the test or run that covers it. A row marked "not covered
yet" has no test in the suite, and the known issues in the README list it.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - UART 8N1 at 8 samples per bit with the NCO 3% slow puts three decisions
       in one 16-sample word (stop bit, then a hard sync and data bit 0). CAN
       with one SJW resync does the same. Two lanes lose a bit.
     - high
     - Three decision lanes in the large build, two in the small one. Decisions
       are kept at least 6 samples apart, and commit refuses ``T - SJW < 6``.
     - Bitrec unit test ``boundary`` (three decisions in one word at the 15/0 boundary) and its spacing assertion, top-level ``uart_boundary_two`` and ``uart_boundary_three``. The CAN case: bitrec unit test ``can_boundary`` and top-level ``can_boundary_three`` in both builds.
   * - 2
     - CAN data byte 0 == 0x12 AND data byte 1 == 0x34. The first bit of byte 1
       cleared the level of comparator 0, so the AND never fired. SPI word 0
       AND word 1 fails the same way.
     - high
     - A level is cleared only by the next instance that the comparator itself
       selects, or by a frame start or abort.
     - Tree unit test directed cases (one slot and across slots), model self-test (SPI word 0 AND word 1), tree unit test ``multi_byte``, top-level ``spi_and``, ``can_and``, ``i2c_and`` and ``lin_and`` in both builds.
   * - 3
     - Counter limit 2 on an OR of two slots, with events at positions 4 and
       11 of one word. A flag registered in the previous word cannot place the
       hit.
     - high
     - Counters are bound to a state, limit hits come from prefix counts of the
       word's fire map, and the first step uses a saturated remaining count.
     - Sequencer unit test directed cases (limits 1, 2 and 3 in one word, limit 2^24), top-level ``wide_limits``.
   * - 4
     - A 16-position sequential chain in the sequencer needs 24 to 45 ns at the
       slow corner against 14.8 ns usable.
     - high
     - A first-taken-branch table per state and entry position is computed a
       stage ahead. The loop takes one step from registered values and up to
       three lookups. A fifth branch in a word sets a sticky overrun.
     - ``make synth-unit`` (sequencer alone at the slow corner), sequencer unit test with SEQ_STEPS and SEQ_STEPS + 1 branches in one word.
   * - 5
     - Glitch filter N = 4, deciding edge at position 14, then a bubble. The
       edge can only be accepted with the next valid word, so the record
       cannot leave 12 clocks after the deciding word.
     - high
     - The record leaves 11 clocks after the next accepted word, which is 12
       with no bubble. The specification and the model state this.
     - Top-level ``late_bubble`` (bubbles of 1 to 3 clocks after deciding edges at positions 12 to 15), and the latency check of every top-level record.
   * - 6
     - Back-to-back CAN frames with the NCO 3% slow count only 9 or 10
       recessive bits before the next start of frame, so waiting for 11 skips
       the frame.
     - high
     - Bitrec hard-syncs on a falling edge after at least nine recessive
       decisions. Row 24 later replaced the count of decisions by
       ``ceil(9.5 x T)`` samples of recessive line.
     - Bitrec unit test ``can_error`` (back-to-back frames at +3% and -3% with the start of frame in the second and third intermission bits). Top-level ``can_back_to_back`` in both builds.
   * - 7
     - Single shot done, comparator changed, ARM. A byte decided before the ARM
       reaches the comparators under the new value and triggers with a
       timestamp earlier than the arm.
     - high
     - Every successful commit flushes through an epoch tag on each word.
       Arming starts with the first word accepted after the write.
     - Top-level ``arm_in_flight``, ``commit_armed`` and ``disarm_arm``.
   * - 8
     - A period of 2^24 samples needs 25 integer bits, and a 24-bit field
       truncates it.
     - medium
     - The period has 25 integer bits and 8 fraction bits, and bit-time counts
       cover period plus SJW.
     - Bitrec unit test at exactly 8 and 2^24 samples per bit, register unit test range checks.
   * - 9
     - UART 0x55 at 8 samples per bit resyncs on every bit, and a chained NCO
       step needs 25 to 29 ns.
     - high
     - The in-word NCO step is written as selects among per-position
       candidates, with the wide count outside the loop.
     - ``make synth-unit`` (bit recovery alone at the slow corner). With this fix bit recovery alone missed 64 MHz by 0.026 ns and the slot by 0.412 ns. Row 25 covers the loop that replaced it.
   * - 10
     - A self-test with the engine disarmed never exercises triggers, holdoff
       or re-arm, and random 40-bit windows never expire in 65,536 clocks.
     - high
     - The sequencer runs armed during a session with short test settings, and
       the record MISR takes the per-word sequencer result.
     - Top-level ``bist_tree`` (TREE sessions with weighted test configurations every 512 words, signatures equal to the model's, words over 4 branches required) and ``make bist-coverage``. A sample of 8,192 faults first gave 37.3% against the 90% target, with 419 triggers and every state reached in the seed-1 session. The test plan gives the figures after each round of test points, and the target is still missed.
   * - 11
     - In the small build a 16-sample minimum holdoff is 31 ns, so the
       required 16 ns cannot be set.
     - medium
     - The minimum holdoff and window is ``SPC`` samples (one clock) in both
       builds.
     - Top-level ``holdoff_min`` and ``holdoff_gap`` in both builds, sequencer unit test.
   * - 12
     - Rates drawn log-uniformly over 8 to 2^24 samples per bit make 5,000
       UART frames take about 10 hours of simulation.
     - medium
     - The random draw is weighted toward short periods, with a few frames near
       2^24 in each run and more in a longer tier.
     - The CI time in the test plan, and the longest periods printed by every random top-level test. Frames at 2^24 run in the bitrec unit test and in ``make test-long``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 13
     - I2C STOP or repeated START: SDA is taken at the SCL rise before the
       marker exists, so a phantom data bit (0 for STOP, 1 for a repeated
       START) reaches the comparators and can trigger.
     - high
     - SDA is captured at the SCL rise and the decision is issued at the next
       SCL fall with that position. A START or STOP before the fall discards it.
     - I2C bit recovery unit test in ``dv/unit/dec`` (repeated START right after an SCL rise, STOP after an acknowledged byte), top-level ``i2c_restart_address``.
   * - 14
     - After a CAN error the decoder waits for 11 recessive bits, but with the
       NCO 3% slow only 10 are decided before the next start of frame, so every
       following back-to-back frame is lost.
     - high
     - The fix first taken (a start of frame after nine recessive decisions
       after an error) was returned to the architecture's rule of 11 when the
       CAN field events were specified. Nine apply only after a frame that
       ended without error. Row 24 later replaced both counts by
       ``ceil(9.5 x T)`` samples of recessive line.
     - Top-level ``can_overload`` (a frame in the third intermission bit
       after an error frame, at -3%, 0 and +3%).
   * - 15
     - Event holdoff of 1 counting the triggering condition: the first counted
       event ends the holdoff on its own sample and also triggers, so every
       match triggers.
     - high
     - With event holdoff, state 0 is active from the sample after the N-th
       counted event (and never before trigger + ``SPC``). Time holdoff keeps
       the same-sample rule.
     - Sequencer unit test (event holdoff of 1, ending mid-word), model self-test, top-level ``event_holdoff``.
   * - 16
     - Software reads a 48-bit timestamp in two APB reads, and a new trigger in
       between gives a torn value or a record mixed from two triggers.
     - medium
     - A read of the low timestamp word copies the rest of that record into a
       holding register, from which the other words are read. The re-arm
       timestamp works the same way.
     - Register unit test (snapshot reads).
   * - 17
     - The self-test signature depends on state left by earlier traffic and on
       input bubbles, so a good chip can fail.
     - high
     - A session starts from fixed slot, tree, sequencer and pipeline state,
       and the self-test controller makes its own word valid.
     - Top-level ``bist_slot`` and ``bist_tree`` start sessions after a checked traffic run and compare the signatures with the model's, which start from the rule's fixed state.
   * - 18
     - Words arriving while the reset synchronizer still holds the block are
       lost, so the timestamp origin moves by a word between resets.
     - medium
     - A registered ``sample_ready_o`` rises when the internal reset ends, and
       sample 0 is the first sample of the first word accepted with it high.
     - Top-level ``reset_traffic`` (ready after reset, first access after reset).

Found while building
--------------------

These faults of the specification were found by the model and the tests
while the CAN, LIN and I2C modes and the slot controllers were built, not by
a review.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 19
     - A commit wakes a UART slot while its bus is in mid-frame. Hunting takes
       the next falling edge inside the frame as a start bit and decodes the
       rest of the frame as a new one.
     - high
     - After a restart the first UART frame needs the line high for
       ``ceil(F x T)`` samples, with ``F`` the frame length in bits.
     - Bitrec unit test ``uart_restart``, model self-test, top-level
       ``slot_wake`` and ``slot_sleep``.
   * - 20
     - After every commit the first CAN frame is lost. Bit recovery waited for
       the first falling edge, so the decoder saw no recessive decisions
       before that frame's start and needs 11.
     - high
     - After a restart CAN bit recovery starts a bit at the first sample of
       the restart word, so an idle bus gives recessive decisions.
     - Model self-test (CAN first frame after a commit), top-level
       ``can_stuff_id`` and ``can_and``.


Review of the changed plan
--------------------------

A later review worked cases through the rebuilt bit-recovery loop, the CAN
frame start, the self-test test points and the layout plan. Two of its rows
came from weaknesses that the built design had listed: a false start that
took one of three decision steps, and a CAN frame lost after an error frame.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 21
     - CAN at 8 samples per bit, sample point 4, bus 3% fast, data bytes 0x07
       then 0x87, so a recessive-to-dominant edge comes only every 10 bits.
       Each gap drifts 2.4 samples, but commit capped SJW at 2 and the floor
       also capped the correction. After five gaps the sample reads the next
       bit, and a good frame gives a stuff or CRC error.
     - high
     - Commit allows ``T - SJW`` down to 5, so SJW 3 at a period of 8. The
       floor moves only the decision sample, and the bit timing stays on the
       realigned point. The specification states the sample-point and SJW
       envelope in which back-to-back frames are followed at 3%.
     - Top-level ``can_sjw_gap`` and ``can_back_to_back`` (both edges of the
       envelope) in both builds, and about one CAN configuration in 14 of the
       CAN random draw.
   * - 22
     - Large build, UART 8N1 at 8 samples per bit, sample point 4, glitch
       filter off, 2-sample noise after the stop bit. False starts checked at
       5 and 10 push the real start to a fourth loop step, and the start bit
       is lost or misplaced.
     - high
     - Every falling edge is a start candidate, and the first one whose start
       decision reads low starts the frame. A false start takes no lane and
       no loop step. After a false start the candidates are the edges in the
       word of its start sample and the word before.
     - Top-level ``uart_glitch_start`` in both builds (sample points 2 and 4)
       and the bitrec unit test ``uart_glitch``. The test plan explains why a
       false start and three real decisions cannot share one word.
   * - 23
     - UART 8N1 at 8 samples per bit, bus 3% fast, back-to-back frames: stop,
       start and data bit 0 at positions 0, 6 and 14 of one word. A decoder
       that takes two steps a word drops data bit 0.
     - medium
     - The decoders take ``DECISION_LANES`` steps a word, and each asserts
       that every valid lane of a word is stepped through.
     - The lane assertion of the UART, LIN and CAN decoders in every
       top-level run, with ``uart_boundary_three`` and ``uart_glitch_start``.
   * - 24
     - After an error frame, observer at 8 samples per bit, sample point 3,
       bus 3% slow. The 8-bit error delimiter can hold nine recessive
       decisions, so an overload flag in the first intermission bit was taken
       as a start of frame.
     - medium
     - Bit recovery counts recessive samples since the last rising edge. A
       hard sync, and with it a start of frame, needs ``ceil(9.5 x T)`` of
       them, which takes a frame in the third intermission bit (at least 9.7
       periods) and never an overload flag (at most 9.27). The 11-bit wait
       after an error is gone.
     - Top-level ``can_overload`` in both builds (-3%, 0 and +3%, sample
       points of 50% and 75%), the CAN unit test and the model self-test.
   * - 25
     - The rebuilt loop as first written (lookup, compare, select, add per
       step) is about 24 gate levels a step, so three steps need 14.4 to 18 ns
       against 14.0 ns usable with the wire margin.
     - high
     - The candidate stage tabulates the step outcomes for every start
       position, and the loop chains up to three table picks. Each step
       works out the next entries and bounds of every outcome in parallel,
       so the classification only selects. The loop registers its own
       decisions, and synthesis gives ABC a goal of 80% of the period.
     - ``make synth-unit`` on ``lvt_slot``: 2.093 ns against the 1.56 ns
       kept for wires, met (see the implementation note, Unit timing). The
       65,067 cells of bit recovery per slot miss its 20,000-cell budget,
       which the known issues list. ``make synth``: 2.186 ns in the
       loop, met. ``make pnr``: the loop's unit ``bitrec_nco`` passes with
       0.519 ns at the slow corner.
