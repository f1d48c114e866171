Test plan
=========

The block is checked at three levels. The transaction-level model in
``dv/model`` is written from the specification alone and predicts every
trigger record from the accepted sample words and the committed register
image. The top-level testbench in ``dv/tb`` drives both builds through their
ports and compares every record with the model. The hardest units have their
own testbenches, each with a reference of its own written from the
specification. Expected values never come from the RTL.

All simulations run in Verilator with assertions on, from random initial
state (``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``)
and on fixed seeds.

Model
-----

``dv/model/test/run.sh`` checks the model against hand-worked cases and
against generated frames. It builds and runs in under a minute. The cases
are:

- UART bytes with known record timestamps in both builds, edges at word
  boundaries, inverted lines, resync and SJW clamps, the decision floor, the
  glitch filter, parity errors and breaks, and the floor after a false start.
- UART glitches after a stop decision at word position 0, in both builds:
  three glitch candidates sampled high and then the real start (false
  starts take no lane), and a glitch candidate that reads the start bit and
  starts the frame at the glitch edge, with the stop, start and data bit 0
  decisions in one word of the large build.
- The idle wait after a restart: a start edge exactly ``floor(F * T)`` high
  samples after the commit or the last rising edge starts a frame, and one
  sample earlier does not. A false start after the wait has ended does not
  bring the wait back.
- SPI words, ranges, CS cut mid-word and bit-rate errors.
- CAN standard (0x123) and extended (0x1ABCDE12) frames with their CRC-15
  worked out by polynomial division in the test, a stuff bit right after the
  last identifier bit, a stuff error in a data byte, CRC, form and ACK
  errors, and the idle threshold ``H = ceil(9.5 T)``: a falling edge after
  exactly ``H`` and ``H - 1`` high samples from a restart at ``T = 16`` and
  ``T = 8.25``, and frames after a good frame, a NACKed frame, a stuff error
  and a dominant seventh EOF bit that start just after and just before ``H``.
- CAN after a restart: decisions start at the first sample of the restart
  word, so a frame after 11 idle decisions is the first frame and one after
  10 is not. A falling edge after 8 recessive decisions only resyncs, and
  after 9 it is a hard sync with the frame-start flag. The count after a
  recessive stuff error starts with the next decision (10 idle bits are too
  few, 11 are enough), and a dominant seventh EOF bit is a clean end (9 idle
  bits are enough, 8 are not).
- LIN frames with classic and enhanced checksums, each LIN error (sync,
  parity, checksum, stop bit), and breaks of 11 bits, one sample less, and
  one that began before the commit.
- I2C 7-bit and 10-bit addresses, a 10-bit read after a repeated START, a
  repeated START inside an address, a STOP after an acknowledged byte, and a
  bit-rate error that closes the transfer.
- I2C conditions: an SDA edge in the sample of an SCL rising edge is data,
  and one a sample later is a START. A STOP, a bit-rate error and a decision
  before the first START after a restart are ignored. A STOP aborts only a
  started, unfinished address or data byte (a 10-bit write address before A0
  and a cut data byte abort, a 7-bit address and a 10-bit read address do
  not). A START right after a bit-rate error is ``I2C_START``.
- Slot run bits word by word across a commit: the old epoch's words keep the
  last state, the first word of the new epoch is not in RUN, a refused commit
  changes nothing, and a slot named in a condition without comparators stays
  idle.
- Comparator formats: a standard identifier reports at the IDE lane, an
  extended one at its last bit, and each format yields nothing on a frame of
  the other. A 7-bit address decides no earlier than its fifth bit.
- Sequencer, holdoff, counters, timers, refused commits and status.

``dv/model/test/lvt_model_bist_test.sv`` checks the self-test part of the
model in the same run (see Self-test below).

``make xcheck`` writes random streams of all five protocols as VCD, decodes
them with sigrok-cli's ``uart``, ``spi``, ``i2c``, ``can`` and ``lin``
decoders, and compares them with the model's field log. Each frame is also
compared with what the generator meant to send. The streams carry injected
errors: UART parity and framing errors, SPI words cut by CS, I2C NACKs, CAN
CRC errors, stuff errors and NACKed frames, and LIN parity and checksum
errors. sigrok annotates NACKs and LIN errors, and those are compared with
it. sigrok's ``can`` decoder checks neither the CRC nor stuffing, so CAN
errors are compared with the stream only, and after a stuff error only the
fields before the DLC's end are compared.

The default run (seed 1, 40 cases of 8 frames per protocol) compares 320
frames of each protocol. A missing sigrok-cli, a decoder that sigrok-cli does
not list, or an annotation that the script cannot read fails the run.

Cross-check tolerance
  Values must match exactly. The first and last sample of a model field may
  differ from the start and end of sigrok's annotation by the frame's bit
  period plus 2 samples, because sigrok places its annotations by its own
  bit timing and not at the model's decision samples. A LIN break and a LIN
  error are one sample in the model, which must fall inside sigrok's
  annotation widened by the same amount. CAN RTR and SRR are compared by
  value only, since the specification reports them on a later lane than the
  bit that sigrok marks.

The generator keeps a few streams inside what sigrok decodes. CAN rate
mismatch stays within the oscillator tolerance of the drawn SJW and sample
point (at most 1%), remote frames carry DLC 0, and enhanced LIN checksums
avoid identifiers 62 and 63, which sigrok checks as enhanced. Each CAN case
starts with 11 to 12 idle bit periods, more than the ``ceil(9.5 x T)``
samples of recessive line that a start of frame needs, so the first frame is
compared too.

Top level
---------

Every record is checked for its clock, timestamp, state, source and field.
A record is due 11 clocks after the accept clock of the word that follows the
deciding word, and a re-arm reaches the live words in the same clock.
Records and re-arms due after the clock of a commit, a DISARM or a
self-test START are dropped. Every REARM_TS_LO read is compared with the
last re-arm due by its clock that was not dropped, and every REARM_TS_HI
read with the snapshot of the LO read before it. The model takes a word
only in a clock with ``sample_valid_i`` and ``sample_ready_o`` both high,
and ``sample_ready_o`` must stay high outside self-test sessions once it
has risen after reset.

Every STATUS read outside a self-test session is compared in all 32 bits,
in every run. The arm state and sequencer state are those of the model after
the last word whose sequencer result is in the output stage, which is 10
clocks after the accept clock of the following word, or the state set by a
commit or DISARM from the clock after it. The slot run bits are the model's
slot controller states for that same word, so a commit shows in them only
when its RESYNC word reaches the output stage. After a self-test session
every slot is IDLE until the next commit, so the run bits read 0 until the
word after that commit's RESYNC word reaches the output stage. A STATUS read
follows every ARM write.

Configurations are drawn by one ``randomize()`` call each, with weighted
constraints over the whole specified range: every comparator kind, field
and format bit on field widths of 1 to 32 bits, every branch kind, window
and action, counter limits and event holdoff of 1 to 2^24, timers and time
holdoff of SPC to 2^40 - 1 samples, qualifier margins to 255 and pulse
limits to 2^32 - 1, glitch lengths and line selection. Short values are the
common case so that limits, timeouts and re-arms are reached, and the top of
each range appears in a few percent of the draws.

Each test runs in both builds on a fixed seed from ``dv/tests/tests.list``.

=====================  ========================================================================
Test                   What it does
=====================  ========================================================================
uart_random            5,000 UART frames across the configuration range (5 to 9 bits, every
                       parity, 1 or 2 stop bits, 8 to 65,536 samples per bit with fractions,
                       ±3% mismatch, jitter, glitches, errors), random commits and bubbles
spi_random             5,000 SPI frames (every mode, both bit orders, 4 to 32-bit words, CS
                       polarity, CS cut mid-word, bit-rate errors), random commits and bubbles
spi_cs_drop            CS released mid-word, the word aborts with ``SPI_CS_ABORT``
uart_boundary_two      a bit edge at the 15/0 word boundary with two decisions in one word
uart_boundary_three    UART at 8 samples per bit with the NCO 3% slow, back to back, three
                       decisions in one word
late_bubble            bubbles of 1 to 3 clocks after deciding edges at positions 12 to 15
commit_armed           commits while armed with matching traffic in flight
arm_in_flight          ARM from disarmed and from done with matching traffic in flight
disarm_arm             DISARM and ARM two cycles apart
reset_traffic          reset in mid-traffic with a shadow write in flight, ``pready_o`` and
                       ``trigger_o`` low in reset, a read whose access phase completes in the
                       first clock with ``pready_o`` high, and a valid word accepted in the
                       first clock with ``sample_ready_o`` high
holdoff_min            holdoff of SPC samples
seq_random             random sequences over every branch kind, windows, counters, timers,
                       time and event holdoff, single shot, and both qualifier kinds as leaves,
                       each slot sending frames for 8,000 words per sequence
holdoff_edge           a match on the holdoff expiry sample and one sample either side
event_holdoff          event holdoff of 1 on the triggering condition, and event holdoff
                       ending mid-word
holdoff_gap            holdoff of SPC samples with back-to-back frames at the minimum gap of
                       each protocol, no qualifying frame missed
wide_limits            counter limit 2^24 and window 2^40-1, no early hit and the in-window
                       branch taken
slot_wake              a commit while armed wakes an idle slot in the middle of one of its
                       UART or SPI frames, no record comes from the cut frame, and the other
                       slot restarts
