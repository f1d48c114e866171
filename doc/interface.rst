Luneville-TRIG interface specification
======================================

Luneville-TRIG watches a stream of logic samples, decodes serial protocols in
up to four slots, compares decoded fields bit by bit, runs a sequential trigger
over the results and emits a timestamped trigger record. Everything in this
document is visible at the ports or the registers, and it is written so that a
reference model and a testbench can be built from it without reading the RTL.

Parameters and builds
---------------------

``lvt_top`` takes the parameters below. Each build has its own wrapper
(``lvt_top_large``, ``lvt_top_small``) and file list (``rtl/large.f``,
``rtl/small.f``).

=====================  =====  =====  =====================================
Parameter              Large  Small  Meaning
=====================  =====  =====  =====================================
``NUM_CHANNELS``       16     4      logic channels
``SPC``                16     8      samples per clock (per word)
``NUM_SLOTS``          4      2      decoder slots
``NUM_STATES``         8      4      sequencer states
``NUM_COUNTERS``       4      2      event counters
``NUM_TIMERS``         2      1      window timers
``NUM_CONDITIONS``     8      4      tree outputs
``DECISION_LANES``     3      2      bit decisions per slot per word
=====================  =====  =====  =====================================

Fixed in both builds: 4 comparators per slot, 2 qualifiers, 4 branches per
state, ``SEQ_STEPS`` = 4 taken branches per word, 2 markers per slot per word.

Ports
-----

=====================  =====  ================================  ==========================================
Port                   Dir    Width                             Description
=====================  =====  ================================  ==========================================
``clk_i``              in     1                                 64 MHz clock
``rst_ni``             in     1                                 asynchronous reset, active low
``sample_i``           in     ``[NUM_CHANNELS-1:0][SPC-1:0]``   one word, channel-major, bit 0 oldest
``sample_valid_i``     in     1                                 word on ``sample_i`` is valid
``sample_ready_o``     out    1                                 block accepts sample words
``psel_i``             in     1                                 APB4 select
``penable_i``          in     1                                 APB4 enable
``pwrite_i``           in     1                                 APB4 write
``paddr_i``            in     12                                APB4 byte address
``pwdata_i``           in     32                                APB4 write data
``pstrb_i``            in     4                                 APB4 write strobes
``pprot_i``            in     3                                 APB4 protection (accepted, ignored)
``prdata_o``           out    32                                APB4 read data
``pready_o``           out    1                                 APB4 ready
``pslverr_o``          out    1                                 APB4 error
``trigger_o``          out    1                                 one-clock trigger pulse
``record_o``           out    ``lvt_pkg::record_t`` (60 bits)   trigger record, valid with ``trigger_o``
``irq_o``              out    1                                 interrupt, level, active high
=====================  =====  ================================  ==========================================

``record_o`` holds ``{timestamp[47:0], state[2:0], source[2:0], field[5:0]}``
(``timestamp`` in the upper bits). It is 0 after reset and holds its value
between triggers.

Reset
-----

``rst_ni`` is asserted asynchronously and released through a two-flop
deassertion synchronizer (``lvt_rst_sync``). Reset clears every control flop,
the register file to its reset values, the timestamp to 0 and the arm state to
DISARMED. While the internal reset is asserted ``pready_o``,
``sample_ready_o``, ``trigger_o`` and ``irq_o`` are low.

``sample_ready_o`` is a registered output that rises in the first clock after
the internal reset ends. It is low during a self-test session, from the clock
after the ``BIST_CTRL.START`` write until the session ends (see Self-test), and
high again after it, while ``pready_o`` stays high. A word is accepted when
``sample_valid_i`` and ``sample_ready_o`` are both high in the same clock.
Words offered while ``sample_ready_o`` is low are ignored and do not count as
samples. Sample 0 is sample 0 of the first accepted word. The first APB access
in the cycle after ``pready_o`` rises completes normally.

Sample time
-----------

- An accepted word carries ``SPC`` samples. A word that is not accepted is a
  bubble: it carries no samples, does not advance sample time, and all
  sample-domain state (bit timing, timers, holdoff, pulse widths) holds
  through it.
- The 48-bit timestamp of sample ``k`` of an accepted word is ``SPC`` times the
  number of accepted words before it, plus ``k``. It wraps at 2^48.
- A position is the index of a sample within its word (0 to ``SPC``-1).
- Every time value in the configuration (bit period, sample point, windows,
  holdoff, pulse widths, margins) is in samples.

Latency
-------

The word that holds the deciding sample of a trigger is word ``W``, accepted in
clock ``t``. Let ``u`` be the clock in which the next word after ``W`` is
accepted. ``trigger_o`` and ``record_o`` are driven in clock ``u + 11``. With no
bubble after ``W`` (``u = t + 1``) this is ``t + 12``, for every protocol and
rate. A bubble of ``b`` clocks straight after ``W`` delays the record by ``b``
clocks. The extra wait is caused by the glitch filter, which needs the samples
of the next word to accept an edge near the end of ``W``.

Pipeline stages (cycles counted from ``t``, no bubbles):

=====  ==========================================================
Cycle  Register holding word W
=====  ==========================================================
1      input register, word tag (valid, epoch)
2      previous-word register (W waits for W+1)
3      filtered channels
4      slot lines: levels and edge bitmaps (crossbar, edge locator)
5      bitrec edge candidates
6      bitrec decisions and markers
7      field-event register, qualifier events
8      comparator events and levels
9      condition fire maps and sources
10     sequencer first-taken-branch table
11     sequencer result (taken branches, trigger, re-arm)
12     ``trigger_o``, ``record_o``
=====  ==========================================================

Channels and lines
------------------

Glitch filter
  Each channel has a filter length ``N`` (GLITCH register, 0 to ``SPC``). The
  filtered level ``f[n]`` of sample ``n`` is ``raw[n]`` when ``raw[n]`` to
  ``raw[n+N-1]`` are all equal, and ``f[n-1]`` otherwise. ``N`` of 0 or 1
  passes the channel through. The filter state is 0 after reset, so
  ``f[-1] = 0``.

Lines
  Each slot has three lines (clock, data, select). Each line takes one
  filtered channel and may invert it. UART, LIN and CAN use the data line only.
  I2C uses the clock line as SCL and the data line as SDA. SPI uses all three.

Edges
  Line sample ``n`` has an edge when its level differs from sample ``n-1``.
  Sample ``n-1`` of position 0 is the last sample of the previous accepted
  word. The line history is continuous across bubbles and commits.

A commit that changes a glitch length or a line selection makes the first
word of the new epoch undefined for the slots using those channels, because
the filter look-ahead and the edge at position 0 mix old and new settings.
Tests keep such lines idle across the commit.

Bit recovery
------------

Each slot turns its lines into bit decisions and line markers. A decision has a
value and the position of its deciding sample. A slot makes at most
``DECISION_LANES`` decisions and 2 markers per word. Two decisions in words of
the current epoch are never closer than 6 samples (the decision floor). When a
rule below would place a decision closer, asynchronous modes move it to the
sixth sample after the previous decision, and synchronous modes drop it and
report a bit-rate error.
A false start (below) is not a decision. It takes no decision lane and does
not count for the floor, and the floor history is cleared when a slot
restarts. Where markers and decisions share a sample, markers come first.
When a word would carry more than 2 markers, the earliest 2 are kept.

Asynchronous bit timing (UART, LIN, CAN)
  Times are fixed-point sample counts with 8 fraction bits. ``T`` is the bit
  period (8.0 to 2^24), ``SP`` the sample point measured from the bit start
  (1.0 up to but excluding ``T``), and ``SJW`` the resynchronization jump width
  in whole samples. The commit refuses ``T - SJW < 5.0``, so a period of 8
  takes an SJW of up to 3.

  - Hard sync. A qualifying edge at sample ``e`` starts bit 0 at ``B0 = e``.
  - Decision ``i`` is at sample ``d_i = floor(B_i + SP)``, raised to
    ``d_(i-1) + 6`` when lower. The decided value is the line level at
    ``d_i``.
  - Nominal start of the next bit: ``Bn = B_i + T``, with nominal decision
    ``dn = floor(Bn + SP)``.
  - Soft resync. The first resync edge at a sample ``e`` with
    ``d_i < e <= dn`` gives the phase error ``ph = e - Bn``. When
    ``|ph| <= SJW`` the next bit starts at ``B_(i+1) = e``. Otherwise it starts
    at ``Bn + SJW`` (``ph > 0``) or ``Bn - SJW`` (``ph < 0``). Without such an
    edge ``B_(i+1) = Bn``. Later edges in the same window are ignored.
  - Moving a decision to the floor does not change ``B``. Only the decision
    sample moves, and the bit timing stays on the edge that set ``B``.

UART
  The line idles high. Hunting looks for a falling edge (level 0 after level
  1). A falling edge at ``e`` is a candidate start: a hard sync with
  ``B0 = e`` whose start decision ``d0`` follows the decision rule above (the
  floor included). A candidate whose line level at ``d0`` is high is a false
  start. It emits nothing, takes no lane, and the next falling edge after
  ``e`` is the next candidate, even when it comes before ``d0``. The first
  candidate whose level at ``d0`` is low starts the frame, however many false
  starts come before it in the word. Bit recovery holds one candidate at a
  time, so after a false start the next candidates are the falling edges after
  ``e`` in the word that holds ``d0`` and in the word before it. An edge
  before those two words is skipped, which can only happen when ``SP`` is more
  than ``SPC`` samples. The frame has
  ``1 + data + parity + stop`` decisions, and the start decision carries the
  frame-start flag. Resync edges are edges of either
  polarity. After the last stop bit, hunting resumes with the first falling
  edge after its decision. When that stop bit was decided low (a break or
  framing error), hunting first waits for a sample with the line high.

  After a restart (reset or commit) hunting first waits for an idle line, so
  that a slot restarted in mid-frame does not decode the rest of that frame.
  ``F = 1 + data + parity + stop`` is the frame length in bits and
  ``I = ceil(F x T)`` the wait in whole samples. For a sample ``n``, ``a`` is
  the later of the first sample of the restart word and the last edge before
  ``n``. The wait ends at the first sample ``n`` at which the line was high at
  ``a`` and ``n - a >= I``. From that sample on the hunting rule above
  applies, so a falling edge at ``n`` itself can start a frame. Frames after
  the first need no idle gap.

LIN
  LIN runs the UART rules with 8 data bits, no parity and one stop bit,
  whatever ``SLOT_UART`` holds, and without the idle wait.

  Bitrec also measures every low period of the data line. When the line rises
  at sample ``r`` after a low period that began with a falling edge at ``f``,
  and ``r - f >= ceil(11 x T)``, a break-end marker (``MARK_BREAK_END``) is
  placed at ``r``. Only falling edges from the first sample of the restart
  word on count. Decisions during a break follow the UART rules unchanged: a
  start bit, data bits of 0, a low stop bit, then hunting once the line has
  risen.

