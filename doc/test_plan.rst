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

``dv/model/test/run.sh`` checks the model against hand-worked cases (a UART
byte with a known record timestamp, SPI words, a two-state sequence, time
holdoff with a match on the re-arm sample, event holdoff of 1, refused
commits, the decision floor after a false start, status in holdoff and done)
and against generated frames.

``make xcheck`` writes random UART and SPI streams as VCD, decodes them with
sigrok-cli's ``uart`` and ``spi`` decoders, and compares every byte or word
with the model's field log. Values must match exactly. Positions may differ by
at most the frame's bit period plus 2 samples, because sigrok places its
annotations by its own timing.

Top level
---------

Every record is checked for its clock, timestamp, state, source and field.
A record is due 11 clocks after the accept clock of the word that follows the
deciding word. Records due after a commit or DISARM clock are dropped.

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
reset_traffic          reset in mid-traffic, ``pready_o`` and ``trigger_o`` low in reset,
                       ``sample_ready_o`` after it, an APB access in the first cycle after reset
holdoff_min            holdoff of SPC samples
seq_random             random sequences over every branch kind, windows, counters, timers,
                       time and event holdoff, single shot, and both qualifier kinds as leaves
holdoff_edge           a match on the holdoff expiry sample and one sample either side
event_holdoff          event holdoff of 1 on the triggering condition, and event holdoff
                       ending mid-word
holdoff_gap            holdoff of SPC samples with back-to-back frames at the minimum gap of
                       each protocol, no qualifying frame missed
wide_limits            counter limit 2^24 and window 2^40-1, no early hit and the in-window
                       branch taken
can_random             5,000 CAN 2.0A/B frames with stuff, CRC, form and ACK errors, overload
                       flags, SOF in the second or third intermission bit, ±3% mismatch and
                       jitter, the other slots on any protocol
lin_random             5,000 LIN frames with breaks of 13 to 20 bits and short ones, bad sync,
                       wrong parity, classic and enhanced checksums right or wrong, stop bits low
i2c_random             5,000 I2C transfers with 7-bit and 10-bit addresses, the 10-bit read
                       after a repeated START, ACK and NACK, cuts by STOP or repeated START
                       inside a byte, SCL periods from the 8-sample minimum up and faster
                       ones that break the decision floor
can_stuff_id           a stuff bit right after the last identifier bit, both formats
can_stuff_error        a stuff error mid-frame, and the next frame decoded
can_boundary_two       CAN at 8 samples per bit, bit edges at the 15/0 word boundary
can_boundary_three     CAN at 8 samples per bit with the NCO 3% slow and an SJW resync on each
                       recessive-to-dominant edge, three decisions in one word
can_back_to_back       back-to-back frames at +3% and -3% with the SOF in the second and third
                       intermission bits, no frame missed
can_id_format          identifier comparators of both formats against standard and extended
                       frames with the same identifier bits
i2c_restart_address    a repeated START inside a matching 7-bit address gives no decision
i2c_address_format     7-bit and 10-bit address comparators against both kinds of transfer
can_and, lin_and,      data byte (SPI word) 0 == X AND 1 == Y on one slot
spi_and, i2c_and
=====================  ========================================================================

The protocol tests count the records that the frames sent must give and
compare the count with both the model and the design. The random runs also
decode up to 300 frames of the focus slot at periods under 200 samples from
the sampled lines, with a decoder of their own, and compare them with the
frames the generator meant to send. A run fails when that check sees no
frame or no record comes from the slot under test, and it prints its frame
count per protocol on a ``METRIC`` line. Each slot gets only as many frames
per configuration as fit in 10,000 clocks, so most frames come from short
periods.

Every run prints its record latency, timestamp error and re-arm lateness on
a ``METRIC`` line. ``dv/tests/tests_long.list`` (``make test-long``) has more
sequencer setups, frames at exactly 2^24 samples per bit, and the full
counter run to 2^24.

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
             2^24, SJW clamps, marker overflow
dec          field-event words of UART, SPI, CAN, LIN and I2C frames with errors,
             commits mid-frame, resets
tree         comparator decisions and levels, condition fire maps and sources, multi-byte
             AND patterns in one slot and across slots, aborts around the deciding bit
seq          every branch kind, windows, counters, timers, time and event holdoff,
             SEQ_STEPS and SEQ_STEPS + 1 branches in one word, counter limits 1 to 3 in
             one word, holdoff expiry on and around a match
regs         reset values, access types, PSTRB, back-to-back transfers, unmapped
             addresses in both builds, refused commits and ERROR_ADDR, snapshot reads,
             reset in mid-traffic and an access in the first cycle after reset
===========  ==============================================================================

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults drawn once across the
units, half in control logic, each with the test that should catch it.
``make mutants`` applies each to a copy and runs its test.

Planned cases
-------------

These cases are part of the plan and have no test yet, because the parts they
need are not built.

- I2C: a STOP after an acknowledged byte and a repeated START must not create
  a data bit, so an in-range comparator on data bytes never fires on them.
- Self-test signatures against the model for several seeds and lengths, a
  session started after traffic has left state behind, and a session with
  input bubbles.