slot_sleep             a commit while armed sends a running slot idle in the middle of a frame,
                       and the idle slot gives no record
status_poll            back-to-back STATUS reads through triggers, holdoffs and re-arms, some of
                       them while the output stage trails the model
run_stall              every slot active and armed, the RESYNC word and the next one accepted
                       in the two clocks after an ARM, then 1 to 12 bubbles with STATUS read
                       every other clock: the run bits must read 0 until the word after the
                       RESYNC word is held, 10 clocks after the word that follows the bubbles
can_random             5,000 CAN 2.0A/B frames with stuff, CRC, form and ACK errors, overload
                       flags, SOF in the second (lost to the idle threshold) or third
                       intermission bit, ±3% mismatch and jitter, about one configuration in
                       fourteen at 8 samples per bit with SJW 3 and 0x07, 0x87 data bytes,
                       the other slots on any protocol
lin_random             5,000 LIN frames with breaks of 13 to 20 bits and short ones, bad sync,
                       wrong parity, classic and enhanced checksums right or wrong, stop bits low
lin_fast_break         LIN at T = 16 with breaks of exactly 13 bus bits from a bus 1%, 2% and
                       3% fast (201 to 205 samples), three frames at each rate: one
                       ``LIN_BREAK`` record per frame, and a second model fed with the same
                       words decodes every field of every frame
i2c_random             5,000 I2C transfers with 7-bit and 10-bit addresses, the 10-bit read
                       after a repeated START, ACK and NACK, cuts by STOP or repeated START
                       inside a byte, SCL periods from the 8-sample minimum up and faster
                       ones that break the decision floor
can_stuff_id           a stuff bit right after the last identifier bit, both formats
can_stuff_error        a stuff error mid-frame, and the next frame decoded
can_boundary_two       CAN at 8 samples per bit, bit edges at the 15/0 word boundary
can_boundary_three     CAN at 8 samples per bit with the NCO 3% slow and an SJW resync on each
                       recessive-to-dominant edge, three decisions in one word
can_back_to_back       back-to-back frames at +3% and -3% with the SOF in the third intermission
                       bit and 0x07, 0x87 data bytes (ten bits between falling edges), at both
                       edges of the CAN envelope of the specification (``SP`` of 0.27 T + 1
                       and 0.7 T - 1, ``SJW`` of 0.3 T) at T = 8 and at 16 to 64 samples per
                       bit, no frame missed
can_sjw_gap            CAN at 8 samples per bit, SP 4, SJW 3, ±3%, every frame with data bytes
                       0x07 then 0x87, every frame decoded
can_overload           an error frame, overload flags in the first and second intermission
                       bits and a frame in the third, at -3%, 0 and +3% with sample points of
                       50% and 75%, at T = 8 and 16 to 64: the frame is decoded and no
                       overload flag is taken as a start of frame
uart_glitch_start      8N1 at 8 samples per bit, SP 2 and 4, SJW 2, glitch filter off:
                       one-sample glitches after a stop decision at word positions 0 to 2
                       (0 to 1 in the small build), sampled high (false starts) or merged
                       into the start bit, so the stop word holds false starts and the start
                       decision, or the stop, start and data bit 0 decisions, and a second
                       glitch before the start sample of the first that starts the frame
can_id_format          identifier comparators of both formats against standard and extended
                       frames with the same identifier bits
i2c_restart_address    a repeated START inside a matching 7-bit address gives no decision
i2c_address_format     7-bit and 10-bit address comparators against both kinds of transfer
can_and, lin_and,      data byte (SPI word) 0 == X AND 1 == Y on one slot
spi_and, i2c_and
wide_holdoff           event holdoff of 2^24 and time holdoff of 2^40-1 give one record each
                       over 40 matching UART frames, then both qualifiers at the top of their
                       ranges (margins of 255, pulse limit 2^32-1) as leaves with a timer of
                       SPC samples that restarts state 0
=====================  ========================================================================

A word with a false start and three real decisions cannot occur at 8 samples
per bit with sample points of 2 or 4 and at most 3% mismatch. A glitch
candidate that reads high is decided at least 6 samples after the stop
decision, so the real start edge, its start decision and data bit 0 follow
the stop decision by at least 16 samples. ``uart_glitch_start`` therefore
puts false starts and the three-decision word into separate patterns.

The protocol tests count the records that the frames sent must give and
compare the count with both the model and the design. Their CAN and LIN
slots sample in the middle of the bit with an SJW of about a third of it, so
every frame is decoded at up to 3% mismatch. The first frame after a commit
waits for 13 bit times on CAN and 64 samples on LIN, a CAN frame after an
error frame starts in the third intermission bit, and the count is taken once the last
frame has passed. The random runs also
decode up to 300 frames of the focus slot at periods under 200 samples from
the sampled lines, with a decoder of their own, and compare them with the
frames the generator meant to send. A run fails when that check sees no
frame or no record comes from the slot under test, and it prints its frame
count per protocol on a ``METRIC`` line. Each slot gets only as many frames
per configuration as fit in 10,000 clocks, so most frames come from short
periods.

Corner probes
~~~~~~~~~~~~~

These tests aim at corners that fall between the tests above. They run in
both builds, check every record against the model like the others, and fail
when the corner they aim at was never reached.

=================  =====================================================================
Test               What it does
=================  =====================================================================
commit_burst       bursts of two to five ARM writes, some around a comparator or holdoff
                   write, while words of the epoch before the burst are still in the
                   pipeline, with and without bubble bursts. Half the bursts start so that
                   the first ARM completes in the clock before a record, in its clock or in
                   the clock after it
snapshot_race      LAST_TS_LO, LAST_TS_HI, LAST_INFO, REARM_TS_LO and REARM_TS_HI read back
                   to back while two slots trigger with the shortest holdoff. Every
                   snapshot must be one whole record or re-arm, driven from two clocks
                   before the LO read to one clock after it
snapshot_stage     the same reads, where every snapshot must also be exactly the record or
                   re-arm that the specification gives for the clock of the LO read (the
                   live words change from clock ``u + 11``, the clock of ``trigger_o``)
overrun_edge       SPI slots on shared clock channels, deciding on opposite edges, and a
                   pulse qualifier put 3 to 6 events of one condition into one word, which
                   advance a ring of states. ERROR.OVERRUN is read and cleared after every
                   such word, and a trigger at the end of the frame reports the state
                   reached (see below)
bist_traffic       a SLOT or TREE session started while the engine is armed under traffic,
                   with a record due two to eight clocks after the START write, then ARM
                   again with the frames still on the lines, so the first word after the
                   session follows the last word accepted before it
bist_start_record  the same with the record due in the clock right after the START write
reset_record       reset asserted in the clock of a record, or one or two clocks before it
                   is due, then TRIG_COUNT, LAST_*, REARM_* and STATUS must read 0 and a new
                   run is checked
flush_rearm        a trigger on every SPI word with a time holdoff of 30 words, and an ARM
                   or a DISARM (9 to 11 clocks) or a START of one word (8 to 11 clocks)
                   written after the clock ``u`` that accepts the word after a re-arm word,
                   each trial from reset. The re-arm is due in clock ``u + 11``, so every
                   earlier write drops it and REARM_TS read after the write must hold the
                   re-arm before it, while a write in clock ``u + 11`` keeps it
=================  =====================================================================

``overrun_edge`` runs six kinds of configuration, 24 frames each:

- time holdoff of SPC samples, so every test word starts in state 0;
- a time holdoff that re-arms at position 0 of the next test word, where an
  event may fall on the re-arm sample;
- the same at position 1, with an event in holdoff at position 0;
- a timer bound to the state that four steps reach, whose timeout triggers,
  so the timestamp of its record shows where that state was last entered
  (the next word after a word over 4 branches);
- event holdoff of 1 and of 2 events of the advancing condition, which ends
  inside the test word.

For each frame the test also works out the branches, the overrun, the state
reached and the expected record timestamps from the rules of the
specification (Steps per word, Trigger and holdoff), and compares them with
the design as well as the model.

We ran each probe once per build on its seed from the lists, through
``make -f dv/dv.mk run-list`` with one job. Every record matched the model
except in ``bist_start_record``, which failed. ``snapshot_stage`` first took
the live words from the output stage (``u + 10``), as for ``STATUS``, and
failed in both builds because the design changes them one clock later. The
specification now gives that clock (``u + 11``). Against it the small build
passed, and the large build was not run on its own again.

The table below gives those runs. After them the top level was changed to drop a
record accepted in the clock of the START write with the other words in
flight (commit 905e10a), and ``bist_start_record`` in both builds and the
large ``snapshot_stage`` moved from the known list to ``tests.list``, so
they run in every ``make test`` and ``make ci``.

=================  ========================================  ========================================
Test               Large                                     Small
=================  ========================================  ========================================
commit_burst       pass, 521 bursts, 147 placed, 64 ending   pass, 534 bursts, 166 placed, 42 ending
                   before an older record was due            before an older record was due
snapshot_race      pass, 13,960 snapshots                    pass, 25,688 snapshots
snapshot_stage     not run with the ``u + 11`` rule          pass, 25,688 snapshots
overrun_edge       pass, 24/48/48/24 words of 3/4/5/6        pass, 24/60/56/4 words of 3/4/5/6
                   branches, 72 overruns, 20 timer records   branches, 60 overruns, 20 timer records