CAN
  After a restart, CAN bit recovery starts a bit at the first sample of the
  restart word (``B0`` is that sample, with no frame-start flag) and then
  decides bit after bit without end, because bitrec knows no frame length. An
  idle bus therefore gives recessive decisions. There is no false start.
  Resync edges are falling (recessive-to-dominant) edges only, and rising
  edges never resync.

  - The idle threshold is ``H = ceil(9.5 x T)`` in whole samples, formed at
    commit.
  - A falling edge at ``e`` is a hard sync when the line was high at each of
    the ``H`` samples before it (``e - H`` to ``e - 1``), counting only samples
    from the first sample of the restart word on. The bit then starts at
    ``B_(i+1) = e`` with no SJW clamp. Bit recovery keeps this as a count of
    recessive samples since the last rising edge, saturated at ``H``.
  - Every other falling edge in a window (``d_i < e <= dn``) is a soft resync
    as above, so a bit has at most one.
  - The first decision after a hard sync carries the frame-start flag.

  With the bus at most 3% off the slot's period, a start of frame in the third
  intermission bit after a frame or an error frame follows at least ten
  recessive bus bits (at least 9.7 periods), and an overload flag in the
  first or second intermission bit starts at most 9.27 periods after the last
  rising edge, so the threshold takes the first and never the second.

Synchronous modes (SPI, I2C)
  - SPI. The select line is active when its level equals the CS polarity. CS
    assert and CS release markers are placed at the first sample of the new
    select level. The active clock edge is rising when CPOL equals CPHA and
    falling otherwise. An active clock edge at sample ``c`` while the select is
    active at ``c`` gives a decision at ``c`` with the data level at ``c``. An
    active edge at a release sample is not taken.
  - A dropped decision (floor) gives a bit-rate error marker at its sample.
    At one sample a CS marker comes before a bit-rate error marker.
  - I2C. START is SDA falling while SCL is high, STOP is SDA rising while SCL
    is high, and a START while a transfer is open is a repeated START. A
    transfer is open from a START to the next STOP, and a slot restart closes
    it. Each marker is placed at the SDA edge. An SDA edge counts as START or
    STOP only when SCL is high at its sample and at the sample before, so an
    SDA edge in the same sample as an SCL edge is a data change. SDA is
    captured at each SCL rising edge, and the decision is issued at the
    following SCL falling edge, with that falling edge's position. A START or
    STOP before the falling edge discards the captured bit, so a STOP or
    repeated START never creates a data bit. A falling edge with no captured
    bit gives nothing.

Decoders and field events
-------------------------

Each slot runs the decoder of its protocol and delivers a field-event word to
the tree every clock. The word holds up to ``DECISION_LANES`` lanes (one per
decision, in position order) and up to 2 markers.

A lane (``lvt_pkg::fe_lane_t``) holds a field bit and an error, each optional:

==============  ================================================================
Field           Meaning
==============  ================================================================
``valid``       the lane carries a field bit
``field``       field id
``occurrence``  index of this field instance within the frame, saturating at 15
``value``       bit value
``weight``      bit index in the field value (0 is the least significant bit)
``width_m1``    field width minus 1
``first``       first bit of the instance in arrival order
``last``        last bit of the instance in arrival order
``msb_first``   bits of this field arrive most significant first
``err_valid``   the lane carries an error event
``err_field``   error id
``pos``         position of the deciding sample
==============  ================================================================

A marker (``lvt_pkg::fe_marker_t``) holds ``valid``, ``frame_start``,
``abort``, an event id in ``field`` (or ``FIELD_NONE``) and ``pos``. A frame
start and an abort both end any field instance in progress. An error or an
event id on a marker or a lane is a one-bit field instance of value 1 with
occurrence 0.

UART fields
  - Frame start marker at the start bit.
  - ``UART_DATA``: 5 to 9 bits, least significant first, occurrence 0.
  - ``UART_PARITY``: the parity bit, when parity is on. ``UART_PARITY_ERR`` on
    the parity lane when it does not match (even, odd, mark = 1, space = 0).
  - A stop bit decided low gives ``UART_BREAK`` on its lane when all data bits
    and the parity bit were 0, and ``UART_FRAME_ERR`` otherwise. Only the first
    low stop bit of a frame reports.

SPI fields
  - Frame start marker at CS assert. The word count restarts at 0.
  - ``SPI_WORD``: ``word_bits`` bits (4 to 32), MSB or LSB first, occurrence =
    word index in the frame.
  - CS release with a partial word gives an abort marker with ``SPI_CS_ABORT``.
    CS release at a word boundary gives no marker.
  - After a CS release the decoder ignores decisions until the next CS assert
    that it receives.
  - A bit-rate error gives an abort marker with ``BITRATE_ERR``. The decoder
    then ignores decisions until the next CS assert, and a CS release before
    it gives no marker.
  - Decisions and bit-rate errors before the first CS assert after a resync
    are ignored.

I2C fields
  A transfer opens at a START and closes at a STOP. Decisions outside a
  transfer, and every decision and marker after a restart until the first
  START, are ignored.

  - START gives a frame start marker with ``I2C_START``. A START while a
    transfer is open gives a frame start marker with ``I2C_RESTART``. Both
    restart the byte, acknowledge and data counts. The choice follows the
    decoder's own transfer state, which a marker dropped by the limit of 2
    markers per word does not change.
  - STOP gives a marker with ``I2C_STOP``. It is also an abort when an
    ``I2C_ADDR`` or ``I2C_DATA`` instance has started and not ended. A 10-bit
    address ends at A0, or at an ``I2C_RW`` bit of 1.
  - Bits come in groups of nine, eight byte bits most significant first and
    then an acknowledge bit.
  - The first byte of a transfer is the address byte. Its first seven bits are
    ``I2C_ADDR`` bits and its eighth is ``I2C_RW`` (1 is read).
  - When the first five address bits are not ``11110`` the address has 7 bits.
    The seven lanes carry weights 6 to 0, width 7, ``first`` on the first and
    ``last`` on the seventh.
  - When they are ``11110`` the address has 10 bits. The five prefix lanes
    carry weights 6 to 2 and width 7 (``first`` on the first), and the next
    two lanes (A9, A8) carry weights 9 and 8 and width 10. With ``I2C_RW`` = 0
    the byte after the acknowledge is the second address byte, whose eight
    lanes (A7 to A0) carry weights 7 to 0 and width 10, ``last`` on A0. With
    ``I2C_RW`` = 1 (the 10-bit read after a repeated START) no second address
    byte follows, and the instance ends after A8 without a ``last`` lane.
  - Every following byte is ``I2C_DATA`` (8 bits, most significant first),
    with the occurrence counting data bytes from 0 since the last START or
    repeated START.
  - Every acknowledge bit is ``I2C_ACK`` (one bit, 0 for ACK, 1 for NACK),
    with the occurrence counting acknowledges from 0 since the last START or
    repeated START.
  - A bit-rate error gives an abort marker with ``BITRATE_ERR`` and closes the
    transfer, so the next START gives ``I2C_START``.

LIN fields
  A frame opens at a break-end marker, which gives a frame start marker with
  ``LIN_BREAK``. Decisions while no frame is open are ignored. A break-end
  marker while a frame is open starts a new frame.

  - The frame is a sequence of bytes in UART framing (start bit, 8 data bits
    least significant first, stop bit). The start and stop decisions carry no
    field bit.
  - Byte 0 is ``LIN_SYNC``. When it is not 0x55, ``LIN_SYNC_ERR`` is placed on
    the lane of its last data bit and the frame closes there.
  - Byte 1 is ``LIN_PID`` (8 bits, the identifier in bits 5 to 0 and the
    parity bits P0 and P1 in bits 6 and 7). When P0 is not ``ID0 ^ ID1 ^ ID2
    ^ ID4`` or P1 is not ``~(ID1 ^ ID3 ^ ID4 ^ ID5)``, ``LIN_PARITY_ERR`` is
    placed on the lane of its last data bit, and the frame continues.
  - The identifier sets the number of data bytes: 2 for identifiers 0 to 31,
    4 for 32 to 47 and 8 for 48 to 63. They are ``LIN_DATA`` with the
    occurrence 0 up.
  - The byte after the data is ``LIN_CHECKSUM``. It must equal the inverted
    8-bit sum with end-around carry of the data bytes (classic), or of the
    protected identifier and the data bytes (enhanced, ``SLOT_EXT[0]``, except
    identifiers 60 to 63, which always use classic). Otherwise
    ``LIN_CHECKSUM_ERR`` is placed on the lane of its last data bit. The frame
    closes after the checksum stop bit.
  - A stop bit decided low gives ``LIN_FRAME_ERR`` on its lane and closes the
    frame.

CAN fields
  The decoder works on the destuffed bits of classical CAN 2.0A and 2.0B.

  - Start of frame. While no frame is open, a dominant (0) decision that
    carries the frame-start flag of bit recovery is a start of frame. Every
    other decision while no frame is open gives nothing, and the flag is
    ignored while a frame is open. The start of frame gives a frame start
    marker and a ``CAN_SOF`` bit (value 0). After a frame end, an error or a
    restart the decoder waits for the next flagged dominant decision, so both
    need the idle threshold ``H`` of recessive time (see Bit recovery).
  - Destuffing. From the start of frame to the last CRC bit, after five
    consecutive decisions of equal value (stuff bits included) the next
    decision is a stuff bit. It carries no field bit and does not enter the
    CRC. A stuff bit equal to the bits before it gives ``CAN_STUFF_ERR`` on its
    lane and an abort marker at its position, and the frame ends. A stuff bit
    may follow the last CRC bit.
  - ``CAN_ID`` is one instance of width 29 in every frame, most significant
    first. The 11 base bits carry weights 28 to 18 (``first`` on the first).
    In an extended frame the 18 extension bits carry weights 17 to 0
    (``last`` on weight 0). In a standard frame the instance ends at the IDE
    bit and has no ``last`` lane. Comparators read it by format (see
    Comparators).
  - The bit after the base identifier is RTR in a standard frame and SRR in an
    extended one, which is known only at IDE. It is reported late:
    ``CAN_RTR`` on the lane of r0 (standard) and ``CAN_SRR`` on the lane of r1
    (extended), each with the value of that bit. ``CAN_IDE`` is reported on its
    own lane. In an extended frame ``CAN_RTR`` is on its own lane after the
    extension bits, and r1 and r0 follow.
  - ``CAN_DLC`` has 4 bits. ``CAN_DATA`` bytes follow (8 bits each, occurrence
    0 up), as many as the DLC with values above 8 counted as 8, and none in a
    remote frame (RTR 1).
  - ``CAN_CRC`` has 15 bits. The CRC-15 (polynomial 0x4599, initial value 0)
    runs over the destuffed bits from the start of frame to the last data bit.
    A mismatch gives ``CAN_CRC_ERR`` on the lane of the last CRC bit, and the
    frame ends there without an abort marker.
  - The CRC delimiter and the ACK delimiter must be recessive. A dominant one
    gives ``CAN_FORM_ERR`` on its lane and an abort marker, and the frame
    ends.
  - ``CAN_ACK`` is the ACK slot bit (0 when acknowledged). A recessive ACK slot
    gives ``CAN_ACK_ERR`` on its lane, and the frame ends without an abort
    marker.
  - ``CAN_EOF`` has 7 bits of value 1, most significant first. A dominant
    decision in its first six bits gives ``CAN_FORM_ERR`` on its lane and an
    abort marker instead of a field bit, and the frame ends. A dominant
    seventh bit is an overload condition, not an error, and is reported as the
    field bit. The frame has then ended without error.

  CAN follows frames at up to 3% rate mismatch, back to back with each start
  of frame in the third intermission bit, when the slot's sample point and
  SJW lie in the envelope below. With stuffing a frame can run ten bits
  between recessive-to-dominant edges, over which a bus 3% fast (bit period
  0.97 T) or 3% slow (1.03 T) drifts 0.3 T against the slot. A line edge is
  seen up to one sample after the bus edge, and a decision falls up to one
  sample before ``B + SP``.

  - ``SJW >= 0.3 T``, rounded up, so every edge takes up the whole drift. At
    ``T = 8`` this is SJW 3, the most the commit allows.
  - ``0.27 T + 1 <= SP <= 0.7 T - 1``, so the tenth bit after an edge is
    decided inside that bit for either sign of the mismatch. At ``T = 8`` the
    sample point runs from 3.16 to 4.6 samples, and at ``T = 64`` from 18.3
    to 43.8.

  The decision floor moves only the first decision after an edge, by at most
  one sample, and that decision stays inside its bit in this envelope. The
  idle threshold ``H`` does not depend on the sample point. Outside the
  envelope a frame with a ten-bit gap between falling edges can be misread.
  A 75% sample point with the bus 3% fast is such a case (at ``T = 8`` the
  tenth bit is sampled in the bit after it). The commit does not refuse
  these settings.