bist_traffic       pass, 4 sessions, each dropping a record  pass, 4 sessions, each dropping a record
bist_start_record  fail, the record due in the clock after   fail, the record due in the clock after
                   START leaves in all 4 sessions            START leaves in all 4 sessions
reset_record       pass, 9 resets                            pass, 9 resets
=================  ========================================  ========================================

Collision probes
~~~~~~~~~~~~~~~~

These tests aim at collisions that the specification settles and that the
tests above reach only for UART and SPI, or only by chance. Their code is
in ``dv/tests/lvt_tests_collide.sv``. Most of them watch slot 0 alone at
periods of at most 64 samples, with one comparator per watched field and an
empty mask, so that every field instance is an event. The watched fields are
``UART_DATA``, ``SPI_WORD``, the CAN start of frame, DLC, CRC and ACK slot,
the LIN sync, identifier, data and checksum bytes, and the I2C read/write
bit, acknowledges, data bytes and STOP. Every record is checked against the
model as in the other tests, and each test fails when its corner was not
reached.

==================  ====================================================================
Test                What it does
==================  ====================================================================
late_bubble_proto   CAN, LIN and I2C with a burst of one to three bubbles after one word
                    in three. It counts the records decided at the last four positions of
                    a word for each burst length and protocol
commit_armed_proto  commits of a changed tree while armed, mostly inside a CAN, LIN or
                    I2C frame, DISARM and ARM two clocks apart, and ARM, DISARM, ARM.
                    Eight fresh frames after the last commit must give records
holdoff_min_match   directed SPI words whose bits 1 and 2 each end a comparator, so two
                    events fall at samples p and r. With a time holdoff of SPC samples r
                    is one sample before, on or after the re-arm sample p + SPC. With an
                    event holdoff of one pulse qualifier event at q, r is placed around
                    max(q + 1, p + SPC). The record count and timestamps are also worked
                    out from the specification's rules (Trigger and holdoff)
disarm_record       DISARM, or ARM and DISARM in one write, completing one clock before,
                    in or one clock after the clock of a record, in each protocol. The
                    record leaves only when it is due no later than the write, and no
                    record follows the write before the next ARM
long_stall          stalls of 100 to 1,500 clocks (one in ten of 20,000) with frames of each
                    protocol on the lines, some carrying STATUS reads, an ARM, or a DISARM
                    and an ARM, and stretches of 10 to 40 words with a stall of 20 to 200
                    clocks after every word. Half the long stalls start with a record in
                    flight, ``sample_ready_o`` must stay high, and odd configurations
                    trigger on a timer timeout so that a window runs through the stalls
reset_frame         reset in the middle of a frame of each protocol, a shadow write whose
                    access phase completes in the first clock with ``pready_o`` high and
                    reads back, then a commit and frames that must give records
bist_frame          a SLOT or TREE session started in the middle of a CAN, LIN or I2C frame
                    while armed, signatures checked, then ARM with frames still running,
                    and 8,000 clocks of frames that must give records
idle_slot_levels    two UART slots under the AND of one comparator each that matches every
                    character. A commit turns OFF the slot whose level is set, and so does
                    a commit after a TREE session that the model shows ending with that
                    level set. The characters of the other slot must give no record
protocol_switch     commits 20 to 60 clocks apart switch slot 0 between CAN and SPI, with
                    the clock line toggling every 3 samples, data high and select low. The
                    design's assertions must hold, and no record is expected
proto_return        slot 0 at T = 16 in LIN sees a break that does not end, then a
                    commit to SPI or I2C while the data line toggles every 7 samples,
                    and a commit back to LIN, UART or CAN 1,200 to 1,600 samples after
                    the LIN commit, eight times for each pair. The design's assertions
                    must hold, and a pulse after each return must give the model's record
stale_window        commits that change a slot while its lines carry traffic: UART, LIN
                    and CAN swaps, T from 2^16 or more down to 8 and then 16, sample
                    point, SJW and UART format changes, a data line moved after a
                    break-length low, SPI and I2C entered and left on lines toggling
                    every 1 to 3 samples, CPOL, CPHA, select polarity and line moves
                    within SPI and I2C, OFF and back, and second commits 2 to 40
                    clocks behind the first. Every slot is active, and the test fails
                    when one of these changes was never made
==================  ====================================================================

We ran the first seven once per build on their seeds from
``dv/tests/tests.list`` through ``make -f dv/dv.mk run-list`` with a list of
those lines. All of them pass, with every record equal to the model's and a
timestamp error of 0.
``disarm_record``, ``long_stall`` and ``bist_frame`` are from the last
version of the file, and the other four from an earlier version, which
differed only in those three tests.

==================  ========================================  ========================================
Test                Large                                     Small
==================  ========================================  ========================================
late_bubble_proto   pass, late records with 1/2/3 bubbles:    pass, late records with 1/2/3 bubbles:
                    CAN 7/9/6, LIN 9/7/9, I2C 10/7/11         CAN 12/10/9, LIN 18/24/29, I2C 30/22/28
commit_armed_proto  pass, 14 tree commits, 22 DISARM then     pass, 14 tree commits, 25 DISARM then
                    ARM, 16 ARM, DISARM, ARM, 15 records      ARM, 17 ARM, DISARM, ARM, 17 records
                    dropped by flushes                        dropped by flushes
holdoff_min_match   pass, 10/10/10 matches before, on and     pass, 10/10/10 and 10/10/10
                    after the re-arm sample for each holdoff
                    kind
disarm_record       pass, 20/28/25 placed (20 with ARM in     pass, 59/62/50 placed (45 with ARM in
                    the same write)                           the same write)
long_stall          pass, 37 long stalls (21 with a record    pass, 192 long stalls (118 with a record
                    in flight), 313 short, 7 records held     in flight), 1,316 short, 9 records held
                    through a stall                           through a stall, one for 20,159 clocks
reset_frame         pass, 5 resets, 12 to 93 records after    pass, 5 resets, 12 to 87 records after
                    each                                      each
bist_frame          pass, 6 sessions, 160 to 1,131 records    pass, 6 sessions, 76 to 709 records
                    after each, signatures equal              after each, signatures equal
==================  ========================================  ========================================

We also ran ``bist_start_record`` on its own on this version (seeds 507 and
508 from the list). It passes in both builds, with 4 sessions each whose
START dropped the record due in the clock after it, so the failures in the
corner probe table above belong to an earlier version. Every probe of both
tables also passed in the ``make ci`` runs of this version.

``lin_fast_break``, ``idle_slot_levels`` and ``protocol_switch`` (seeds 701
to 706) pass in both builds in ``make ci``.

``dv/tests/tests_known.list`` holds the tests that fail, each with a line
that gives the reason, and the README lists them as known issues. It runs
with ``make -f dv/dv.mk run-list LIST=dv/tests/tests_known.list``.

Every run prints its record latency, timestamp error and re-arm lateness on
a ``METRIC`` line. ``dv/tests/tests_long.list`` (``make test-long``) has more
sequencer setups, frames at exactly 2^24 samples per bit, and the full
counter run to 2^24.

Self-test
---------

The model computes every signature from the session kind, seed and length
and, for a SLOT session, the active configuration. It runs its own copy of
the generators of the specification. In a SLOT session each slot's line
generator drives the model's bit recovery and decoders through a line-level
entry, and the field-event words that come out are packed and compressed as
the specification states. In a TREE session the field, qualifier and
configuration generators feed the model's comparators, conditions and
sequencer through a lane-level entry, each period starting as a commit of its
decoded test configuration, and the record MISR takes the sequencer result
and the fire, source, field, comparator event and comparator level folds of
every word. Odd periods decode their words through the mask pair of their set,
typed into the model from the specification's tables. Every word's record
input is XORed with the observation fold, which the model builds from the
branches that its sequencer took in the word, a first-branch table computed
from the word's fire maps for every state and entry position, the counter,
timer and holdoff values that its sequencer held at the first sample of the
word, every condition's fire, source and field at every position, the
running state of every comparator after the word, and the counts that each
counter and the event holdoff would have left at the end of the word from
every entry or trigger position. The model's comparators keep that state in
the terms of the specification (LIVE, DECIDED, RESULT, MISMATCH and the two
orders) beside their own decision. The model counts the words that would take more than four
branches (record bit 27), the comparator events, the field generator
instances with a reference, the words with a nonzero observation fold, the
steps, the valid first-branch entries, the words with a counter, timer or
holdoff value and the comparators left LIVE at the end of a word, and the
testbench prints them per session.

We place a lane by the decision that made it, so lane ``i`` holds the field
bit of the word's decision ``i``, and a UART false start takes no lane. A run with ``+BIST_COMPACT_LANES`` packs used lanes from lane 0 instead.
On a slot mismatch the testbench prints the signature of the other packing
to show which one the design follows. With ``+BISECT`` it also runs shorter
sessions of the same seed until it finds the first word whose field-event
vector differs, and the model prints the lines, bit timing, decisions, lanes
and markers of the last words before it.

On a record mismatch the testbench prints the signature for a field
generator that takes the occurrence from ``Q[5]`` only for instances with a
reference (``+BIST_REFERENCE_OCCURRENCE`` runs the model that way), and with
``+BISECT`` it
narrows the mismatch to the first differing word of the session in the same
way. ``+TREE_SEED=n +TREE_LENGTH=n`` makes ``bist_tree`` run that one TREE
session after its SLOT session.

With the comparator state and the entry counts in the observation fold, we
ran ``bist_tree`` once for each of seeds 1, 34 and 0xFFFF_FFFF at lengths 1,
512, 513, 4,096 and 65,536 in both builds (30 runs through
``make -f dv/dv.mk run-list`` with a list of such lines, each with
``+TREE_SEED`` and ``+TREE_LENGTH``), and every record signature equalled the
model's. These runs are not in ``tests.list``. We also ran the seed 1,
4,096-word session in both builds against working copies of the model that
left ``CMP``, ``LEFT`` or ``HLEFT`` out of the fold, and each of the six
signatures differed from the design's, so every part reaches the signature.

The model checks are:

==========================  ==================================================================
Check                       Expected values
==========================  ==================================================================
generator words             the first four words of generators 0, 4, 8 and 9 for seed 1, and
                            the start from ``C(i)`` when the seed cancels it, from
                            ``dv/model/test/lvt_bist_reference.py``
compressors                 MISR state and signature of fixed vector sequences at widths 96,
                            98 and 134, from the same script
sizes                       field-event vector width (134, 98), configuration words
                            (95, 48) and observation vector length (3,325, 983)
masked configuration        all-ones words stay as they are in an even period, and in
                            period 3 of the large build decode to the configuration of
                            mask set 1 worked out by hand from the specification's tables
field generator             4,000 words per build: lanes in their position ranges, markers on
                            the lane grid, each instance's weights in arrival order with
                            ``first`` and ``last`` where they belong, and errors and
                            instances with a reference present
field-event stream          signature of slot 0's field-event vectors over 512 words of seed
                            1 in each build, with the comparators of the seed's first test
                            configuration as references, from the same script
configuration decoder       all-ones and all-zeros words decode to the widest and the
                            narrowest test configuration, and crafted words give the sparse
                            masks, the range swap, the occurrence terms, the condition AND
                            terms and the ``H(n)`` terms that the same script computes
comparator state            one comparator driven lane by lane through a slot: an MSB-first
                            in-range match at its second bit with a high bound above the
                            width, bits past the decision, a new instance cut by a frame
                            start, and an LSB-first mask compare decided at its first bit,
                            each state byte worked out by hand from the specification
TREE session                triggers, re-arms and comparator events over 11 periods
                            (5,121 words), the same signature for the
                            same seed and length, and a different one for one word less or
                            another seed
SLOT session                UART, SPI, CAN and I2C slots give lanes or markers and a nonzero
                            signature, and a repeat gives the same signatures
==========================  ==================================================================

The TREE session carries test points in ``lvt_seq`` and deterministic test
configurations in ``lvt_bist``, specified in the Self-test section of the
specification. Each one serves a group of stuck-at faults that random words
leave undetected in ``lvt_tree`` and ``lvt_seq``:

=========================  ==============================================  =====================================
Test point                 Fault group it serves                           Unit check
=========================  ==============================================  =====================================
``STEP[0..3]``             loop lookups and the one-hot step chain, which  ``lvt_seq`` unit: fold holds outside
                           the record only saw through the final state     a session; top-level signatures
``TAB[s][r]``              first-branch table, counter hit compares and    top-level signatures
                           prefix counts of states that the word does not
                           visit
``CNT``, ``TIM``           25-bit and 40-bit counter and timer registers,  top-level signatures
                           their subtractors, floors and expiry compares
``HOLD_TIME``,             holdoff registers and their subtractors         top-level signatures
``HOLD_EVENTS``
``CMP[s][c]``              comparator weight and width terms, the ``A``    ``lvt_tree`` unit: state after every
                           and ``B`` configuration bits and the order      word, ``lvt_bist`` unit: place in
                           state, which the record only saw through        the fold, top-level signatures
                           comparator events and levels
``LEFT[k][e]``,            suffix counts and small left counts of every    top-level signatures
``HLEFT[p]``               entry and trigger position, which otherwise
                           reach a register only at the one position
                           that the loop picks
mask sets 0 to 3           chains of several branches and overrun,         ``lvt_bist`` unit: decoded
                           conditions firing at the same position          configuration of odd periods
mask sets 4 to 7           range comparators at their bounds               ``lvt_bist`` unit, as above
odd mask sets              upper bits and borrows of counters, timers      ``lvt_bist`` unit, as above
                           and holdoff (high bit ``H`` forced on)
=========================  ==============================================  =====================================

In the sampled run of ``make bist-coverage BIST_COV_ARGS="--sample 8192
--sample-seed 3"`` before ``LEFT`` and ``HLEFT`` were added, 234 of the 1,537
undetected ``lvt_seq`` faults were in the entry and trigger counts
(``count_entry_left``, ``count_suffix``, ``hold_trig_left``, ``hold_after``),
and these are the group the two parts serve. The 91 in the picks behind the
loop (``step_entry``, ``entry_small``) are not tapped and are still seen only
through the counter registers.

The ``lvt_bist`` unit test decodes every configuration word of odd periods
with the mask table copied from the specification, and XORs a random
observation fold into its reference record MISR input. It also drives a
random comparator state and folds it in from bit 2,777 of the vector in the
large build and bit 815 in the small one, which it derives from the
specification's vector length and the LEFT and HLEFT parts that follow. The
``lvt_tree`` unit test compares the state of every comparator after every
word with its own reference. A comparator set to ``CAN_ID`` or ``I2C_ADDR``
since its last restart is left out, because the format rules of those fields
are no part of that state. No unit test
computes the sequencer parts of the vector. Those are checked only through
the model's signatures at the top level.

The top-level tests run in both builds. Every session is started from
``BIST_CTRL`` and polled through ``BIST_STATUS`` until BUSY clears, and every
signature register is compared with the model. The sample driver keeps
offering its next word through the session and holds it until it is
accepted, so the timestamps of later records show whether the design took a
word during the session. ``sample_ready_o`` must be low from the clock after
the START write until the session ends and high from then on,
``trigger_o`` must stay low and ``record_o`` must keep its value.

==========  ===========================================================================
Test        What it checks
==========  ===========================================================================
bist_slot   three protocol sets committed before their sessions, covering UART, SPI,
            CAN, I2C, LIN and OFF with random rates, sample points, SJW, frame and
            word settings, and four SLOT sessions per set (1 word, up to 300, up to
            6,000 and up to 20,000 words) with seeds 1, ``C(0)``, all ones and random
            ones
bist_tree   one SLOT session, then TREE sessions of 65,536, 1, 512 and 513 words,
            one inside the first period and one inside the third, with the SLOT
            signatures read back unchanged after each of them. The full session
            runs seed 34, with 496 words over four branches in the large build
            and 17 in the small one by the model, and the test fails when the
            model counts none over its sessions
bist_apb    reset values of every self-test register, RW fields with strobes and
            reserved bits, writes to RO and W1 registers ignored, unmapped addresses
            in the block answering ``pslverr_o``, START refused for lengths 0, 65,537
            and 131,071, then a SLOT session started right after a UART traffic run
            with triggers, while noise still toggles the unused channels:
            STATUS reads SELF_TEST with no slot in RUN, IRQ_STATUS.SELF_TEST stays
            clear, ``irq_o`` stays low with an enabled interrupt pending, START, ARM,
            DISARM and ARM with DISARM are refused with ``pslverr_o`` and leave ERROR
            and ERROR_ADDR alone although the shadow set is illegal, shadow and
            self-test register writes are taken, then DONE with SELF_TEST set and
            ``irq_o`` high, STATUS 0 (DISARMED, no slot in RUN), TRIG_COUNT,
            LAST_* and REARM_* unchanged and LAST_* equal to the last record seen, and
            the rest of the stimulus played out disarmed, then a new ARM with records
            checked against the model
bist_ready  UART or SPI traffic with a word offered in every clock, then SLOT and TREE
            sessions of 1 to 400 words, each followed by an ARM with the frames still
            running and every record checked against the model
bist_reset  ``rst_ni`` asserted inside a SLOT session (``+SESSION=0``) or a TREE session
            (``+SESSION=1``) at three places per run, in an order drawn from the seed:
            in the first 24 clocks, in the middle of the word stream (SLOT) or of the
            configuration load before the second period (TREE), and during the
            signature shift. Before each such session the signature registers,
            BIST_CFG, BIST_LEN, BIST_SEED, BIST_STATUS, TRIG_COUNT, LAST_*, REARM_*,
            ERROR, ERROR_ADDR and IRQ_ENABLE hold other values, and a refused commit
            leaves an enabled interrupt pending. A BIST_STATUS read in the clock of
            the reset must still show BUSY. After the reset, a legal access posted
            during reset completes without ``pslverr_o`` in the first clock with
            ``pready_o`` high, the first word is accepted in the first clock with
            ``sample_ready_o`` high, every global, self-test and shadow register
            reads its reset value, and ``irq_o`` and ``trigger_o`` are low. Then a
            UART or SPI run after a new ARM with every record checked, and a
            512-word session of the same kind with its signatures checked
==========  ===========================================================================

Where the specification left a value open when the tests were written, they take these readings:

- The arm state and sequencer state in STATUS during a session are printed
  once and not compared.
- Words of a session set no ERROR bit. After each session ERROR is read,
  printed when it differs from the model, and cleared, but not compared.