Comparators
-----------

Each slot has 4 comparators. A comparator selects a field id and either one
occurrence or any occurrence. It sees the instances of that field in its slot
one bit at a time. The field value is the instance's bits, zero-extended to 32
bits, so bits at or above the width are known from the first bit.

=================  =========================================  ==========================
Kind               Matches when                                A, B
=================  =========================================  ==========================
``CMP_MASK_EQ``    ``(value ^ A) & B == 0``                   value, mask
``CMP_MASK_NE``    ``(value ^ A) & B != 0``                   value, mask
``CMP_IN_RANGE``   ``A <= value <= B``                        low, high (inclusive)
``CMP_OUT_RANGE``  ``value < A`` or ``value > B``             low, high (inclusive)
=================  =========================================  ==========================

A comparator decides each instance once, at its deciding bit:

- Mask kinds: the first bit at which a masked bit is known to differ, or else
  the first bit at which every masked bit is known. A mask of 0 decides at the
  first bit.
- Range kinds, MSB-first field: the first bit at which every value consistent
  with the bits so far gives the same result. The consistent values are the
  known high bits followed by any value of the bits not yet arrived.
- Range kinds, LSB-first field: the last bit.

Two fields have a format that shows only after their first bits, and
``CMP_CTRL.format`` selects which one a comparator matches. It is ignored for
every other field.

- ``CAN_ID`` with format 0 (standard) takes the 11 base bits as the value
  (weights 28 to 18 read as 10 to 0). With format 1 (extended) the value has
  29 bits. A comparator decides no earlier than the ``CAN_IDE`` lane of the
  frame, so its deciding bit is the later of that lane and the deciding bit
  above. A frame whose IDE disagrees with the format yields no decision.
- ``I2C_ADDR`` with format 0 (7-bit) decides no earlier than the fifth
  address bit, and an address whose first five bits are ``11110`` yields no
  decision. With format 1 (10-bit) the value is A9 to A0, read from the lanes
  of width 10 only, and the five prefix lanes are not part of it. An address
  without lanes of width 10 yields no decision.

A comparator that has decided its value before the format is known waits, and
later bits of the instance do not change the result. Its event, if it matches,
is at the position of the ``CAN_IDE`` lane or of the fifth address bit. The
instance of either field starts at its first lane, so the level is cleared
there even when the format later disagrees.

At a deciding bit that matches, the comparator emits an event at that bit's
position and sets its level. A mismatch emits nothing. Bits after the deciding
bit are ignored. An instance ended by a frame start or an abort before its
deciding bit yields no decision. The level is cleared at the first bit of the
next instance that the comparator selects, and at any frame start or abort
marker on its slot. At one position, clears act before sets, and markers come
before lanes. The level is kept across words.

Qualifiers
----------

Two qualifiers work on the filtered channels (before line
inversion), each set up as setup/hold or pulse width. A qualifier reports at
most one event per word, the earliest, and later events in the same word are
lost.

Setup/hold
  Follows the operating margin of the BASTION WP4 deliverable on embedded
  instruments (Measuring Operating Margin, ``OM = ETP - LTP + 1`` in sampling
  points). For an active clock edge at sample ``c`` on the clock channel, LTP is
  the sample of the last change of any masked data channel at or before ``c``,
  and ETP is the sample before the first change after ``c``. A setup violation
  (``c - LTP < SETUP``) is reported at ``c``. A hold violation
  (``ETP - c < HOLD``) is reported at the data change that breaks it. Changes
  more than 255 samples away never violate. Changes and clock edges before
  the first word of the current epoch are not seen.

Pulse width
  The width of a high (or low) pulse on one channel is the trailing edge
  sample minus the leading edge sample. At the trailing edge it is compared with
  MIN and MAX: ``LESS`` is ``w < MIN``, ``GREATER`` is ``w > MAX``, ``INSIDE``
  is ``MIN <= w <= MAX``, ``OUTSIDE`` is the complement of ``INSIDE``. A pulse
  whose leading edge falls before the first word of the current epoch is not
  measured.

Conditions
----------

Each of the ``NUM_CONDITIONS`` conditions is a two-level tree. For each slot it
has a comparator mask and an AND or OR, which form a slot term. On top it has a
mask over slot terms and qualifiers and an AND or OR.

- A leaf fires at the position of its event. A comparator's level is as above.
  A qualifier's level is true only at its event position.
- A node fires at position ``p`` when one of its selected children fires at
  ``p`` and the node's combination of child levels, taken after every event at
  ``p`` of all slots, is true. An OR node therefore fires on every child event
  and an AND node on the event that completes it.
- A slot term with an empty comparator mask is not a child. A disabled
  condition, or one without children, never fires.
- For each firing position the condition reports a source: the lowest-index
  firing child (slot terms 0 up, then qualifiers), and for a slot term its
  lowest-index firing comparator's field id. A qualifier source is 4 or 5 with
  field ``QUAL0`` or ``QUAL1``.

Sequencer
---------

The sequencer has ``NUM_STATES`` states and the pseudo-states HOLDOFF, DONE and
DISARMED. Exactly one is current. It works in sample order over the accepted
samples.

Branches
  Each state has 4 branches, evaluated in order 0 to 3. A branch has a
  condition, an optional window and an action.

  - ``BR_COND k``: condition ``k`` fires at the sample.
  - ``BR_COUNTER k``: counter ``k``, bound to this state, reaches its limit at
    the sample. A counter bound to another state never satisfies the branch.
  - ``BR_TIMEOUT k``: the sample is the timeout sample of timer ``k``, bound to
    this state.
  - Window ``WIN_WITHIN t``: the sample is before the timeout sample of timer
    ``t``. ``WIN_AFTER t``: at or after it. A window on a timer bound to another
    state is never satisfied.
  - ``ACT_ADVANCE`` enters the target state, ``ACT_RESTART`` enters state 0,
    ``ACT_TRIGGER`` triggers.

Steps
  At each sample ``p`` the first enabled branch of the current state whose
  condition and window hold is taken, and at most one branch is taken per
  sample. A state entered by a branch taken at ``p`` is active from ``p + 1``.
  Entering a state (even the same one) clears the counters and starts the
  timers bound to it.

Counters and timers
  A counter bound to a state that is active from sample ``a`` counts the firings
  of its condition at samples ``>= a`` and reaches its limit (1 to 2^24) at the
  firing that makes the count equal to the limit. A timer of length ``L``
  (``SPC`` to 2^40-1) bound to that state has its timeout sample at ``a + L``.

Trigger and holdoff
  A trigger at sample ``p`` in state ``s`` drives one record with the timestamp
  of ``p`` and state ``s``. The source and field id come from the condition's
  source at ``p`` (``BR_COND``), from the source of the counter's condition at
  ``p`` (``BR_COUNTER``), or are ``6 + k`` and ``TIMER0 + k`` (``BR_TIMEOUT
  k``). In single-shot mode the sequencer then enters DONE. Otherwise it enters
  HOLDOFF.

  - Time holdoff of ``H`` samples (``SPC`` to 2^40-1): state 0 is active from
    ``p + H``.
  - Event holdoff of ``N`` events (1 to 2^24) of condition ``c``: the firings of
    ``c`` at samples after ``p`` are counted. When the ``N``-th is at ``q``,
    state 0 is active from ``max(q + 1, p + SPC)``. The event at ``q`` itself
    cannot trigger.
  - The sample at which state 0 becomes active at the end of holdoff is the
    re-arm sample. With time holdoff, an event at the re-arm sample is judged
    in state 0 and can trigger.

Steps per word
  A re-arm counts as a taken branch of the word holding its re-arm sample. When
  a word would take more than 4 branches, the fifth and all later events of that
  word are not evaluated, the sticky OVERRUN error is set, and the state reached
  by the fourth step is entered again at the start of the next accepted word (its
  counters clear and its timers start there).

Arm states
  DISARMED after reset. A successful commit (ARM) enters state 0, active from
  sample 0 of the first word accepted after the ARM write. DISARM enters
  DISARMED at once. DONE stays until the next ARM or DISARM.

Slot activity
  A slot is active when its protocol is not OFF and some enabled condition has
  its bit in the slot mask together with a nonempty comparator mask for that
  slot. The slot controllers below decide from this, at each commit, which
  slots run and which are held idle.

Slot controllers
----------------

Each slot has a local controller inside ``lvt_seq``, and the sequencer is their
coordinator, as in the hierarchical controller of "Estimating Test Cost During
Data Path and Controller Synthesis with Low Power Overhead" (Section 3). A
controller takes the slot's bit recovery, decoder, field-event register and
comparators through three states.

======  ====  ==================================================================
State   Code  Slot during the word
======  ====  ==================================================================
IDLE    0     flops held by their enables, comparator levels clear, no
              decisions, lanes or events
RESYNC  1     word decoded from the restart state: bit recovery hunting, decoder
              and field state cleared, comparator instances dropped and levels
              cleared, so nothing from before the commit reaches the tree
RUN     2     normal decoding
======  ====  ==================================================================

The state register is 3 bits wide, and codes 3 to 7 are kept for the
self-test phases.

The coordinator sends one command, the commit. It goes out in the clock after
a successful ARM write, together with the activity of each slot under the
committed configuration. DISARM sends nothing, and ARM together with DISARM
commits nothing. The controllers follow these rules:

- After a commit, a controller waits for the first accepted word of the new
  epoch on the bitrec input. Every slot restarts at that word, whether or not
  its configuration changed. An active slot is in RESYNC for exactly that word
  and in RUN from the next accepted word on. An inactive slot enters IDLE at
  that word, and its comparators are cleared there as well.
- Until that word arrives, the slot goes on as in the old epoch. The words in
  between belong to the old epoch, and the sequencer drops them. A bubble
  never changes a slot's state.
- A slot leaves IDLE only through the RESYNC word of a commit.
- Reset puts every slot in IDLE with no commit waiting.

The outputs are given for a word position in the pipeline (cycles of the
pipeline table). A unit that holds the word in a later cycle delays them by
the difference, for example by 2 clocks for the decoders and by 3 for the
comparators.

=====================  =====  ===================================================
Signal                 Cycle  Meaning
=====================  =====  ===================================================
``line_tag_i``         4      tag of the word on the bitrec input (from
                              ``lvt_front``)
``slot_enable_o[s]``   4      slot ``s`` is not IDLE for that word
``slot_restart_o[s]``  4      slot ``s`` restarts at that word, the first of an
                              epoch, one clock per commit or session end and
                              whatever state the slot enters
``slot_run_o[s]``      11     slot ``s`` was in RUN for the last valid word
                              whose result ``lvt_seq`` holds, so it changes only
                              when the result of a valid word is loaded (that
                              word was on the bitrec input 7 clocks earlier)
=====================  =====  ===================================================

``slot_enable_o`` and ``slot_restart_o`` are combinational from
``line_tag_i``, ``epoch_i``, ``test_i`` and the controller registers, and no
APB input reaches them in the clock of a write. The end of a self-test session
(``bist_end``, the session's last clock) sends every slot to IDLE from the
clock after ``bist_end``, which is also the clock in which ``test_i`` falls.
Every slot then restarts, still IDLE, at the first accepted word of the
current epoch, so no comparator level of the session reaches the next epoch.
Software reads the RUN state of every slot in ``STATUS``.

Commit, arm and flush
---------------------

- Software writes shadow registers. Writing ``CTRL.ARM`` checks every shadow
  field against the ranges below. When all are legal, all shadows are copied to
  the active set in one clock and the engine arms. When any is illegal, the
  commit is refused: the active set and the arm state do not change,
  ``ERROR.COMMIT_REFUSED`` and ``IRQ_STATUS.COMMIT_REFUSED`` are set, and
  ``ERROR_ADDR`` holds the lowest address among the failing rules. Nothing
  is flushed by a refused commit. A rule that spans several registers is
  charged to its lowest-addressed register.
  The period range, ``SP < T`` and ``T - SJW >= 5.0`` report ``SLOT_PERIOD``,
  ``SP >= 1.0`` reports ``SLOT_SAMPLE``, and a 40-bit length reports its
  ``_LEN_LO`` register. ``ERROR_ADDR`` keeps its value until the next refused
  commit.
- Every successful commit flushes, whatever the arm state. The ARM write
  completes in clock ``w``. Words accepted up to clock ``w`` belong to the old
  epoch and can never trigger. The first word accepted after ``w`` is sample
  0 of the new arming. Bit recovery, decoders and comparators of every slot
  restart (hunting, no frame open, levels clear) at that word.
- ``CTRL.DISARM`` written in clock ``w``: no ``trigger_o`` is driven in any clock
  after ``w``.
- A trigger record or re-arm due in the clock after a successful ARM, a
  DISARM or an accepted ``BIST_CTRL.START`` write is dropped.
- ARM and DISARM in one write act as DISARM alone.
- The APB port completes one transfer at a time, so a shadow write and a commit
  never meet. A shadow write after the ARM write only takes effect at the next
  commit.

Commit ranges (a field outside its range refuses the commit):

- ``GLITCH.N <= SPC``; every channel index ``< NUM_CHANNELS``.
- ``SLOT_PROTO.proto <= 5``. Period ``8.0 <= T <= 2^24``. Sample point
  ``1.0 <= SP < T``. ``T - SJW >= 5.0``. UART data bits 5 to 9, parity ``<= 4``.
  SPI word bits 4 to 32. These are checked whatever the protocol.
- ``CMP_CTRL.field`` is a field id of the Field ids table (``FIELD_NONE``
  included). The other ids are refused.
- Single-bit fields (enables, inversions, ``CMP_CTRL.format`` and the like)
  and the value fields of comparators and qualifiers take any value.
- Every field of every instance that the build has is checked, enabled or
  not. The exceptions are the window timer of a branch, checked only when a
  window is set, and mask bits of instances that the build lacks, which are
  reserved.
- ``BRANCH``: kind, window and action not 3, target ``< NUM_STATES``, index
  ``< NUM_CONDITIONS`` (condition), ``< NUM_COUNTERS`` (counter) or
  ``< NUM_TIMERS`` (timeout), window timer ``< NUM_TIMERS`` when a window is set.
- Counter state ``< NUM_STATES``, condition ``< NUM_CONDITIONS``, limit 1 to
  2^24. Timer state ``< NUM_STATES``, length ``>= SPC``. Holdoff length
  ``>= SPC``, events 1 to 2^24, condition ``< NUM_CONDITIONS``.
- ``QUAL_CTRL.kind <= 2``.

APB
---

- Zero wait states: ``pready_o`` is high whenever the block is out of reset.
- Addresses are byte addresses and ``paddr_i[1:0]`` is ignored.
- An address that is not in the map, or belongs to an instance that the build
  does not have (a slot, state, counter, timer, condition or channel beyond its
  parameter), answers ``pslverr_o``. Such a write changes nothing.
- Writes to read-only registers are ignored without error. Reserved bits read
  0 and ignore writes.
- ``pstrb_i`` selects the written bytes of every writable register (RW, SH,
  W1C). ``CTRL`` and ``BIST_CTRL`` act only when ``pstrb_i[0]`` is set.
- When hardware sets a W1C bit in the clock in which software clears it, the
  bit stays set.
- ``prdata_o`` is 0 except in the access phase of a read, and ``pslverr_o`` is
  asserted only in the access phase.
- ``pprot_i`` is ignored.

Register map
------------

Access types: RO read-only, RW read-write (not shadowed), SH shadowed
read-write (reads return the shadow), W1 write-one action (reads 0), W1C write
one to clear. All reset values not listed are 0.

Global registers:

=======  ==============  ======  ====================================================================
Offset   Name            Access  Fields
=======  ==============  ======  ====================================================================
0x000    ID              RO      0x4C56_5401
0x004    BUILD0          RO      [7:0] NUM_CHANNELS, [15:8] SPC, [23:16] NUM_SLOTS, [31:24] NUM_STATES
0x008    BUILD1          RO      [7:0] NUM_COUNTERS, [15:8] NUM_TIMERS, [23:16] NUM_CONDITIONS, [31:24] DECISION_LANES
0x00C    CTRL            W1      [0] ARM, [1] DISARM
0x010    MODE            SH      [0] SINGLE_SHOT
0x014    STATUS          RO      [1:0] arm state (0 DISARMED, 1 ARMED, 2 HOLDOFF, 3 DONE), [6:4] sequencer state while ARMED, else 0, [11:8] bit 8 + s is 1 while slot s is in RUN, [12] SELF_TEST while a session runs
0x018    ERROR           W1C     [0] COMMIT_REFUSED, [1] OVERRUN
0x01C    ERROR_ADDR      RO      [11:0] lowest failing address of the last refused commit
0x020    IRQ_STATUS      W1C     [0] SINGLE_TRIGGER, [1] SELF_TEST, [2] COMMIT_REFUSED
0x024    IRQ_ENABLE      RW      same bits as IRQ_STATUS
0x028    TRIG_COUNT      RO      ``trigger_o`` pulses since reset, wrapping
0x030    LAST_TS_LO      RO      timestamp [31:0] of the last trigger (read takes a snapshot)
0x034    LAST_TS_HI      RO      [15:0] timestamp [47:32] from the snapshot
0x038    LAST_INFO       RO      from the snapshot: [2:0] state, [6:4] source, [13:8] field, [31] valid
0x040    REARM_TS_LO     RO      timestamp [31:0] of the last re-arm sample (read takes a snapshot)
0x044    REARM_TS_HI     RO      from the snapshot: [15:0] timestamp [47:32], [31] valid
0x060    BIST_CTRL       W1      [0] START
0x064    BIST_CFG        RW      [0] SESSION (0 SLOT, 1 TREE)
0x068    BIST_LEN        RW      [16:0] words in the session (reset 65,536)
0x06C    BIST_SEED       RW      [31:0] seed (reset 1)
0x070    BIST_STATUS     RO      [0] BUSY, [1] DONE (a session ended since the last START), [2] SESSION of the last START
0x080    BIST_SIG_FE0    RO      signature of slot 0, SLOT session (0x080 + 4*s for slot s)
0x090    BIST_SIG_REC    RO      signature of the record MISR, TREE session
=======  ==============  ======  ====================================================================

Reading ``LAST_TS_LO`` returns the live low word and copies the rest of the same
record into a holding register, from which ``LAST_TS_HI`` and ``LAST_INFO`` are
read. ``REARM_TS_LO`` does the same for ``REARM_TS_HI``. The holding registers
are 0 until the first snapshot. ``STATUS`` and the live words follow the
sequencer output stage, so they lag the sample port by the pipeline. A
``STATUS`` read in clock ``r`` returns the arm state, the sequencer state and
the RUN bits (``slot_run_o``, see Slot controllers) after the last word ``W``
whose sequencer result is held in clock ``r``, which is from clock ``u + 10``
on, where ``u`` is the clock in which the word after ``W`` is accepted. The
live words of a record or a re-arm of word ``W`` change one clock later, from
clock ``u + 11``, which is the clock in which a record leaves on ``record_o``,
so software never reads a record before the trigger output shows it.
``TRIG_COUNT`` changes with the live words of a record. A record or re-arm
that a flush drops changes neither ``TRIG_COUNT``, ``LAST_*``, ``REARM_*`` nor
``IRQ_STATUS.SINGLE_TRIGGER``. A successful commit or a DISARM written in clock
``w`` shows in the arm state and sequencer state of ``STATUS`` from clock
``w + 1``.
``irq_o`` is ``IRQ_STATUS & IRQ_ENABLE`` reduced by OR, registered.
``IRQ_STATUS.SINGLE_TRIGGER`` is set by a trigger in single-shot mode and reads
1 from clock ``u + 12`` for a trigger in word ``W``. ``ERROR.OVERRUN`` reads 1
from clock ``u + 11`` when ``W`` is the word that overran.

Bits that belong to a slot or channel that the build does not have are
reserved. This covers ``STATUS.RUN``, ``QUAL_MASK``, the slot mask of
``COND_CTRL`` and the slot fields of ``COND_SLOTS``.

Configuration registers (all SH). Instance addresses step as shown.

==========================  ===============  ======================================================================
Offset                      Name             Fields (reset)
==========================  ===============  ======================================================================
0x100 + 4*ch                GLITCH           [4:0] N
0x180 + 0x20*q              QUAL_CTRL        [1:0] kind, [7:4] clock channel, [8] clock falling, [15:12] pulse channel, [16] pulse low, [21:20] pulse mode
0x184 + 0x20*q              QUAL_MASK        [15:0] data channel mask
0x188 + 0x20*q              QUAL_MARGIN      [7:0] SETUP, [15:8] HOLD
0x18C + 0x20*q              QUAL_MIN         [31:0]
0x190 + 0x20*q              QUAL_MAX         [31:0]
0x200 + 0x40*s              SLOT_PROTO       [2:0] protocol (0 OFF, 1 UART, 2 LIN, 3 CAN, 4 SPI, 5 I2C)
0x204 + 0x40*s              SLOT_LINES       [3:0] clock channel, [4] invert, [11:8] data channel, [12] invert, [19:16] select channel, [20] invert
0x208 + 0x40*s              SLOT_PERIOD      [24:0] period, whole samples (8)
0x20C + 0x40*s              SLOT_SAMPLE      [24:0] sample point, whole samples (4)
0x210 + 0x40*s              SLOT_FRAC        [7:0] period fraction, [15:8] sample point fraction (1/256 sample)
0x214 + 0x40*s              SLOT_SJW         [23:0] SJW, whole samples (1)
0x218 + 0x40*s              SLOT_UART        [3:0] data bits (8), [6:4] parity (0 none, 1 even, 2 odd, 3 mark, 4 space), [8] two stop bits
0x21C + 0x40*s              SLOT_SPI         [5:0] word bits (8), [8] MSB first, [9] CPOL, [10] CPHA, [11] CS active high
0x220 + 0x40*s              SLOT_EXT         [0] LIN enhanced checksum
0x400 + 0x40*s + 0x10*c     CMP_CTRL         [0] enable, [2:1] kind, [13:8] field, [16] any occurrence, [23:20] occurrence, [24] format
0x404 + 0x40*s + 0x10*c     CMP_A            [31:0]
0x408 + 0x40*s + 0x10*c     CMP_B            [31:0]
0x500 + 0x10*k              COND_CTRL        [0] enable, [1] top AND, [7:4] slot mask, [9:8] qualifier mask
0x504 + 0x10*k              COND_SLOTS       for slot s: [8s+3:8s] comparator mask, [8s+4] slot AND
0x600 + 0x10*st + 4*b       BRANCH           [0] enable, [2:1] kind, [6:4] index, [9:8] window, [12] window timer, [17:16] action, [22:20] target
0x700 + 0x10*k              COUNTER_CTRL     [2:0] state, [6:4] condition
0x704 + 0x10*k              COUNTER_LIMIT    [24:0] limit (1)
0x740 + 0x10*k              TIMER_STATE      [2:0] state
0x744 + 0x10*k              TIMER_LEN_LO     [31:0] length (16)
0x748 + 0x10*k              TIMER_LEN_HI     [7:0] length [39:32]
0x780                       HOLDOFF_CTRL     [0] by events, [6:4] condition
0x784                       HOLDOFF_LEN_LO   [31:0] length (16)
0x788                       HOLDOFF_LEN_HI   [7:0] length [39:32]
0x78C                       HOLDOFF_EVENTS   [24:0] events (1)
==========================  ===============  ======================================================================

Encodings of the enum fields are those of ``lvt_pkg``: kind of comparator (0
MASK_EQ, 1 MASK_NE, 2 IN_RANGE, 3 OUT_RANGE), branch kind (0 condition, 1
counter, 2 timeout), window (0 none, 1 within, 2 after), action (0 advance, 1
trigger, 2 restart), qualifier kind (0 off, 1 setup/hold, 2 pulse width),
pulse mode (0 less, 1 greater, 2 inside, 3 outside).

Field ids
---------

=====  ===================  ======  =====================================
Id     Name                 Kind    Meaning
=====  ===================  ======  =====================================
0      FIELD_NONE
1      UART_DATA            field   data bits
2      UART_PARITY          field   parity bit
3      UART_PARITY_ERR      error   parity mismatch
4      UART_FRAME_ERR       error   stop bit low
5      UART_BREAK           error   all bits and stop bit low
8      SPI_WORD             field   one word
9      SPI_CS_ABORT         error   CS released mid-word
12     I2C_START            event   START marker
13     I2C_RESTART          event   repeated START marker
14     I2C_STOP             event   STOP marker
15     I2C_ADDR             field   7- or 10-bit address
16     I2C_RW               field   read/write bit
17     I2C_ACK              field   acknowledge bit
18     I2C_DATA             field   data byte
20     LIN_BREAK            event   break end, frame start
21     LIN_SYNC             field   sync byte
22     LIN_PID              field   protected identifier
23     LIN_DATA             field   data byte
24     LIN_CHECKSUM         field   checksum byte
25     LIN_SYNC_ERR         error   sync byte not 0x55
26     LIN_PARITY_ERR       error   identifier parity
27     LIN_CHECKSUM_ERR     error   checksum mismatch
28     LIN_FRAME_ERR        error   stop bit low
32     CAN_SOF              field   start of frame
33     CAN_ID               field   identifier, 11 or 29 bits
34     CAN_RTR              field   remote request bit
35     CAN_IDE              field   identifier extension bit
36     CAN_DLC              field   data length code
37     CAN_DATA             field   data byte
38     CAN_CRC              field   CRC sequence
39     CAN_ACK              field   ACK slot
40     CAN_EOF              field   end of frame
41     CAN_STUFF_ERR        error   stuff violation
42     CAN_CRC_ERR          error   CRC mismatch
43     CAN_FORM_ERR         error   fixed-form bit dominant
44     CAN_ACK_ERR          error   ACK slot recessive
45     CAN_SRR              field   substitute remote request bit
56     BITRATE_ERR          error   decision dropped by the floor
60-61  QUAL0, QUAL1         source  qualifier events
62-63  TIMER0, TIMER1       source  timer timeouts
=====  ===================  ======  =====================================

Self-test
---------

The self-test follows the concurrent BIST scheme of "Estimating Test Cost
During Data Path and Controller Synthesis with Low Power Overhead" (Sections
2.1 and 3). A session has the three phases of that scheme. First the pattern
generators take their seeds and the compressors are cleared. Then the session
runs for ``BIST_LEN`` words. Then the signatures are shifted out into
registers that software reads. There are two kinds of session, selected by
``BIST_CFG.SESSION``.