- The signature registers of slots that the small build lacks answer
  ``pslverr_o``. The test takes data 0 with or without ``pslverr_o``.
- A session ends in the first clock in which BIST_STATUS reads BUSY 0, and
  ``sample_ready_o`` is high from that clock on. The testbench checks it at
  its BIST_STATUS polls: ``sample_ready_o`` must be low in every clock up to
  ``BIST_LEN + W`` clocks after the START write (the session's words and the
  signature shift) and in every read with BUSY, and high in the first read
  without BUSY and in every clock with ``irq_o`` high from two clocks after
  the START write on. It must rise once and then stay high. The polls are 6
  to over 100 clocks apart, so the rise is only placed between two of them.
- A reset during a session ends it, and every signature register reads 0
  afterwards, as the Reset section says of the whole register file.

``bist_reset`` places its resets by clock count from the START write, because
no port shows the phase of a session. The length of a session in clocks is
taken from ``irq_o`` at the end of an earlier session of the same kind and
length, with only SELF_TEST enabled, and the signature shift is taken to fill
the last ``W`` clocks before it. The reset falls between ``W/4`` and ``3W/4``
clocks before that end. For the TREE load, the clocks between periods (``G``)
are measured from sessions of ``L`` and ``512 + L`` words. The
specification does not order the load of ``N`` words and the pipeline drain
within that gap, so the reset falls between ``G - N + 2`` and ``2N - G - 2``
clocks into the gap before the second period, which lies inside the load
either way. We measured ``G`` as 108 clocks in the large build and 61 in the
small one (``N`` + 13).

Wall times of single runs, measured through ``make -f dv/dv.mk run-list``
with two jobs on the shared machine at a load average of about 20 after the
observation fold was added (Verilator 5.052, ``-O1``). The SLOT runs did not
change with the fold, so the load alone roughly tripled their earlier times
(9.3 s and 2.0 s for ``bist_slot``):

=================  ==============  ==============
Run                Large           Small
=================  ==============  ==============
bist_slot          39.6 s          6.7 s
bist_tree          94.5 s          20.8 s
bist_apb           79.5 s          16.0 s
bist_reset (SLOT)  45.1 s          22.2 s
bist_reset (TREE)  50.7 s          23.8 s
=================  ==============  ==============

``dv/model/test/run.sh`` builds and runs both model checks in 53 s on the
shared machine.

Self-test fault coverage
~~~~~~~~~~~~~~~~~~~~~~~~

``make bist-coverage`` measures the single stuck-at coverage of a TREE
session (seed 1, 65,536 words) on ``lvt_tree`` and ``lvt_seq`` of the large
build. Yosys maps the two units and the record MISR input former to simple
gates (``dv/bist_coverage/lvt_cov_tree_seq.sv``), and a Verilator run of the
RTL session gives the tree and sequencer inputs, which must equal the stream
that ``dv/bist_coverage/patterns.py`` builds from the specification word by
word. kyupy reads the netlist, and ``dv/bist_coverage/faultsim.py`` simulates
the faults:

- The good machine runs once, and the value of every net at every clock is
  stored. Its signature must equal the RTL session's.
- Faults run 64 to a group, ordered by the first flip-flop or output that
  they reach, and each faulty machine is kept as its difference from the
  good machine. Only gates that read a differing net or hold a fault site
  are evaluated.
- A fault is detected at the first clock in which the record MISR input
  (``record_term_o``) or its step differs from the good machine, and it is
  dropped there. Later cancellation in the MISR (about 2^-96) and aliasing
  in the 32-bit signature shift (about 2^-32) are ignored.
- 192 faults also run through the earlier word-parallel kernel, and the run
  fails when any verdict differs.
- The run prints the coverage of each unit and the total, and writes every
  undetected fault to ``build/bist_coverage/undetected.tsv``.

Every collapsed fault is simulated by default. ``BIST_COV_ARGS="--sample N"``
takes a uniform sample instead, and ``BIST_COV_JOBS`` sets the forked
workers. These runs were made on the shared machine.

===============================================  ===========  ====  ========  ========
Run                                              Faults       Jobs  Wall (s)  CPU (s)
===============================================  ===========  ====  ========  ========
every fault, an earlier version                  701,121      3     6,667     8,130
sample, this version, with the kernel check      8,192        2     187       66
every fault, this version                        782,949      3     1,039     2,915
===============================================  ===========  ====  ========  ========

The full run was made at a load average of 13 to 30, and the sample run of
this version beside a CI run and two layouts, and the full run of this
version beside two CI runs and a layout. Their rows give the fault
simulation alone. The netlist, the RTL stream and the kernel checks before
it were not timed.

A fault on a wire from a unit port to a wrapper gate has no named cell on
either end. Its unit comes from the wire name, and a fault that still maps
to neither unit fails the run.

The target is 90% of the collapsed faults of both units. Each round of test
points raised the figure as follows. The samples come from ``make
bist-coverage BIST_COV_ARGS="--sample 8192 --sample-seed 3"`` and the full
run from ``make bist-coverage``.

===================================================  =================  =====  ===============  =======  ========
Version                                              Faults simulated   Total  95% interval     lvt_seq  lvt_tree
===================================================  =================  =====  ===============  =======  ========
before the test points                               sample of 8,192    37.3%
first round of test points and mask sets             sample of 8,192    62.3%  61.2% to 63.3%   64.2%    59.9%
the same                                             all 701,121        61.9%
comparator state and entry counts added              sample of 8,192    63.9%  62.8% to 64.9%   65.0%    62.0%
slot controller mends (the RTL of both units now)    sample of 8,192    63.6%  62.6% to 64.6%   64.4%    62.2%
the same                                             all 782,949        63.6%                   64.7%    62.0%
===================================================  =================  =====  ===============  =======  ========

The full run of this version detected 498,302 of its 782,949 collapsed
faults (64.9% of the 1,689,049 uncollapsed ones), and the sample drawn from
them agrees with it.

The full run of an earlier version detected 433,994 of 701,121 faults, at
86 faults per CPU second. Its last step, the check that every fault belongs
to ``lvt_tree`` or ``lvt_seq``, failed on the wires from unit ports to
wrapper gates, so it printed figures per instance rather than per unit
(``u_seq`` 63.9%, ``u_tree`` with its comparators 59.4%, and 5,492 faults
on such wires counted in neither). The unit now comes from the wire name as
above, and the sample run of this version passed the check.

The largest undetected groups in the sample of an earlier version, as a share of
all faults, are:

=====================================================  =======
Group                                                  Share
=====================================================  =======
comparators                                            9.0%
first-branch table of the sequencer                    5.6%
counters, timers and holdoff                           4.4%
per-state copies of the first step                     3.7%
step chain of the sequencer                            2.6%
configuration inputs of the tree                       2.0%
conditions                                             1.9%
=====================================================  =======

About half of the comparators of a random period select an error, marker or
format field that no generated lane carries, so their state observes
nothing. The counters and timers still have no control points inside them,
and their high bits come only through the masked configuration. Those two
are the next parts to build. ``build/bist_coverage/undetected.tsv`` lists
every undetected fault of a run.

Unit testbenches
----------------

===========  ==============================================================================
Unit         What is checked
===========  ==============================================================================
front        levels, edges and output cycle of every line with random glitch lengths,
             crossbar settings and bubbles, qualifier events, mid-traffic resets
bitrec       every decision and marker to the sample against a per-sample reference:
             UART and SPI at random rates with ±3% mismatch, jitter, glitches, bubbles,
             three decisions in one word at the 15/0 boundary, periods of exactly 8 and
             2^24, SJW clamps, marker overflow, CAN frames with a stuff bit after the
             last identifier bit and a stuff error mid-frame, back-to-back CAN frames
             at ±3% after an error, CAN at 8 samples per bit across word boundaries,
             LIN breaks of exactly and just under 11 bit periods, a UART restart in
             mid-frame with its idle wait, restarts from the slot controller, UART
             glitches after a stop decision that give false starts or merge into the
             start bit, with three (two) decisions in the stop word and the start and
             data bit 0 samples worked out by hand, commits with old-epoch words in
             flight (tags checked only): CAN and SPI alternately with 1 to 4 words,
             and with 1 to 10 words, with and without bubbles among them, SPI back to
             LIN, UART or CAN after a LIN data line held low past a break, and a new
             period, asynchronous protocol or UART format in mid-frame
dec          field-event words of UART, SPI, CAN, LIN and I2C frames with errors,
             commits mid-frame, resets; the CAN frame-start flag on every start
             of frame, at random on decisions inside frames and on recessive
             decisions while idle, unflagged dominant decisions after the idle,
             and flagged starts after less than ten recessive decisions; I2C bit
             recovery against a per-sample reference (START and repeated START in
             one word, STOP after an acknowledged byte, repeated START after an
             SCL rise, SCL at the floor)
can          the CAN decoder against an independent frame builder and destuffing
             receiver: standard and extended, data and remote frames, DLC 0 to 15,
             stuff bit after the last identifier bit, stuff, CRC, form and ACK
             errors, back-to-back frames with the SOF in the second and third
             intermission bits, a frame after an error with nine and ten recessive
             bits before it, the frame-start flag set as bit recovery sets it (a
             dominant decision after ten recessive ones) and at random on recessive
             decisions, 1 to DECISION_LANES decisions per word