==========  ====  ============================================  =============================================
Session     Code  Patterns                                      Compressor and signatures
==========  ====  ============================================  =============================================
SLOT        0     line generator at each slot's line input,     field-event register of each slot as a MISR,
                  slots run the active configuration            ``BIST_SIG_FE(s)``
TREE        1     field-event register of each slot as a        record MISR on the sequencer result and
                  generator, qualifier events and the tree and  folds of the tree outputs, ``BIST_SIG_REC``
                  sequencer configuration from generators
==========  ====  ============================================  =============================================

The field-event register is the BILBO. It has four modes: normal, generator
(TREE session), MISR (SLOT session) and shift (signature phase). A session
writes only its own signature registers, and the others keep their values.

Start and end
  - A write of ``BIST_CTRL.START`` in clock ``w`` starts a session when no
    session runs and ``BIST_LEN`` is 1 to 65,536. Otherwise it answers
    ``pslverr_o`` and changes nothing. The session takes ``BIST_CFG``,
    ``BIST_LEN`` and ``BIST_SEED`` as they are in clock ``w``.
  - The session begins with a commit without a shadow copy: the epoch
    changes, every word in flight is dropped, and every slot, comparator,
    condition and the sequencer restart at the first word of the session. The
    sequencer runs armed in normal mode with single shot off.
  - From clock ``w + 1`` until the session ends, ``sample_i`` and
    ``sample_valid_i`` are ignored and the self-test controller makes its own
    words. It makes one valid word per clock, except in the gaps that the
    TREE session puts between its configurations. ``sample_ready_o`` is low
    in that time, so no word is accepted from the sample port.
  - ``trigger_o`` and ``irq_o`` stay low, and ``record_o`` keeps its value.
    Words of a session advance neither the timestamp nor ``TRIG_COUNT``, and
    they change neither ``LAST_*``, ``REARM_*`` nor ``ERROR``. The arm state
    and sequencer state in ``STATUS`` are undefined while a session runs.
  - A ``CTRL`` write with ARM or DISARM set answers ``pslverr_o`` and changes
    nothing (``ERROR`` and ``IRQ_STATUS`` included). Shadow registers and the
    ``BIST_CFG``, ``BIST_LEN`` and ``BIST_SEED`` registers can be written,
    and take effect at the next commit or session.
  - When the signatures are in their registers, ``BIST_STATUS.DONE`` and
    ``IRQ_STATUS.SELF_TEST`` are set and ``BIST_STATUS.BUSY`` clears. The
    session has ended in the first clock in which ``BUSY`` reads 0, and
    ``sample_ready_o`` is high from that clock on. The engine is then DISARMED
    with every slot IDLE, and the active configuration is the one before the
    session. Software arms again with ``CTRL.ARM``.

Generators
  Every generator is a 32-bit Galois LFSR with the step
  ``s' = (s >> 1) ^ (s[0] ? 32'h8020_0003 : 0)`` (maximal length). A
  generator gives one 32-bit word ``R`` per word that it serves, and then
  advances by 32 steps. The field generators serve two words per word, ``R``
  and then ``Q``. Generator ``i`` starts from ``BIST_SEED ^ C(i)``, or
  from ``C(i)`` when that is 0, where ``C(i) = 32'h9E37_79B9 * (i + 1)``
  modulo 2^32.

  ====  ========================================  ============
  i     Generator                                 ``C(i)``
  ====  ========================================  ============
  0-3   line generator of slot ``i``              9E37_79B9, 3C6E_F372, DAA6_6D2B, 78DD_E6E4
  4-7   field generator of slot ``i - 4``         1715_609D, B54C_DA56, 5384_540F, F1BB_CDC8
  8     qualifier generator                       8FF3_4781
  9     configuration generator                   2E2A_C13A
  ====  ========================================  ============

  Generators of slots that the build lacks do not exist and take no words.

Line generator (SLOT session)
  Each slot's three lines (clock, data, select) come from its line generator
  in place of the crossbar. They are the lines after inversion, and the
  glitch filter and the qualifiers play no part. Every line is 1 before the
  first word. For each word, with ``R`` from the slot's line generator, line
  ``l`` (0 clock, 1 data, 2 select) toggles when ``R[2l] & R[2l+1]`` is 1, at
  position ``p = R[4+4l +: 4] mod SPC``. Its level is the previous level at
  positions below ``p`` and the inverted level from ``p`` on. The edges are
  those of the front: an edge at every position whose level differs from the
  level of the position before (the last position of the previous word for
  position 0).

  The slots run the active configuration, so software commits the protocols
  and rates to test before the session. A slot that is OFF gives empty words.

Field generator (TREE session)
  In a TREE session the field-event register of each slot loads, for every
  valid word, a word from its field generator in place of the decoders. The
  generator keeps one open instance (field, occurrence, width, bit order,
  next weight and, when it was opened with a reference, the reference
  value). With ``L = DECISION_LANES``, ``S = floor(SPC / L)`` (5 in the
  large build, 4 in the small one) and ``R`` from the slot's field generator:

  ===========  ================================================================
  Bits of R    Use
  ===========  ================================================================
  ``[1:0]``    ``n = min(R[1:0] + 1, L)`` lanes are used, lanes 0 to ``n-1``
  ``[2+i]``    bit of lane ``i`` (its value, or its flip with a reference)
  ``[13:5]``   lane ``i`` carries an error when ``R[5+i] & R[8+i] & R[11+i]``
  ``[19:14]``  position of lane ``i`` is ``i*S + R[14+2i +: 2]``
  ``[21:20]``  marker 0 is present when both are 1
  ``[23:22]``  marker 0 sits at position ``g0*S``, ``g0 = min(R[23:22], L-1)``
  ``[24]``     marker 0 is a frame start (1) or an abort (0)
  ``[25]``     marker 0 carries the event id ``I2C_START`` (frame start) or
               ``SPI_CS_ABORT`` (abort), else ``FIELD_NONE``
  ``[26]``     marker 1 is present when marker 0 is and ``g0 < L-1``, at
               position ``(L-1)*S`` with ``FIELD_NONE``
  ``[27]``     marker 1 is a frame start (1) or an abort (0)
  ``[30:28]``  table entry of instances opened in this word without a reference
  ``[31]``     occurrence (0 or 1) of instances opened in this word, unless
               ``Q[5]`` gives it
  ===========  ================================================================

  ===========  ================================================================
  Bits of Q    Use
  ===========  ================================================================
  ``[1:0]``    an instance opened in this word has a reference when either is 1
  ``[3:2]``    reference comparator ``k`` of the slot
  ``[4]``      reference value is ``B`` (1) or ``A`` (0) of comparator ``k``
  ``[5]``      occurrence is that of comparator ``k`` (1) or ``R[31]`` (0)
  ``[10:8]``   flip of lane 0 when all three and ``R[2]`` are 1
  ``[13:11]``  flip of lane 1, with ``R[3]``
  ``[16:14]``  flip of lane 2, with ``R[4]``
  ===========  ================================================================

  - An instance with a reference takes the table entry ``X0[6:4]`` of
    comparator ``k`` when ``X0[7]`` is 0, and ``R[30:28]`` otherwise (``X0``
    is the comparator's first configuration word, see Test configurations).
    The bit value of each of its lanes is bit ``weight`` of the reference
    value, inverted when the lane's flip is set. An instance without a
    reference takes entry ``R[30:28]`` and bit value ``R[2+i]``. ``Q[5]``
    gives every instance opened in the word the occurrence of comparator
    ``k``, with or without a reference.
  - A marker closes the open instance, so the first used lane at or after its
    position opens a new one. The first word of every configuration period
    also starts with no open instance.
  - Lanes are taken in order. A used lane without an open instance opens one
    from the table below, with ``first`` set. Its bits follow in arrival
    order: weights ``width-1`` down to 0 when MSB first, else 0 up to
    ``width-1``. The lane carries ``valid``, the instance's field, occurrence,
    ``width_m1`` and ``msb_first``, its weight and value, and ``last`` on the
    final bit, which closes the instance.
  - A lane's error has the id ``E[{R[2+i], R[31]}]``.
  - Every field that the lane or marker does not carry is 0, and unused lanes
    and absent markers are all 0.

  =====  ===================  =====  =========
  Entry  Field                Width  Order
  =====  ===================  =====  =========
  0      ``UART_DATA``        8      LSB first
  1      ``SPI_WORD``         32     MSB first
  2      ``I2C_DATA``         8      MSB first
  3      ``LIN_PID``          8      LSB first
  4      ``CAN_DLC``          4      MSB first
  5      ``CAN_CRC``          15     MSB first
  6      ``UART_PARITY``      1      LSB first
  7      ``SPI_WORD``         12     LSB first
  =====  ===================  =====  =========

  ``E`` is (``UART_FRAME_ERR``, ``CAN_STUFF_ERR``, ``LIN_CHECKSUM_ERR``,
  ``BITRATE_ERR``) for index 0 to 3.

Qualifier generator (TREE session)
  For every valid word at the tree, with ``R`` from the qualifier generator,
  qualifier ``q`` has an event when ``R[2q] | R[2q+1]``, at position
  ``R[4+4q +: 4] mod SPC``. These events replace the qualifier inputs of the
  tree.

Test configurations (TREE session)
  The session is cut into periods of 512 words (the last one can be
  shorter). Each period runs one test configuration, which drives the
  configuration inputs of the tree and the sequencer through test-point
  multiplexers. Before each period the controller takes ``N`` words from the
  configuration generator and the pipeline drains, with no valid word. The
  period then starts as a commit of that configuration: comparator levels and
  instances clear, the sequencer enters state 0 armed with counters, timers
  and holdoff clear, and the first word of the period is sample 0.

  The words go to the items in this order, one word per item or three for a
  comparator: the comparators (slot 0 comparator 0 to 3, then slot 1, and so
  on, each ``X0``, ``X1``, ``X2``), the conditions, the branches (state 0
  branch 0 to 3, then state 1, and so on), the counters, the timers and the
  holdoff. ``N`` is 95 in the large build and 48 in the small one. Fields of
  instances that the build lacks are 0.

  ==========  =====================================================================
  Item        Fields from its word ``X``
  ==========  =====================================================================
  Comparator  enable ``X0[0] | X0[1]``, kind ``X0[3:2]``, field ``F[X0[7:4]]``,
              any occurrence ``X0[8] | X0[18]``, occurrence
              ``{X0[10] & X0[17], X0[9]}``, format ``X0[11]``, ``A = X1 & M``,
              ``B = X2 & M & D`` with ``M`` 0xF, 0xFF, 0xFFFF or 0xFFFF_FFFF for
              ``X0[13:12]`` 0 to 3. ``D`` is all ones for the range kinds, and
              for the mask kinds the AND of ``X2`` rotated right by 8, 16 and
              24 bits, taking the first ``X0[15:14]`` of them (all ones for 0).
              A range kind with ``X0[16]`` set and ``A > B`` swaps ``A`` and
              ``B``.
  Condition   enable ``X[0] | X[1]``, top AND ``X[2] & X[3]``, slot mask
              ``X[7:4]``, qualifier mask ``X[9:8]``, slot AND bit ``s`` is
              ``X[10+s] & X[14 + s mod 2]``, comparator mask of slot ``s``
              ``X[16+4s +: 4]``
  Branch      enable ``X[0] | X[1]``, kind ``X[3:2]``, index ``X[6:4]`` modulo
              the count of its kind (conditions, counters or timers), window
              ``X[9:8]``, window timer ``X[10]`` modulo ``NUM_TIMERS``, action
              ``X[13:12]``, target ``X[18:16]`` modulo ``NUM_STATES``. A kind,
              window or action of 3 reads as 0.
  Counter     state ``X[2:0]``, condition ``X[6:4]``, limit
              ``X[11:8] + 1 + H(24)``
  Timer       state ``X[2:0]``, length ``SPC + X[15:8] + H(39)``
  Holdoff     by events ``X[0]``, condition ``X[6:4]``, length
              ``SPC + X[15:8] + H(39)``, events ``X[19:16] + 1 + H(24)``, where
              both ``H`` terms are 0 unless ``X[21]`` is 1
  ==========  =====================================================================

  ``H(n)`` adds one high bit to a short value, so that the upper bits of the
  counters and timers toggle. It is ``2^X[29:24]`` when ``X[22] & X[23]`` is 1
  and ``X[29:24] < n``, and 0 otherwise. States and conditions are taken
  modulo ``NUM_STATES`` and ``NUM_CONDITIONS``, so every test configuration
  passes the commit ranges.
  ``F`` is, for index 0 to 15: ``UART_DATA``, ``SPI_WORD``, ``I2C_DATA``,
  ``LIN_PID``, ``CAN_DLC``, ``CAN_CRC``, ``UART_PARITY``, ``SPI_WORD``,
  ``I2C_START``, ``SPI_CS_ABORT``, ``UART_FRAME_ERR``, ``CAN_STUFF_ERR``,
  ``LIN_CHECKSUM_ERR``, ``BITRATE_ERR``, ``CAN_ID``, ``I2C_ADDR``.

Deterministic test configurations (TREE session)
  The periods of a session are numbered from 0. An even period decodes its
  words as above. An odd period ``p`` is deterministic: it takes its ``N``
  words from the configuration generator in the same way, but each word
  ``X`` is first replaced by ``X' = (X & A) | O``, and ``X'`` is decoded as
  above. ``(A, O)`` is the mask pair of set ``j = (p >> 1) mod 8`` for the
  item that the word goes to (the first, second or third word of a
  comparator, a condition, a branch, a counter, a timer or the holdoff).
  Each cell below gives ``A`` and then ``O`` in hexadecimal.

  =====  =====================  =====================  =====================  =====================
  Set    comparator X0          comparator X1          comparator X2          condition
  =====  =====================  =====================  =====================  =====================
  0      FFFF_CF73 0000_C101    FFFF_FFFF 0000_0000    FFFF_FFFF 0000_0000    FFFF_C3FB 0000_03F1
  1      FFFF_CF73 0000_C101    FFFF_FFFF 0000_0000    FFFF_FFFF 0000_0000    FFFF_C3FB 0000_03F1
  2      FFFF_CF73 0000_C101    FFFF_FFFF 0000_0000    FFFF_FFFF 0000_0000    FFFF_C3FB 0000_03F1
  3      FFFF_CF73 0000_C101    FFFF_FFFF 0000_0000    FFFF_FFFF 0000_0000    FFFF_C3FB 0000_03F1
  4      FFFF_FF7F 0001_0109    FFFF_FFFF 0000_0000    FFFF_FFFF 0000_0000    FFFF_FCFB 0000_00F1
  5      FFFF_FF7F 0001_0109    FFFF_FFFF 0000_0000    FFFF_FFFF 0000_0000    FFFF_FCFB 0000_00F1
  6      FFFF_FF7F 0001_0109    FFFF_FFFF 0000_0000    FFFF_FFFF 0000_0000    FFFF_FCFB 0000_00F1
  7      FFFF_FF7F 0001_0109    FFFF_FFFF 0000_0000    FFFF_FFFF 0000_0000    FFFF_FCFB 0000_00F1
  =====  =====================  =====================  =====================  =====================

  =====  =====================  =====================  =====================  =====================
  Set    branch                 counter                timer                  holdoff
  =====  =====================  =====================  =====================  =====================
  0      FFFF_CCF3 0000_0001    FFBF_F3FF 0000_0000    FFBF_0FFF 0000_0000    FF93_0FFF 0000_0000
  1      FFFF_DFF7 0000_0001    DFFF_F3FF 00C0_0000    DFFF_0FFF 00C0_0000    DFF3_0FFF 00E0_0000
  2      FFFF_EFFF 0000_0001    FFBF_F3FF 0000_0000    FFBF_0FFF 0000_0000    FF93_0FFF 0000_0000
  3      FFFF_FFFF 0000_1001    DFFF_F3FF 00C0_0000    DFFF_0FFF 00C0_0000    DFF3_0FFF 00E0_0000
  4      FFFF_CCF3 0000_0001    FFBF_F3FF 0000_0000    FFBF_0FFF 0000_0000    FF93_0FFF 0000_0000
  5      FFFF_DFF7 0000_0001    DFFF_F3FF 00C0_0000    DFFF_0FFF 00C0_0000    DFF3_0FFF 00E0_0000
  6      FFFF_EFFF 0000_0001    FFBF_F3FF 0000_0000    FFBF_0FFF 0000_0000    FF93_0FFF 0000_0000
  7      FFFF_FFFF 0000_1001    DFFF_F3FF 00C0_0000    DFFF_0FFF 00C0_0000    DFF3_0FFF 00E0_0000
  =====  =====================  =====================  =====================  =====================

  The masks aim at the parts of the tree and the sequencer that random words
  rarely reach:

  - Sets 0 to 3 turn every comparator into an enabled mask comparator on a
    4-bit value of a field from entries 0 to 7 of ``F``, with a mask thinned by
    three rotations, so that most instances decide at their first bit. Every
    condition is enabled, ORs all slots and takes both qualifiers, so the
    conditions fire at the same and at neighbouring positions.
  - Sets 4 to 7 turn every comparator into an enabled range comparator, with
    the bounds in order, so that the field generator's reference values fall
    on the bounds. The conditions OR all slots without qualifiers.
  - Every branch is enabled. Sets 0 and 4 have condition branches without a
    window that advance, so that a word takes several branches and words
    over 4 branches occur. Sets 1 and 5 have condition and counter branches
    that advance or trigger, sets 2 and 6 every kind and window with advances
    and restarts, and sets 3 and 7 every kind and window with triggers and
    advances.
  - Counter limits are 1 to 4, timer and holdoff lengths ``SPC`` to
    ``SPC + 15`` and holdoff events 1 to 4, so that limits are hit inside a
    word and timeouts and re-arms come early. Odd sets add the high bit
    ``H`` to every counter, timer and the holdoff (with ``X[29:24]`` below
    32), so that the upper bits and the borrows of the wide counts toggle.

  The masks are generated, with the package that holds them in the RTL, by
  ``dv/bist_coverage/det_configs.py``.

Compressors
  A MISR of width ``W`` starts at 0 and takes one input vector ``V`` per valid
  word: ``S' = (S << 1) ^ (S[W-1] ? 'h1B : 0) ^ V``, truncated to ``W`` bits
  (``x^W + x^4 + x^3 + x + 1``).

  - Field-event MISR (SLOT session), one per slot. ``V`` is the word that the
    decoders deliver to the register, as ``{marker[1], marker[0], lane[L-1],
    ..., lane[0]}``. Each lane is packed from its most significant bit as
    ``valid``, ``field`` (6 bits), ``occurrence`` (4), ``value``, ``weight``
    (5), ``width_m1`` (5), ``first``, ``last``, ``msb_first``, ``err_valid``,
    ``err_field`` (6) and ``pos`` (4), 36 bits. Each marker is packed as
    ``valid``, ``frame_start``, ``abort``, ``field`` (6) and ``pos`` (4), 13
    bits. The parts that an element does not carry are cleared first: a lane
    without ``valid`` has every field bit cleared (``field`` to
    ``msb_first``), a lane without ``err_valid`` has ``err_field`` cleared, a
    lane with neither has ``pos`` cleared, and an absent marker is all 0.
    ``W`` is ``36 * L + 26``, 134 in the large build and 98 in the small one.
  - Record MISR (TREE session). ``W`` is 96 and ``V`` holds, for each valid
    word of the current period, the sequencer result and folds of the
    comparator and condition outputs. Bits not listed are 0.

    ============  ==============================================================
    Bits          Value after the word
    ============  ==============================================================
    ``[1:0]``     arm state (1 ARMED, 2 HOLDOFF)
    ``[4:2]``     sequencer state when ARMED, else 0
    ``[5]``       a trigger in the word
    ``[9:6]``     trigger position, else 0
    ``[12:10]``   trigger state, else 0
    ``[15:13]``   trigger source, else 0
    ``[21:16]``   trigger field id, else 0
    ``[22]``      a re-arm sample in the word
    ``[26:23]``   re-arm position, else 0
    ``[27]``      the word would take more than 4 branches (see Steps per word)
    ``[43:28]``   fire fold: bit ``28 + p`` is the XOR over every condition of
                  its fire bit at position ``p``, for ``p < SPC``
    ``[46:44]``   source fold: the XOR over every condition and position of
                  the condition's source there (0 where it does not fire)
    ``[52:47]``   field fold: the same for the source's field id
    ``[68:53]``   event fold: bit ``53 + p`` is the XOR over every comparator of
                  every slot of its event at position ``p``
    ``[84:69]``   level fold: bit ``69 + p`` is the XOR over every comparator of
                  every slot of its level at position ``p``, after the clears
                  and sets there
    ============  ==============================================================

    The word that enters the MISR is ``V ^ F``, where ``F`` is the
    observation fold of the same word (below).