tree         comparator decisions and levels, condition fire maps and sources, multi-byte
             AND patterns in one slot and across slots, aborts around the deciding bit,
             the CAN identifier and I2C address formats
seq          every branch kind, windows, counters, timers, time and event holdoff,
             SEQ_STEPS and SEQ_STEPS + 1 branches in one word, counter limits 1 to 3 in
             one word, holdoff expiry on and around a match, slot controllers (wake,
             sleep, unchanged commit, DISARM, an idle slot's restart at the first
             word of an epoch, a session end and the commit after it, RUN through
             a stall after the RESYNC word), a counter run to 2^24 with ``LONG=1``
regs         reset values, access types, PSTRB, back-to-back transfers, unmapped
             addresses in both builds, refused commits and ERROR_ADDR, snapshot reads,
             reset in mid-traffic and an access in the first cycle after reset, W1C
             collisions, STATUS fields, and the register header's table checked
             through APB in both builds (reset values, writable bits per strobe,
             reserved bits, W1C, CTRL, PSLVERR on every unmapped address and missing
             instance, field ids)
===========  ==============================================================================

Formal properties
-----------------

``make formal`` runs SymbiYosys on one harness per unit in ``dv/formal``. A
harness holds the unit, a property module that sees only the unit's ports,
and the input rules of the specification as assumptions. The property
modules are written from the specification. Each holds its properties twice,
as immediate assertions for Yosys (``FORMAL`` defined) and as concurrent SVA,
and ``dv/formal/lvt_sva_bind.sv`` binds the SVA form into every top-level
simulation of both builds. A proof passes only when sby reports PASS. A
time-out (600 s of wall time per proof), an error or an undecided result
fails the target. The target prints the engine, the depth, the result, the
wall time and the CPU time of every proof.

===  =========  ======  ===============  ==================  ======  ==================================================
No.  Unit       Param.  Engine           Depth               Result  Property
===  =========  ======  ===============  ==================  ======  ==================================================
1    lvt_seq    A       abc pdr          unbounded           pass    one state at a time, as the ports show it: state
                                                                     in range, no state beside a pseudo-state
2    lvt_seq    A       abc pdr          unbounded           pass    no trigger unless armed before the word or
                                                                     re-armed at or before the trigger position, none
                                                                     after a commit or DISARM, and the arm state
                                                                     changed only by a commit, DISARM, trigger or
                                                                     re-arm
3    lvt_cmp    B       smtbmc yices     depth 8             pass    a completed instance of the selected field gives
                                                                     exactly one event when it matches and none when it
                                                                     does not, at most one per instance, each on a lane
                                                                     of the instance and with its level
4    lvt_stamp  C       abc pdr          unbounded           pass    one record per accepted trigger, one clock later,
                                                                     with the timestamp counted from the tags, and the
                                                                     trigger count, last record and re-arm timestamp
4    lvt_seq    A       abc pdr          unbounded           pass    the result of a word leaves the sequencer two
                                                                     clocks after its fire maps (cycles 9 and 11 of the
                                                                     pipeline table)