Observation points (TREE session)
  The sequencer exposes, for every word of a TREE period, an observation
  vector ``O`` that is folded into 96 bits and XORed into the record MISR
  input: bit ``i`` of ``F`` is the XOR of the bits ``O[i + 96m]`` for every
  ``m``. ``O`` is the concatenation below, from bit 0 upwards, with
  ``NS = NUM_STATES``, ``NK = NUM_COUNTERS`` and ``NT = NUM_TIMERS``. All
  values belong to the word whose sequencer result is in ``V``.

  ==================  ===================  ==================================================
  Part                Bits each            Value
  ==================  ===================  ==================================================
  ``STEP[i]``,        ``SPC + NS + 1``     step ``i`` of the word: ``AT`` (``SPC`` bits),
  ``i`` 0 to 3                             then ``NEXT`` (``NS`` bits), then ``TRIG``
  ``TAB[s][r]``,      9                    first branch of state ``s`` entered at
  ``s`` 0 to NS-1,                         position ``r``: ``TARGET`` (3 bits), ``TRIG``,
  ``r`` 0 to SPC-1,                        ``POS`` (4 bits), ``VALID``
  ``r`` fastest
  ``CNT[k]``,         25                   remaining count of counter ``k``
  ``k`` 0 to NK-1
  ``TIM[t]``,         40                   samples to the timeout of timer ``t``
  ``t`` 0 to NT-1
  ``HOLD_TIME``       40                   samples to the holdoff time floor
  ``HOLD_EVENTS``     25                   remaining holdoff events
  ``COND[k][p]``,     10                   condition ``k`` at position ``p``: ``FIRE``, then
  ``k`` 0 to NC-1,                         ``SOURCE`` (3 bits), then ``FIELD`` (6 bits)
  ``p`` 0 to SPC-1,
  ``p`` fastest
  ``CMP[s][c]``,      8                    comparator ``c`` of slot ``s`` after the word:
  ``s`` 0 to                               ``LIVE``, ``DECIDED``, ``RESULT``,
  NUM_SLOTS-1,                             ``MISMATCH``, then ``ORD_LOW`` (2 bits), then
  ``c`` 0 to 3,                            ``ORD_HIGH`` (2 bits)
  ``c`` fastest
  ``LEFT[k][e]``,     ``CW``               count that counter ``k`` would have left at the
  ``k`` 0 to NK-1,                         end of the word if entered at position ``e``
  ``e`` 0 to SPC,
  ``e`` fastest
  ``HLEFT[p]``,       ``CW``               holdoff events that would be left at the end of
  ``p`` 0 to SPC-1                         the word after a trigger at position ``p``
  ==================  ===================  ==================================================

  ``O`` has 3,325 bits in the large build and 983 in the small one, with
  ``NC = NUM_CONDITIONS`` and ``CW = ceil(log2(SPC + 2))`` (5 in the large
  build, 4 in the small one).
  ``STEP[0]`` starts at bit 0 and ``TAB[0][0]`` at bit ``4 * (SPC + NS + 1)``.
  Inside each part the fields are listed from bit 0 upwards as well: in a
  step ``AT[p]`` is bit ``p``, ``NEXT[n]`` is bit ``SPC + n`` and ``TRIG``
  is bit ``SPC + NS``, and in a table entry ``TARGET`` is bits 0 to 2,
  ``TRIG`` bit 3, ``POS`` bits 4 to 7 and ``VALID`` bit 8. Wide values have
  their least significant bit first.

  - Steps. The branches that the sequencer takes in the word, in sample
    order and without the re-arm, are its steps 0, 1 and so on. Only the
    branches that the word evaluates count, which is at most 4, or 3 in a
    word that re-arms, and the branch that makes a word go over 4 is not a
    step. For a step, ``AT`` has the one bit of the branch position,
    ``NEXT`` the one bit of the state that it enters (state 0 for a
    restart, no bit for a trigger) and ``TRIG`` is 1 for a trigger. A step
    that the word does not take is all 0, and so are all steps of a word that
    starts in HOLDOFF and does not re-arm.
  - First-branch table. ``TAB[s][r]`` describes the first branch that state
    ``s`` would take in this word if it were entered so that position ``r`` is
    its first evaluated sample: counters of ``s`` count from ``r``, timers of
    ``s`` start at ``r`` (so WITHIN holds and AFTER and TIMEOUT never do),
    and the rules of the sequencer apply to the samples ``r`` to ``SPC - 1``
    of the word, whatever the real state is. ``VALID`` is 1 when such a
    branch exists. ``POS`` is its position. Among the branches of ``s`` that
    hold at ``POS``, the one with the lowest number is taken. ``TRIG`` is 1
    when its action is a trigger, and ``TARGET`` is its target state for an
    advance, 0 for a restart, and for a trigger its condition (a condition
    branch) or its counter's condition (a counter branch). An entry without
    ``VALID`` is all 0.
  - Counters and timers. Take a word that starts ARMED in state ``s`` and is
    neither the first word of the period nor the word after a word over 4
    branches. Let ``E`` be the sample at which ``s`` was entered (the one
    after the branch position, the re-arm sample, the first sample of the
    period, or the first sample of the word after a word over 4 branches)
    and ``S`` the first sample of this word. For a counter bound to ``s``,
    ``CNT[k]`` is ``max(limit - n, 0)``, where ``n`` counts the samples from
    ``E`` to ``S - 1`` at which the counter's condition fires. For a timer
    bound to ``s``, ``TIM[t]`` is ``(E + length - S) mod 2^40``. Every other ``CNT``
    and ``TIM`` is 0, and so are all of them in the other words.
  - Holdoff. When the word starts in HOLDOFF after a trigger at sample ``T``,
    ``HOLD_TIME`` is ``(T + L - S) mod 2^40``, with ``L = SPC`` for event
    holdoff and ``L`` the holdoff length for time holdoff. With event holdoff
    ``HOLD_EVENTS`` is ``max(events - n, 0)``, where ``n`` counts the samples
    from ``T + 1`` to ``S - 1`` at which the holdoff condition fires, and it
    is 0 with time holdoff. Both are 0 in a word that starts ARMED.
  - Conditions. ``FIRE`` is the condition's fire bit at the position, and
    ``SOURCE`` and ``FIELD`` are its source and field id there, as the
    condition outputs give them (all 0 where it does not fire).
  - Comparators. ``CMP[s][c]`` is the state of the comparator after the
    lanes and markers of the word, taken in the order of the Comparators
    section. Every bit is 0 at the first word of a period, before its lanes.
    A lane is selected when the comparator is enabled, its field is not
    ``FIELD_NONE``, and the lane is valid with the comparator's field and
    occurrence (or any occurrence). ``A`` and ``B`` are the comparator's
    bounds, and ``w`` is the lane's weight.

    - ``MISMATCH`` and the orders describe the value bits of the selected
      instance. At a selected lane with ``first``, ``MISMATCH`` becomes 1
      when ``A & B`` has a bit at or above the lane's width and 0 otherwise.
      For an MSB first field ``ORD_LOW`` becomes LT when ``A`` has a bit at
      or above the width and EQ otherwise (``ORD_HIGH`` likewise with
      ``B``). In an LSB first field both become EQ.
      Then, at every selected lane (the first included, decided or not),
      ``MISMATCH`` becomes 1 when the bit differs from ``A[w]`` and ``B[w]``
      is 1. For ``ORD_LOW``, when the bit differs from ``A[w]``, it becomes
      GT for a 1 and LT for a 0, in an MSB first field only while it is EQ
      and in an LSB first field always. ``ORD_HIGH`` follows the same rule
      with ``B[w]``. The codes are EQ 0, LT 1 and GT 2. Markers and errors
      change neither.
    - ``LIVE`` is 1 when a selected instance has started (its ``first``
      lane) and has not been decided, or ended by a frame start or abort
      marker of its slot, by a marker that the comparator selects or by an
      error lane that it selects. Such a marker or error ends the instance
      and changes neither ``DECIDED`` nor ``RESULT``.
    - ``DECIDED`` is 1 when the latest selected instance has reached its
      deciding bit while ``LIVE``. It clears at the next selected ``first``
      lane, before that lane's own decision.
    - ``RESULT`` is the outcome of the latest such decision (1 a match, 0
      none), and it keeps its value until the next decision.

    In a TREE session no lane carries ``CAN_ID``, ``CAN_IDE`` or
    ``I2C_ADDR``, so the format rules of those fields play no part.
  - Entry counts. ``LEFT[k][e]`` is ``max(limit - n, 0)`` for counter ``k``,
    where ``n`` counts the positions ``e`` to ``SPC - 1`` of the word at
    which the counter's condition fires (0 for ``e = SPC``), or ``SPC + 1``
    when that value is above ``SPC``. ``HLEFT[p]`` is ``max(events - n,
    0)`` with the holdoff events and ``n`` the firings of the holdoff
    condition at positions ``p + 1`` to ``SPC - 1``, also ``SPC + 1`` when
    above ``SPC``. Both hold in every word of a period, whatever the state
    and the holdoff kind.

  The observation points only load during a session, and in normal operation
  they change nothing that is visible.