5    lvt_regs   D       smtbmc bitwuzla  k-induction, k = 3  pass    the active set changes only in the clock after a
                                                                     software commit (MODE included, so a self-test
                                                                     session's commit keeps it), and every commit
                                                                     steps the epoch
5    lvt_regs   D       smtbmc bitwuzla  depth 7             pass    the commit copies the shadows (MODE, HOLDOFF_CTRL
                                                                     to HOLDOFF_EVENTS, BRANCH of state 0 branch 0,
                                                                     COUNTER_CTRL and COUNTER_LIMIT 0)
6    lvt_regs   D       smtbmc bitwuzla  k-induction, k = 3  pass    PREADY low in reset and high after it, no commit,
                                                                     DISARM or session start in reset, PRDATA 0 outside
                                                                     a read, PSLVERR only in an access, on every
                                                                     unmapped address and on no mapped one apart from a
                                                                     refused CTRL or BIST_CTRL write, commit and DISARM
                                                                     only from their writes
6    lvt_regs   D       smtbmc bitwuzla  depth 7             pass    reserved bits read 0, ID reads its value, and the
                                                                     shadows read back what was written
7    lvt_seq    A       abc pdr          unbounded           pass    after a trigger with time holdoff, the re-arm
                                                                     comes in the word of the expiry sample, at its
                                                                     position, and never earlier
===  =========  ======  ===============  ==================  ======  ==================================================

Parameters: A is SPC 4, one slot, 2 states, 1 counter, 1 timer and 2
conditions. B is SPC 4 and 2 lanes. C is SPC 8. D is 4 channels, SPC 8, one
slot, 2 states, 1 counter, 1 timer and 2 conditions. A depth marks a bounded
proof and counts clocks from reset. k-induction and abc pdr are unbounded.

The harnesses assume the following, and nothing beyond it is proven:

- ``lvt_seq``: reset in the first clock, no self-test session, a legal
  configuration that changes only in the clock after a commit, the epoch
  stepping by one at each commit, and words in order with the current or the
  previous epoch (two commits in flight are not covered). Timer and holdoff
  lengths are cut to SPC to 3 SPC, counter limits and holdoff events to 1 to
  3. Fire maps, sources and tags are free. The re-arm after event holdoff is
  not covered.
- ``lvt_cmp``: one configuration per run on a plain field (not ``CAN_ID`` or
  ``I2C_ADDR``, no error or marker id), the slot idle until its first restart,
  and words whose lanes form whole instances of up to 4 bits in position order,
  with markers free.
- ``lvt_stamp``: results on valid words at positions inside the word.
- ``lvt_regs``: the APB master keeps the protocol, a session commits or ends
  only while busy and out of reset, and the status and signature inputs are
  free. The reset may be asserted in any clock.

Property 1 is only as strong as the ports make it. The sequencer holds its
state one-hot, but ``state_o`` is the encoded index, so two active states can
give a legal value. A one-hot state output would let the proof see it.

In simulation the bound modules also check, at the ports of ``lvt_top``, that
every record leaves 11 clocks after the word that follows its deciding word is
accepted, with a timestamp inside that deciding word. The comparator checks
stop from a configuration change, or a word outside the instance rules above,
until the slot restarts, and follow instances of up to 32 bits. The re-arm
check stops during a self-test session, whose generator drives the upper
holdoff bits.

Coverage
--------

``make coverage`` runs the unit suites and the top-level list of both builds
once, with Verilator's line coverage (``--coverage-line``) and the covergroups
(``--coverage-user``) built in, and ``make ci`` does the same in its only test
pass. The twenty random runs of 2,500 frames are the exception. They run on a
second build of each top-level testbench without coverage
(``build/tb-<build>-plain``) and write no coverage file, because coverage
doubles their run time and they take most of the top-level CPU. Each protocol
and build has a 250-frame random run that measures instead. In the 2-core run
of an earlier version (see Measured runs), 7 bins had been hit by the long
random runs and by none of the 45 other runs finished by then: six error
fields of CAN and LIN and the three-decision word of the large build. The
2,500-frame runs hit each of them between 1 and 891 times, so the short runs
are expected to carry them, and the coverage report of ``make ci`` shows
whether they do. Each run writes a coverage file of its own to ``build/coverage`` and adds
its name to ``build/coverage/expected.list``. ``dv/coverage/report.py`` merges
the files with ``verilator_coverage --write`` and reports the files of
``rtl/``. The testbench, the model and the simulator library are not
instrumented (``dv/coverage/coverage.vlt``).

The counts of a point are summed over instances, builds and runs, per file,
line, column and kind, so a parameter branch that only one build takes is
covered by that build. Code that no build elaborates has no point and is not
counted.

- A line is a source line of a statement block that Verilator counts. It is
  covered when one of the blocks that hold it ran.
- A branch is an arm of an ``if``, with the implied ``else`` of an ``if``
  without one, an item of a ``case``, or an arm of a ``?:``.

We do not use the branch lines of ``verilator_coverage --write-info``, because
they appear only where a line carries more than one point, and once per
instance.

The report prints the lines and branches of every file and the total, the
exclusions with the points each one removed, and every covergroup bin with its
hits, and it lists the missed lines and branches in
``build/coverage/uncovered.txt``. It fails below 90% of lines or 90% of
branches in total, on a covergroup bin with no hit, on a run that left no
coverage file, on a suite without any file, on a line of a coverage file that
it cannot parse, and on an exclusion that matches no source line.

The ``make ci`` of this version, over 215 unit and top-level runs, gave
99.6% of lines and 99.2% of branches, with 142 of 142 covergroup bins hit.

Exclusions are kept in ``dv/coverage/exclusions.txt``. Each names the file,
the source lines by a regular expression or a range between two expressions,
optionally the kind of point, and the reason, so an exclusion follows its
code when lines move.

The cover points are covergroups in ``dv/tb/lvt_tb_cover.svh``, sampled on the
testbench side. The configuration groups take every ARM write from the shadow
image it commits, and count only what the commit uses: slots that are not
OFF, enabled comparators, enabled branches of the build's states, the
counters and timers that those branches name, and the qualifiers of enabled
conditions.

==============  =================================================  ==========================================
Covergroup      Sampled from                                       Bins
==============  =================================================  ==========================================
cg_slot         committed slot settings                            each protocol, UART 5 to 9 data bits, the 5
                                                                   parities, 1 and 2 stop bits, SPI modes 0 to
                                                                   3, both bit orders, both CS polarities, SPI
                                                                   words of 4, 5 to 31 and 32 bits, classic and
                                                                   enhanced LIN checksums, periods of 8, 9 to
                                                                   255 and 256 to 65,536 samples, with and
                                                                   without a fraction
cg_comparator   committed comparators                              the 4 kinds, standard and extended CAN and
                                                                   7-bit and 10-bit I2C formats, one or any
                                                                   occurrence, field widths of 1, 2 to 8, 9 to
                                                                   31 and 32 bits
cg_branch       committed branches                                 condition, counter and timeout kinds, no
                                                                   window, within and after, and the advance,
                                                                   trigger and restart actions
cg_limits       committed counters, timers, holdoff and mode       counter limits 1, 2, 3, 4 to 2^24-1 and
                                                                   2^24, timers of SPC, between and 2^40-1,
                                                                   event holdoff of 1, between and 2^24, time
                                                                   holdoff of SPC, between and 2^40-1, single
                                                                   shot off and on
cg_front        committed qualifiers, glitch filters and lines     setup/hold and pulse width, the 4 pulse
                                                                   modes, a margin of 255 and below, a pulse
                                                                   limit of 2^32-1 and below, glitch length 0,
                                                                   1 to SPC-1 and SPC, plain and inverted lines
cg_field        field log of the model, every decoded instance     data fields of each protocol, UART parity,
                                                                   framing and break errors, SPI CS abort, I2C
                                                                   START, repeated START and STOP, LIN break and
                                                                   its 4 errors, CAN stuff, CRC, form and ACK
                                                                   errors, bit-rate errors, 11 and 29-bit CAN
                                                                   identifiers, 7 and 10-bit I2C addresses, ACK
                                                                   and NACK
cg_decisions    decisions of the model per slot and word           1, 2 and 3 decisions in one word, decisions
                                                                   at the first and the last sample of a word
cg_arm          CTRL writes, against the model's arm state         ARM from DISARMED, ARMED, HOLDOFF and DONE,
                                                                   DISARM from ARMED, HOLDOFF and DONE, ARM
                                                                   within 4 clocks of a DISARM
cg_port         sample and trigger ports                           bubbles of 1, 2 and 3 clocks after a valid
                                                                   word, reset with a word accepted in the
                                                                   clock before, records at the first and the
                                                                   last sample of a word, slot, qualifier and
                                                                   timer sources
==============  =================================================  ==========================================

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults drawn across the units, half
in control logic, each with the test that should catch it. ``make mutants``
applies each to a copy and runs its test. The first draw gave 30 rows, and
later draws added rows for new unit files and replacements for rows whose
line had gone, so the table has 61 rows. ``dv/mutants/results.md`` describes
the draws.

One ``make ci`` of this version judged every row:

=============================  ====
Result                         Rows
=============================  ====
killed                         41
survived                       0
proved equivalent by eqy       3
waived                         2
line gone                      15
=============================  ====

The waived rows are m39 and m58. Both read as equivalent, but neither could
be proved, and ``dv/mutants/waived.tsv`` gives the reasons. A row whose line
is gone stays in the table, and a replacement is drawn from its file.

CI time
-------

``make ci`` ends with its wall time, the CPU seconds of all its jobs and the
1-minute load average. Each job leaves its wall, user and system seconds in
``build/logs/*.time``, each top-level testbench build in
``build/tb-*/build.time``, each top-level run in
``build/tb-runs/*.result.time`` and each mutant row and baseline in
``build/mutants/*.time``. The jobs start longest first: the two top-level
testbench builds and their 2,500-frame random runs, then the unit suites,
the model, the cross-check, lint, elab and the proofs, and each unit's mutant
rows once that unit's suite has passed.

The CPU figures leave out z3. Verilator runs the solver as a separate process
that every ``randomize()`` call queries, and the shell's timer never counts
that process. On ``spi_random`` (large build without coverage, seed 2, 250
frames) z3 took 5.5 s against 36.3 s of the testbench itself. With the
coverage build of ``make ci`` that adds about 8% to the CPU time of a random
run. A top-level run
also waits for z3 at every call, so on a loaded machine its wall time can be
many times its CPU time.

CPU time on this machine grows with its load, because its 8 cores share
caches and memory bandwidth. The run above, built as in ``make ci``, took 64.8 s
and 81.2 s of CPU at a load average of about 12 and 108.6 s at about 21, so
only figures taken side by side are compared.

Where the time goes
~~~~~~~~~~~~~~~~~~~

An earlier ``make ci``, before the mutant build change below, took 4,098 s of
wall time with 8 jobs and 14,397 s of CPU, at a load average of 12 to 20. Its ``.time``
files split the CPU as follows (user and system seconds, user only for the
top-level runs).

=======================================================  ========
Job                                                      CPU (s)
=======================================================  ========
Top-level runs, 96 in both builds                        8,803
Top-level testbench builds, large and small              710, 315
``bitrec`` unit                                          1,081
``seq`` unit                                             417
``tree`` unit                                            203
``dec``, ``regs``, ``front``, ``bist``, ``can`` units    172, 171, 128, 114, 80
``model``, ``formal``, ``lint``, ``elab``                119, 168, 62, 78
Mutant rows and baselines (59 jobs, 30 rows not judged)  2,251
=======================================================  ========

- The twenty 2,500-frame random runs (five protocols, two builds, two seeds)
  take 6,229 s, 71% of the top-level CPU. ``spi_random`` large seed 2 is the
  longest single run (570 s of CPU, 1,202 s of wall time).
- Every top-level build verilates in about 66 s and spends the rest in the
  C++ compiler. The large build makes about 119 MB of C++.
- About half of the ``bitrec`` suite is the C++ compile of its testbench's
  ``initial`` block. Verilator inlines every automatic task of
  ``tb_bitrec`` into one coroutine of 89,000 lines, and that file alone takes
  250 s of CPU at -O1 and 240 s at -O0 in each of the two builds. The
  ``seq``, ``tree``, ``regs`` and ``front`` testbenches have coroutines of
  10,000 to 21,000 lines in the same way. Verilator refuses to keep these
  tasks apart (``-fno-inline-funcs`` stops with IMPURE, because the tasks use
  module variables), so only a change to the testbenches can cut this. The
  testbenches have since been changed (see Unit testbench classes).
- A mutant row built its unit testbench from scratch, because ``-j 1`` put
  all generated code into one C++ file, so a one-line fault changed that file
  and missed the compiler cache.

Coverage and assertion cost
~~~~~~~~~~~~~~~~~~~~~~~~~~~

We built the large top-level testbench four ways with the flags of
``dv/dv.mk`` (C++ at -O1, ``-j 1``) and ran ``spi_random`` seed 2 with
``+FRAMES=250`` on each, one core each, at a load average of 11 to 14. The
runs were made by hand, not by a make target.

=====================================  ==================  ======================
Build                                  Build CPU (s)       Run CPU (s)
=====================================  ==================  ======================
No coverage, no property binds         590                 30.7, 35.2, 36.4
Property binds only                    606                 28.8, 30.1
Line, branch and user coverage only    655                 71.6
Coverage and binds, as in ``make ci``  667                 64.8, 81.2
=====================================  ==================  ======================

Line and branch coverage roughly doubles the run time, and the property binds
cost nothing measurable. Most of the simulation time is the RTL's own
evaluation (the ``_act_comb``, ``_nba_comb`` and ``_nba_sequent`` functions,
80% of the ``perf`` samples of the coverage build), where coverage adds a
counter to every block. Coverage was first kept on in every run of ``make
ci``. The long random runs now use a build without it (see Coverage).

We also built the ``make ci`` testbench with the C++ at -O2. The build took
1,344 s of CPU against 667 s at -O1, and the run took 118.6 s against 108.6 s
for the -O1 build run straight after it, at a load average of 20 to 25. The
C++ stays at -O1.

Mutant builds
~~~~~~~~~~~~~

``dv/mutants/unit.sh`` now passes ``--output-groups 0``, so every generated
C++ file is compiled on its own. A row then compiles only the files that its
fault changes and takes the rest from the compiler cache that its baseline
filled a moment before. The figures are the CPU seconds (user and system) of
the Verilator build alone, taken by hand on copies of the tree.

================  ===================  ================  ===================
Testbench         Grouped, as before   Each file apart   Row after baseline
================  ===================  ================  ===================
``tree`` large    74                   102               28 (m07)
``seq`` large     not measured         137               16 (m09), 25 (m48)
================  ===================  ================  ===================

A baseline costs about a third more, and each row saves most of its build.
``make mutants MUTANT="m07 m08 m18" JOBS=2`` gave the same results as before
(m07 killed, m08 and m18 line gone). Its tree baseline took 131 s of CPU
against 107 s in the run above, and m07 took 32 s against 76 s.

Measured runs
~~~~~~~~~~~~~

The aim for ``make ci`` is half an hour, and ``.ci/run`` has a limit of 120
minutes.

==============================  ==========  =========  ========  ===========  ==================================
Run                             Jobs        Wall (s)   CPU (s)   Load         Result
==============================  ==========  =========  ========  ===========  ==================================
earlier version                 8           4,098      14,397    12 to 20     complete
earlier version, ``.ci/run``    8           3,458      15,278    9 to 27      complete, clean clone
earlier version, fresh clone    8                                14.7 to 30   stopped unfinished
earlier version, 2 cores        2                                14.7 to 30   stopped unfinished after 16 min
earlier version, 2 cores        2                                15 to 25     stopped unfinished after 94 min
earlier version, ``.ci/run``    8           3,000      10,366    14 to 22     complete, clean clone
version before, ``.ci/run``     8           917        4,940     12 at end    one new run failed (testbench)
version before, ``.ci/run``     6 (cores)   1,206      4,814     8 to 13      complete, clean clone
version before, 2 cores         2           3,219      4,981     2 to 13      complete, clean clone
this version, ``.ci/run``       6 (cores)   1,096      4,887     5.7 at end   complete, clean clone
this version, 2 cores           2           3,258      5,087     1.8 at end   complete, clean clone
==============================  ==========  =========  ========  ===========  ==================================

The two runs of this version were ``.ci/run`` on clean clones with an empty
HOME, side by side and with nothing else running. One was pinned to six cores
with ``taskset -c 0-5``, so ``make ci`` took 6 jobs, and the other to the two
remaining cores with ``taskset -c 6,7``. Both passed every job.

The version before passed in the same way, beside a layout and the full
fault simulation at low priority, after a first 8-job run had failed one new
top-level run (``flush_rearm`` small 816) on a testbench check that read a
BIST_STATUS reply before the clock's own port sample.

The 3,458 s run of an earlier version missed the half-hour aim by almost a
factor of two. On 2 free cores its CPU time alone needed at least 7,640 s
(127 minutes), and the
solver time of the random runs comes on top, so a 2-core run would pass the
120-minute limit. That figure is a projection, because no 2-core run of
that version finished. The 2-core run of this version finished in 3,258 s.

An earlier version had two runs of ``.ci/run`` on clean clones with an
empty HOME, with two layouts and other builds running beside them. The
first (3,120 s and 10,504 s of CPU) found the 250-frame ``lin_random`` run of seed 263 in the large build
failing its own record check, and that run moved to the known list. The
second, on the landed test lists, passed every job. Its top-level runs took
4,827 s of CPU (user seconds), against 8,803 s in the table above: the
twenty 2,500-frame random runs without coverage 2,331 s, the nine 250-frame
measured runs 200 s, and the other runs 2,296 s. The two extra testbench
builds took 767 s. The ``bitrec`` suite took 554 s and the mutant jobs
1,991 s. Its CPU alone
would take 86 minutes on 2 free cores, before the solver time, so the
2-core time is still not well inside the limit, and it was not measured.

The second 2-core run of an earlier version was ``.ci/run`` on a clean clone
(commit 03c6d04) with an empty HOME, pinned to two cores with
``taskset -c 0,1``, so ``make ci`` took 2 jobs. The other six cores ran two
layouts and other builds at the same time, so its CPU seconds are inflated by
the shared caches and memory. After 94 minutes it had built both top-level
testbenches and finished 19 of the twenty 2,500-frame random runs and 45 of
the other 90 top-level runs, and the first unit suite (``bitrec``) was
running. It was stopped to free the cores. The
finished top-level runs took 5,427 s of CPU, 4,936 s of it in the random
runs. It would have passed the 120-minute limit at that load.

The fresh-clone run was started with an empty compiler cache, and it was
stopped before its top-level runs and most mutant rows had finished. The
jobs that had finished compare with the 4,098 s run (the earlier column) as
follows.

==================================  ================  =============  ============
Job                                 CPU, earlier (s)  CPU (s)        Wall (s)
==================================  ================  =============  ============
Top-level build, large              710               659            2,858
Top-level build, small              315               309            1,754
``bitrec`` unit                     1,081             1,055          3,488
``seq`` unit                        417               367            2,435
``tree`` unit                       203               189            1,354
``dec`` unit                        172               163            1,008
``front`` unit                      128               124            1,010
``bist`` unit                       114               117            950
``regs`` unit                       171               112            567
``can`` unit                        80                28             108
``model``                           119               91             589
``xcheck``                          not run           61             413
``formal``                          168               171            1,044
``lint``, large and small           49, 12            47, 13         370, 96
``elab``, large and small           63, 15            59, 14         445, 101
==================================  ================  =============  ============

The suites are unchanged, so their CPU figures differ only through the load
and the compiler cache (the ``can`` and ``regs`` suites find the Verilator
runtime objects of earlier builds). The cross-check did not run in the
earlier ``make ci``, because sigrok-cli was missing there. Every suite in the
table passed.

The 2-core run (``taskset -c 6,7 make ci JOBS=2``) was started beside the
fresh-clone run. Its compiles got about 10% of each of the two cores at that load,
so it could not have ended in the time left. For its 16 minutes the 8-job
run shared the machine with it.

Unit testbench classes
~~~~~~~~~~~~~~~~~~~~~~

The ``bitrec``, ``seq``, ``tree`` and ``front`` testbenches keep their state,
stimulus, reference calls and checks in a class declared inside the
testbench module, and the ``initial`` block only creates it and calls its
``main`` task. Verilator compiles each class method as a C++ function of its
own, whereas it inlined every module task into the ``initial``
coroutine. The clock, the DUT and the monitors in ``always`` blocks stay
module items, and the class methods drive and read the module's signals
directly. The tasks, their order and every call of the random generator are
unchanged, so each run prints the same lines as before.

We ran each suite script before and after the change, one suite at a time
and both sides of a suite within about 30 minutes, with the compiler cache
off (``CCACHE_DISABLE=1``) and
``TIMEFORMAT='%R %U %S'; time nice -n 10 taskset -c 2-7 bash dv/unit/<unit>/run.sh``,
at a load average of 13 to 23. The CPU figure is user and system seconds of
the whole script (both builds and every run).

==========  ==================  ==========  =========  ===========  ==========
Suite       Coroutine (lines)   CPU before  CPU after  Wall before  Wall after
==========  ==================  ==========  =========  ===========  ==========
``bitrec``  91,207              703         270        428          150
``seq``     108,186             351         241        395          230
``tree``    21,580              134         116        143          100
``front``   10,572              100         98         104          81
==========  ==================  ==========  =========  ===========  ==========

The coroutine column is the ``initial`` block of the large build before the
change, summed over the parts that Verilator splits it into. After the
change no ``initial`` coroutine is longer than 20 lines.

- The largest generated C++ file of ``bitrec`` went from 7.4 MB (89,871
  lines, the coroutine) to 1.3 MB (18,665 lines, the RTL's own
  ``_act_sequent``), and all of its C++ from 14.0 MB to 6.2 MB. Verilator's
  build step took 308 s and 280 s before and 68 s and 66 s after, for the
  large and small builds.
- The ``front`` saving is small. Verilator's build step took 52 s and 48 s
  of wall time before and 32 s and 25 s after, for the large and small
  builds, but the whole suite saved only 2 s of CPU.
- The largest function left in ``tree`` is the reference model's ``step``
  (10,878 lines), which the change does not touch.
- The ``bitrec`` runs alone, one after the other on the binaries of each
  side, took 85 s (large) and 90 s (small) of CPU before and 80 s and 103 s
  after. We ran the small build's eleven tests again with the two sides
  alternating test by test, and they took 102 s before and 100 s after, so
  the run time has not changed.
- ``tb_regs`` was changed in the same way and halved its generated C++, but
  its suite took 112 s of CPU against 113 s before, so it keeps its module
  tasks.
- With the compiler cache off, every build also compiles the Verilator
  runtime, which ``make ci`` takes from the cache after its first build. That
  part is the same on both sides. We did not time the suites with the cache
  on.

In the earlier ``tb_front`` the length of a long bubble was a variable with
an initializer inside the ``initial`` block. Such a variable is static, so
the length was drawn once at time zero and every long bubble of a run has
the same length. The class keeps that draw in a module variable, because a
draw at every bubble would change the stimulus of every seed. A bubble
length drawn at every bubble would be the stronger test, and is left for a
separate change.

To check that the suites are as strong as before, we compared the logs and
planted one fault on copies of the tree.

- Every run log of the four suites is the same before and after, apart from
  Verilator's own report lines (22 ``bitrec`` runs, 6 ``seq`` runs, 22
  ``tree`` runs and 4 ``front`` runs, with the same case list and the same
  word, decision, marker and check counts).
- We planted a fault in the SPI lane packer of a copy (the spacing after an
  SPI decision set to ``DecisionFloor - 1`` instead of ``DecisionFloor``)
  and ran the short ``bitrec`` list on the large build with the old and the
  new testbench. Both failed ``spi_random`` seed 1 alone, with the same two
  ERROR lines (an unexpected lane 1 decision and a missing ``MARK_RATE_ERR``
  marker in the word at sample 47,648) ahead of the ``LanesSpaced``
  assertion, and both passed the other ten tests with identical logs.
- ``make mutants MUTANT="m23 m40" JOBS=2`` built the new testbench in its
  copies, passed the baseline and killed both rows (60 s of CPU for the three
  jobs). In earlier tries m03 was reported as line gone and m37 as proved
  equivalent, as in the mutant results.

Planned cases
-------------

These cases are part of the plan and have no test yet, because the parts they
need are not built.

- I2C at the top level: a STOP after an acknowledged byte and a repeated
  START must not create a data bit, so an in-range comparator on data bytes
  never fires on them (covered in the I2C bit recovery unit test only).
- A reset in the middle of a self-test session, and an APB access in the
  first cycle after it.