Signatures
  After the last word has been compressed, each MISR shifts its state out,
  most significant bit first, into its 32-bit signature register ``G``, which
  starts at 0: ``G' = ((G << 1) | b) ^ (G[31] ? 32'h04C1_1DB7 : 0)`` for each
  bit ``b``. This takes ``W`` clocks. ``BIST_SIG_FE`` of a slot that the build
  lacks answers ``pslverr_o``, as for every missing instance.

The per-slot controllers put every slot of the build in the TEST state (code
3) for the whole session: the slot is enabled for every word and restarts at
the first word of the session and, in a TREE session, of every period.
``STATUS.RUN`` reads 0 during a session. The first word after a session can
only come from the sample port, and every slot stays IDLE until the next
commit.

Limits
------

- A qualifier reports one event per word.
- A slot reports 2 markers per word.
- The sequencer takes 4 branches per word (see Steps per word).
- A self-test session runs 1 to 65,536 words.

Unit interfaces
---------------

The units exchange the types of ``lvt_pkg``. Every word carries a
``word_tag_t`` (valid, epoch). Cycles are those of the pipeline table. The
units of a slot restart their protocol state (hunting, no frame, levels clear)
on the slot's ``slot_restart_o`` and hold on ``slot_enable_o``, each delayed
from cycle 4 to the cycle in which it holds the word (see Slot controllers).

=================  ===============================================================  ===========  ==================================================================
Unit               Inputs                                                           Out cycle    Outputs
=================  ===============================================================  ===========  ==================================================================
``lvt_front``      ``sample_i``, ``sample_valid_i``, ``sample_ready_i``,            4            ``line_tag_o``, ``line_level_o[slot][line][pos]``,
                   ``epoch_i``, ``glitch_i[ch]``, ``slot_cfg_i[slot]``,                          ``line_edge_o[slot][line][pos]``
                   ``qual_cfg_i[q]``                                                7            ``qual_valid_o[q]``, ``qual_pos_o[q]``
``lvt_bitrec``     ``enable_i``, ``restart_i``, ``cfg_i``, ``tag_i``,               6            ``tag_o``, ``decision_o[lane]``, ``marker_o[2]``
                   ``level_i[line][pos]``, ``edge_i[line][pos]``
``lvt_dec_sync``,  ``enable_i``, ``restart_i``, ``cfg_i``, ``tag_i``,               6 (comb.)    ``lane_o[lane]``, ``marker_o[2]`` into ``lvt_fe_reg``
``lvt_dec_async``  ``decision_i[lane]``, ``marker_i[2]``
``lvt_fe_reg``     ``tag_i``, ``lane_i``, ``marker_i``                              7            ``tag_o``, ``lane_o``, ``marker_o``
``lvt_slot``       ``enable_i``, ``restart_i``, ``cfg_i``, ``tag_i``, ``level_i``,  7            ``fe_tag_o``, ``fe_lane_o[lane]``, ``fe_marker_o[2]``
                   ``edge_i``
``lvt_tree``       ``slot_enable_i``, ``slot_restart_i``,                           9            ``tag_o``, ``fire_o[cond][pos]``, ``source_o[cond][pos]``,
                   ``cmp_cfg_i[slot][cmp]``, ``cond_cfg_i[cond]``, ``tag_i``,                    ``field_o[cond][pos]``; ``cmp_event_o[slot][cmp][pos]``,
                   ``fe_lane_i[slot][lane]``, ``fe_marker_i[slot][2]``,             8            ``cmp_level_o[slot][cmp][pos]`` and ``cmp_state_o[slot][cmp]``
                   ``qual_valid_i``, ``qual_pos_i``                                              for the self-test
``lvt_seq``        ``commit_i``, ``disarm_i``, ``epoch_i``, ``single_shot_i``,      11           ``tag_o``, ``trigger_o``, ``trig_pos_o``, ``trig_state_o``,
                   ``branch_cfg_i``, ``counter_cfg_i``, ``timer_cfg_i``,                         ``trig_source_o``, ``trig_field_o``, ``rearm_o``, ``rearm_pos_o``,
                   ``holdoff_cfg_i``, ``slot_cfg_i``, ``cond_cfg_i``, ``tag_i``,                 ``arm_state_o``, ``state_o``, ``overrun_o``, ``slot_run_o[slot]``,
                   ``fire_i``, ``source_i``, ``field_i``, ``line_tag_i``,                        ``test_obs_o`` (the fold ``F``);
                   ``test_i``                                                       4 (comb.)    ``slot_enable_o[slot]``, ``slot_restart_o[slot]``
``lvt_stamp``      ``tag_i`` and the sequencer outputs, ``commit_i``,               12           ``trigger_o``, ``record_o``, ``trig_count_o``, ``last_record_o``,
                   ``disarm_i``, ``epoch_i``                                                     ``last_valid_o``, ``rearm_ts_o``, ``rearm_valid_o``,
                                                                                                 ``single_trigger_o``
``lvt_regs``       APB, status from ``lvt_seq`` and ``lvt_stamp``                   --           active configuration, ``epoch_o``, ``commit_o``, ``disarm_o``,
                                                                                                 ``single_shot_o``, ``irq_o``
=================  ===============================================================  ===========  ==================================================================

Self-test signals. ``lvt_bist`` holds the session controller, the
generators, the configuration loader with the deterministic masks, the record
MISR with its input word (``lvt_bist_record``) and the signature registers. The field-event register of each slot holds its own BILBO.

========================  ==============  ========================================================
Signal                    From, to        Meaning
========================  ==============  ========================================================
``bist_start``            regs, bist      accepted ``BIST_CTRL.START`` write, clock ``w``
``bist_session``,         regs, bist      ``BIST_CFG``, ``BIST_LEN`` and ``BIST_SEED``
``bist_length``,
``bist_seed``
``bist_busy``             bist, regs      from ``w + 1`` until the clock of ``bist_done``
``bist_done``             bist, regs      one clock, signatures are in their registers
``bist_sig_fe[s]``,       bist, regs      signature registers
``bist_sig_rec``
``bist_commit``           bist, regs      one clock: epoch change and ``commit_o`` without a shadow
                                          copy, before the first word of the session and of every
                                          TREE period, always while ``bist_busy``
``bist_end``              bist, regs      one clock with ``bist_done``: epoch change and
                                          ``disarm_o``
``test_word``             bist, front     cycle 0: the controller's word is valid; ``sample_i`` and
                                          ``sample_valid_i`` are ignored while ``bist_busy``
``test``                  bist, seq       session running: controllers in TEST, single shot off
``test_word`` delayed     top, stamp      cycle 11: the word at the stamp input is a session word
``line_*`` override       bist, slot      cycle 4: generator lines (SLOT session)
``fe_mode``, generator    bist, slot      cycle 7: BILBO mode, generator word (TREE session)
word, serial out
``qual_*`` override       bist, tree      cycle 7: qualifier events (TREE session)
test configuration        bist, top       comparators, conditions, branches, counters, timers,
                                          holdoff, selected at the tree and sequencer ports
``step_overrun``          seq, bist       cycle 11: the word would take more than 4 branches
``test_obs``              seq, bist       cycle 11: fold of the sequencer parts of ``O`` in 96
                                          bits, loaded while ``test`` is high
``cmp_event``,            tree, bist      cycle 8: comparator events and levels for the record MISR
``cmp_level``
``cmp_state``             tree, bist      cycle 8: ``CMP`` part of ``O``, folded in
                                          ``lvt_bist_record`` and delayed to cycle 11 there, with
                                          the delay loaded only in a TREE session
``fire``, ``source``,     tree, bist      cycle 9: condition outputs for the record MISR
``field``
========================  ==============  ========================================================

- ``commit_o`` and ``disarm_o`` are combinational pulses in the clock in which
  the ARM or DISARM write completes. The active configuration and ``epoch_o``
  change at the end of that clock.
- ``lvt_seq`` and ``lvt_stamp`` drop a word whose tag epoch differs from
  ``epoch_i``. ``lvt_stamp`` also drops the record and the re-arm loaded in a
  clock with ``commit_i`` or ``disarm_i``, and its ``commit_i`` is also high
  in the clock of an accepted ``BIST_CTRL.START`` write.
- The timestamp of a word is counted in ``lvt_stamp`` from the valid tags at its
  input, which see every accepted word exactly once and in order.
- ``decision_o`` and ``lane_o`` are in position order from lane 0, unused lanes
  last with ``valid`` low. Markers are in position order from marker 0.
