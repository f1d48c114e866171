Implementation
==============

The block is built for IHP SG13G2 with the stock OpenROAD flow scripts at one
64 MHz clock (15.625 ns). The large build is synthesized and timed as a whole
but not laid out. The small build is laid out unit by unit, because the whole
small top has 137,567 cells after synthesis (``make synth-small``), far over
the 40,000 cells that one layout run may take.

Units and sizes
---------------

``make synth-small`` synthesizes the small build with ``syn/synth.tcl`` and
keeps each unit as its own level. The table gives its cells and the worst
setup slack of each unit's endpoints at the slow corner before placement,
from the run on this version's RTL. Bit recovery, the decoders and the
field-event register are given for both slots together, and ``lvt_slot`` is
the slot's own logic.

=============  =======  ==============  ======================
Unit           Cells    Area (µm²)      Setup slack, slow (ns)
=============  =======  ==============  ======================
lvt_front      5,051    69,789          11.401
lvt_bitrec     63,391   817,570         3.507
lvt_dec_async  3,617    39,070          8.541
lvt_dec_sync   2,087    21,570          9.284
lvt_fe_reg     1,556    23,468          7.606
lvt_slot       762      7,628           13.194
lvt_tree       14,953   172,517         8.122
lvt_seq        19,648   254,596         5.675
lvt_stamp      931      16,614          6.004
lvt_regs       11,947   250,145         9.258
lvt_bist       12,320   203,978         8.482
top glue       1,304    22,642          10.609
whole top      137,567  1,899,587       3.507
=============  =======  ==============  ======================

Setup is met at both corners (3.507 ns slow, 8.277 ns fast) and hold at
both (0.107 ns at the fast corner). The worst path is the bit recovery loop
of slot 1, from ``u_nco.mode_q[3]`` to a flop of the loop's origin register
through 38 cells. The restart path from the word tag of ``lvt_front`` through
the slot controllers into the bit recovery tables ends in a select at the end
of the candidate stage and of ``lvt_bitrec_line``. The DISARM that ends a
self-test session is registered in ``lvt_seq``. On an earlier version, a
query of OpenSTA from every APB input to every register of ``u_bitrec`` and ``u_slot`` found no
path, and it was not repeated here.

Every unit is laid out on its own with the small build's parameters, and
the glue of the top is laid out as ``lvt_top_ctrl``. The seven parts of
bit recovery of one slot have 48,762 cells in the flow's own synthesis, past
the 40,000 cells of one layout run, so the slot is laid out in parts (see
Layout flow).

Unit timing
-----------

``make synth-unit`` synthesizes and times each unit alone with the large
build's parameters (Yosys with the slang front end, IHP SG13G2 cells, OpenSTA
without placement, slow corner, 15.625 ns clock). Every unit must keep
1.56 ns of setup slack for wires. Every row is from one run of this
version's RTL and script. ``lvt_stamp`` has no row of its own.

=========================================================  =======  ======================
Unit                                                       Cells    Setup slack, slow (ns)
=========================================================  =======  ======================
lvt_slot (bit recovery, decoders, field-event register)    70,567   2.093
bit recovery inside one slot                               65,067   2.229
lvt_bitrec alone                                           65,344   2.342
lvt_seq                                                    107,904  2.022
lvt_tree                                                   64,199   4.501
lvt_bist                                                   25,925   5.819
lvt_regs                                                   22,110   9.017
lvt_front                                                  20,981   8.939
=========================================================  =======  ======================

Hold slack is at least 0.107 ns at the fast corner in every unit. The worst
path of ``lvt_slot`` runs from the configuration input ``cfg_i[125]``
through the restart of the asynchronous decoder into the field-event
register. Inside bit recovery the worst path is the loop, from
``u_nco.mode_q[3]`` to ``u_nco.point_q[7]`` through 64 cells.

Bit recovery meets the slack target but not its size. Each search step of
the loop works out every outcome (edge, early clamp, late clamp, nominal)
before the edge is classified. For each outcome it picks the next step's
search and hunt entries and sums the next step's bounds, so the
classification only selects, and the chain of steps holds one compare and one
select per step. The first step of a word starts from the registered state.
The candidate stage and ``lvt_bitrec_line`` let the slot restart select
between two precomputed cases at the end, because the restart arrives late
in the clock. The loop registers its own decisions, which the control block
joins with the registered synchronous ones. The figures of ``lvt_slot`` on the
way were these:

================================================  =========  ====================
Version of the loop                               ABC goal   Slack, slow (ns)
================================================  =========  ====================
one table pick, compare and sum per step          15.625 ns  -0.849
the same                                          14.063 ns  -0.179
next entries picked for every outcome             14.063 ns  0.761
bounds summed for every outcome as well           14.063 ns  1.039 (restart path 0.833)
restart selects at the end                        14.063 ns  0.975
decisions registered in the loop (this version)   12.500 ns  2.093 (bit recovery 2.229)
================================================  =========  ====================

A variant that also compared the far and the near view separately in the
first step gave 1.026 ns at the goal of 14.063 ns. It was not kept. Bit
recovery has 65,067 cells per slot, against 46,270 before the rebuild and the
20,000 that the rebuilt loop aimed at. The parallel outcomes account for the
growth.

``syn/synth.tcl`` gives ABC a delay goal of 80% of the period (12.5 ns).
ABC times no flop clock-to-output or setup, and after its own sizing its
delay came out 0.65 to 0.78 ns under that of OpenSTA on the same netlist of
``lvt_bitrec``. With the period less the 1.56 ns kept for wires as its goal,
ABC found that goal met and stopped sizing, and ``lvt_bitrec`` had 0.943 ns
in OpenSTA, on the RTL before the loop registered its decisions. On this
version's RTL a goal of 13.5 ns gave 1.535 ns, 12.8 ns gave 2.076 ns, and
12.5 ns gives the 2.342 ns of the table, each with under 0.2% more area. With the whole period as its goal ``lvt_slot`` had 0.67 ns less
slack than with 14.063 ns (first two rows above). The goal steers ABC only.
The check is still OpenSTA's slack against the 1.56 ns kept for wires. The
layout flow's own synthesis keeps the flow's target, which it takes from the
SDC clock.

The comparator area was not reduced. A version with per-weight tables of
``A`` and ``B`` was larger on an earlier version, with 67,077 cells against
63,480 for ``lvt_tree``.

Layout flow
-----------

``make pnr`` runs the flow once per unit from ``syn/config.mk`` and
``syn/pnr.sdc``, each in its own folder ``build/pnr/<unit>``. The unit is
named by ``PNR_UNIT`` (``front``, ``stamp``, ``regs``, ``tree``, ``seq``,
``bist``, one of the slot's parts below, or ``small`` for the whole top), and
the design is the module ``lvt_<unit>`` (``lvt_top_small`` for ``small``).
The sources are the small build's file list as it stands, and a unit takes
those of the small build's parameters that its own module declares. The make
that reads the sources prints them ahead of the synthesis log, for example
``Synthesis of lvt_bitrec_nco with parameters: SPC 8 DECISION_LANES 2``.
``make pnr-<unit>`` lays out one unit, and ``make pnr-report`` prints the
table of the finished ones.

``lvt_slot`` is over the 40,000 cells that one layout run may take (see
Results), and so is ``lvt_bitrec`` alone, whose seven parts have 48,762 cells
in the flow's synthesis. The slot is therefore laid out as
its sub-modules, and ``make pnr`` lists these twelve units in place of
``slot``. ``lvt_bitrec`` and ``lvt_slot`` hold no logic of their own, only
the wiring between their sub-modules, because their control and output
stages sit in ``lvt_bitrec_ctrl`` and ``lvt_slot_ctrl``. In the same way
``lvt_top`` holds only wiring, and its glue sits in ``lvt_top_ctrl``, which
is the unit ``top_ctrl``. The units of ``make pnr`` therefore hold every cell
of the small build. No module between ``lvt_bitrec`` and its sub-modules
groups them, and the RTL is laid out as written, so every sub-module is a
unit of its own. The cells below come from the flow's own ``synth`` target
run for each unit with this config.

===============  ===================  ======  =======================================
Unit             Module               Cells   Outputs
===============  ===================  ======  =======================================
``bitrec_cand``  ``lvt_bitrec_cand``  13,089  registered (search and hunt tables)
``bitrec_nco``   ``lvt_bitrec_nco``   20,088  registered (decisions, origin)
``bitrec_time``  ``lvt_bitrec_time``  6,123   registered
``bitrec_line``  ``lvt_bitrec_line``  4,476   combinational
``bitrec_wide``  ``lvt_bitrec_wide``  4,155   registered
``bitrec_i2c``   ``lvt_bitrec_i2c``   470     combinational
``bitrec_spi``   ``lvt_bitrec_spi``   361     combinational
``dec_async``    ``lvt_dec_async``    2,330   combinational
``dec_sync``     ``lvt_dec_sync``     1,381   combinational
``fe_reg``       ``lvt_fe_reg``       1,140   registered
``bitrec_ctrl``  ``lvt_bitrec_ctrl``  420     registered, with the loop's decisions ORed in
``slot_ctrl``    ``lvt_slot_ctrl``    404     combinational (decoder select)
===============  ===================  ======  =======================================

``lvt_bitrec`` passes only ``SPC`` and ``DECISION_LANES`` down, and
``lvt_bitrec_wide`` declares no parameter, so every part takes exactly the
values it has inside the small build. The seven parts of bit recovery add up
to 48,762 cells.

``lvt_bitrec_ctrl`` holds the mode decode, the stage 5 registers of the line
samples, the break marker and the output register with its mode select.
``lvt_slot_ctrl`` holds the line override, the two-clock enable and restart
pipeline of the decoders and the decoder select. ``lvt_top_ctrl`` (1,310
cells) holds the reset synchronizer, the sample-port ready register, the
slot control at the tree and the test-point multiplexers.

The candidate stage, the timing constants and the wide count register their
outputs, so the tables, constants and far points of the loop in
``lvt_bitrec_nco`` come from flops. The loop registers its own decisions,
zero in a word of another mode, and ``lvt_bitrec_ctrl`` ORs them with its
own output register, which takes the SPI and I2C decisions through the mode
select. The SPI and I2C decisions, the outputs of ``lvt_bitrec_line`` and the
restart of the loop are combinational. On these boundaries a
part is timed only against the budgets of the SDC below, which give each
side a fifth of the period.

The settings common to every unit are:

- slang front end, ``SYNTH_ARGS = -noabc`` so that adders keep the flow's
  Kogge-Stone structure, and a memory over 4,096 bits stops synthesis
- core utilization 40% with a square core placed 20 µm inside the die, and a
  placement density of 0.60. This keeps every core at the 100 µm or more
  that the power ring needs except that of ``bitrec_spi`` (93.6 x 90.7 µm),
  where the power grid step still ran with no warning
- ``lvt_seq`` only: core utilization 30% and a placement density of 0.45. At
  40% and 0.60 its incremental global routing after antenna repair stopped
  twice with GRT-0232 (routing congestion too high)
- ``bitrec_nco`` only: the same 30% and 0.45, because at 40% its incremental
  global routing stopped with GRT-0116 (congestion). Its repair after global
  routing aims for 0.3 ns of setup slack (``SETUP_SLACK_MARGIN``), because a
  run with the default aim of 0 ns left 0.016 ns there, which the parasitics
  of detailed routing could take. The check of the result is still slack
  against zero
- ``top_ctrl`` only: core utilization 3%, because its 3,481 pins did not fit
  the die of 40% (PPL-0024). ``slot_ctrl`` only: 15%, because the buffers on
  its 450 ports and their padding took 101% of a core at 40% (GPL-0301)
- ``bitrec_ctrl`` only: hold repair may insert buffers up to half of the
  instance count (``syn/pnr_hold.tcl``) instead of the resizer's default
  fifth. Nearly all of its 114 flops take unit inputs directly, and the
  default cap stopped the flow with RSZ-0060. The hold margin stays 0.2 ns
- the slow (1.08 V, 125 °C) and fast (1.32 V, -40 °C) corners, hold repaired
  with a margin of 0.2 ns
- one free site on each side of every cell in global and detailed placement
- a global routing reserve of 50% on Metal2, 30% on Metal3 and 10% on Metal4
  and Metal5 (``syn/pnr_fastroute.tcl``), where the platform reserves 5% on
  every layer
- fill cells only (``sg13g2_fill_1``, ``sg13g2_fill_2``), because the decap
  cells break rule M1.b of the kit's DRC deck
- ``PNR_JOBS`` flows at once with ``PNR_CORES`` threads each. By default
  each flow has two threads and there are half as many flows as the machine
  has cores (one flow below four cores)

After the final report the flow runs ``syn/pnr_corners.tcl``. With the
parasitics that the flow extracted, it writes the worst setup and hold slack
and their totals per corner, the count of routed and unrouted signal nets,
and the worst path of each kind and corner to ``6_corners.rpt``.
``syn/pnr_report.py`` reads that file, the router's metrics and the final DEF
of every unit and fails on a missing file or section, an unparsed line, a
router DRC violation, an unrouted net, negative slack at either corner, or a
unit over 40,000 cells.

The cell padding and the routing reserve were added after the first runs of
``lvt_regs`` and ``lvt_bist`` with one thread each. Global routing had no
overflow, but it put nearly all wire on Metal2 and Metal3 (38% of their
capacity used in ``lvt_regs``) and under 3% on Metal4 and Metal5. The cell
pins are on Metal1 and routing starts at Metal2, so every pin access via lands
on Metal2. The first pass of the detailed router then left the violations
below. In ``lvt_regs`` the second pass had cleared fewer than 3,000 of them
when both runs were stopped in detailed routing after 1.7 and 1.3 hours.

==============================  ==========  ==========
First detailed routing pass     lvt_regs    lvt_bist
==============================  ==========  ==========
Metal2 shorts                   13,721      4,837
Metal2 spacing                  9,068       5,760
Other layers and types          5,003       2,139
Total                           27,792      12,736
==============================  ==========  ==========

We read these as pin access conflicts on Metal2 rather than a lack of
tracks. The padding leaves room between neighbouring pins, and the reserve
moves long wires to Metal4 and Metal5. With both settings, global routing of
``lvt_regs`` used 14% and 11% of Metal4 and Metal5, its Metal2 demand fell
from 89,848 to 61,334 (in the global router's units), and the first detailed
pass left 9,988 violations. ``lvt_stamp`` and ``lvt_front`` had already passed
without either setting, and both pass with them in the run under Results.

Constraints
-----------

One SDC serves every unit and the top. Every input except ``clk_i`` comes
from a flop on the same clock and every output goes to one, so each side
gets a fifth of the period. No path is excepted.

=======================  ================  ================
Item                     Maximum           Minimum
=======================  ================  ================
Input delay              3.125 ns          0.1 ns
Output delay             3.125 ns          0.0 ns
Input drive              ``sg13g2_buf_4``  ``sg13g2_buf_4``
Output load              6 fF              6 fF
=======================  ================  ================

``rst_ni`` is timed as data. Inside the top each unit receives it from the
reset synchronizer flop, so its deassertion has a real recovery and removal
check, and at the top port it reaches only the synchronizer. The minimum
input delay ignores the clock insertion delay of the sending flop, so hold is
repaired with a pessimistic margin on every input path.

The unit budgets hold only where a unit boundary is registered. The small
build has combinational paths across units, for example from ``paddr_i``
through the commit and DISARM decode of ``lvt_regs`` and the slot enables of
``lvt_seq`` into ``lvt_bitrec``. Before placement that path has 3.503 ns of
setup slack at the slow corner in ``make synth-small``, and it is timed only
there.

Results
-------

The figures come from one plain ``make pnr`` of this version from a clean
checkout, on a machine with 8 cores, which ran 4 flows at once with 2 threads
each at nice 5, beside a 2-core CI run. The whole run took 173 minutes, and
``make pnr`` ended with PASS. Cells are counted after the flow's synthesis,
and placed cells, area and utilization in the final layout without fill
cells. Slack is in ns with the parasitics that the flow extracted. Threads
are those of the flow, and the RTL column gives the commit of the sources.

===========  ======  ======  ==========  =====  ===============  ==========  ==========  =========  =========  ===  ========  =======  =======  =======
Unit         Cells   Placed  Area (µm²)  Util.  Die (µm)         Setup slow  Setup fast  Hold slow  Hold fast  DRC  Unrouted  Minutes  Threads  RTL
===========  ======  ======  ==========  =====  ===============  ==========  ==========  =========  =========  ===  ========  =======  =======  =======
top_ctrl     1,310   5,228   50,827      0.06   992.8 x 992.8    4.905       7.597       0.408      0.226      0    0         10       2        66b47bd
lvt_stamp    1,035   1,329   21,791      0.49   253.9 x 253.9    9.318       11.255      0.436      0.191      0    0         8        2        66b47bd
lvt_front    6,131   6,434   86,808      0.43   490.4 x 490.4    8.301       10.826      0.464      0.192      0    0         36       2        66b47bd
lvt_regs     13,240  16,035  296,052     0.45   854.4 x 854.4    1.537       6.288       0.465      0.192      0    0         58       2        66b47bd
lvt_bist     13,554  16,786  257,425     0.47   783.4 x 783.4    1.592       8.191       0.461      0.185      0    0         58       2        66b47bd
lvt_tree     18,488  18,719  216,391     0.40   774.8 x 774.8    2.989       7.781       0.508      0.207      0    0         106      2        66b47bd
lvt_seq      22,019  24,376  322,847     0.34   1011.3 x 1011.3  0.129       6.760       0.470      0.193      0    0         97       2        66b47bd
bitrec_cand  13,089  14,676  197,946     0.43   716.9 x 716.9    0.943       8.037       0.461      0.191      0    0         60       2        66b47bd
bitrec_nco   20,088  22,646  236,024     0.32   894.6 x 894.6    0.519       7.803       0.477      0.198      0    0         103      2        66b47bd
bitrec_time  6,123   7,693   99,400      0.47   500.9 x 500.9    2.945       8.729       0.583      0.258      0    0         22       2        66b47bd
bitrec_line  4,476   4,374   48,136      0.40   388.2 x 388.2    3.337       7.697       0.434      0.201      0    0         19       2        66b47bd
bitrec_wide  4,155   4,674   50,923      0.44   383.3 x 383.3    1.370       8.181       0.467      0.194      0    0         20       2        66b47bd
bitrec_spi   361     422     4,006       0.47   134.1 x 134.1    5.710       7.926       0.455      0.229      0    0         4        2        66b47bd
bitrec_i2c   470     511     4,915       0.43   148.8 x 148.8    5.042       7.692       0.339      0.189      0    0         5        2        66b47bd
dec_async    2,330   2,290   24,663      0.41   288.2 x 288.2    2.087       6.500       0.419      0.200      0    0         13       2        66b47bd
dec_sync     1,381   1,446   14,582      0.43   227.6 x 227.6    2.715       6.762       0.444      0.200      0    0         10       2        66b47bd
fe_reg       1,140   1,800   22,243      0.61   234.8 x 234.8    8.979       11.098      0.465      0.226      0    0         8        2        66b47bd
bitrec_ctrl  420     986     15,695      0.74   188.4 x 188.4    8.062       8.831       0.432      0.193      0    0         4        2        66b47bd
slot_ctrl    404     878     7,537       0.26   213.7 x 213.7    7.066       8.468       0.446      0.243      0    0         3        2        66b47bd
===========  ======  ======  ==========  =====  ===============  ==========  ==========  =========  =========  ===  ========  =======  =======  =======

Every unit meets every target. The least setup slack is 0.129 ns in
``lvt_seq`` at the slow corner, and the least hold slack 0.185 ns in
``lvt_bist`` at the fast corner. Every unit whose RTL and settings did not
change since its last layout gave the same figures again. ``bitrec_time``
was placed without timing-driven global placement (see ``syn/config.mk``),
because the resizer of that step stopped with RSZ-2008 on a flop output of
wide fanout.

``bitrec_nco`` has 20,088 cells after the flow's synthesis (8,891 before the
outcomes were worked out in parallel). After the repair that follows global
routing it had 0.316 ns of setup slack at the slow corner, and the final
layout has 0.519 ns, on the path from ``far_i[12]`` into a flop of the loop.
The loop registers its own decisions, so no output of the unit is
combinational any more. Three earlier layouts of the loop did not pass:

=============================================  ================================================
Layout                                         Result
=============================================  ================================================
one outcome per step, 40%                      -2.101 ns at the slow corner, from ``far_i[10]``
outcomes in parallel, decisions                -0.396 ns after repair on ``decision_o[12]``,
unregistered, 40%                              then GRT-0116 (congestion) in global routing
decisions registered, 30%, repair aim 0 ns     0.016 ns after repair, from ``far_i[14]`` to
                                               ``pending_q[2]``. Stopped in detailed routing,
                                               not finished
decisions registered, 30%, repair aim 0.3 ns   0.519 ns, pass (this version)
=============================================  ================================================

In ``lvt_regs`` the worst setup path at the slow corner is the APB read from
``paddr_i[5]`` through the read multiplexer to ``prdata_o[23]``. It goes from
input to output, so it spends the budgets of both sides. The input paths of
every unit carry hold buffers for the pessimistic minimum input delay.

The first detailed routing of every unit converged in three to five passes.
In six units (``lvt_regs``, ``lvt_bist``, ``lvt_tree``, ``lvt_seq``,
``bitrec_nco`` and ``top_ctrl``) antenna repair followed, and the second
routing converged in two or three passes.

``lvt_seq`` is laid out in a larger core than the other units (see Layout
flow). At 40% utilization two runs on its RTL placed and routed globally with
0.125 ns of setup slack, and after antenna repair (136 diodes) the incremental
global routing stopped both times with GRT-0232. With 30% and a placement
density of 0.45 it passes with 0.129 ns of setup slack at the slow corner,
the same with four threads on an earlier run and with two in this one.

Synthesis of the large build
----------------------------

``make synth`` synthesizes and times the whole large build with
``syn/synth.tcl`` and ``syn/sta.tcl``, before placement, with no parasitics
and an ideal clock. Its run on this version's RTL took 55 minutes on a
machine shared with layout runs. It meets the target with 2.186 ns of setup
slack at the slow corner against the 1.56 ns kept for wires. The fast corner
has 8.290 ns of setup slack, and hold is met at both (0.107 ns at the fast
corner).

=============  =======  ==========  ======================
Unit           Cells    Area (µm²)  Setup slack, slow (ns)
=============  =======  ==========  ======================
lvt_bitrec     261,558  3,178,202   2.186
lvt_seq        109,507  1,277,339   3.067
lvt_tree       64,081   721,798     6.443
lvt_bist       26,048   425,901     5.854
lvt_regs       22,127   468,793     9.121
lvt_front      21,055   330,759     11.127
lvt_dec_async  9,988    104,669     5.311
lvt_dec_sync   5,473    55,462      8.023
lvt_fe_reg     4,248    63,746      4.480
lvt_slot       2,204    22,803      13.213
lvt_stamp      592      14,011      6.999
top glue       2,513    43,605      10.645
whole top      529,394  6,707,088   2.186
=============  =======  ==========  ======================

The bit recovery rows cover all four slots. The worst path runs from
``u_nco.mode_q[3]`` to ``u_nco.point_q[7]`` of slot 1 through 67 cells of
the loop, the same loop as in ``make synth-unit``. The DISARM and commit
path from ``penable_i`` that failed in an earlier version (-3.054 ns) is cut
by the registered stop. The earlier runs gave -3.054 ns (428,554 cells,
before the registered stop), -0.387 ns (the loop before the rebuild) and
0.804 ns (the rebuilt loop with ABC's goal at 14.063 ns).

Netlist simulation
------------------

``make gls`` simulates the whole small top in Icarus Verilog from the
flow's own synthesis (``PNR_UNIT=small``, synthesis only), with the kit's cell
models and ``-gno-specify``. The units were laid out separately and no
netlist of the whole top comes out of layout, so this is the closest netlist
to what was laid out: the same flow, configuration and constraints. The
netlist of this version's RTL has 288,048 cells, of which 138,063 are
``sg13g2_buf_1`` that the flow puts on pass-through wires between flattened
units and removes again at floorplan. Every flop starts unknown. Synthesis
takes about 10 minutes, and the Icarus build and run about 45 seconds.

The directed testbench ``dv/gls/tb_gls.sv`` computes every expected value
from its own stimulus and the specification:

- While reset is asserted, ``sample_ready_o``, ``pready_o``, ``trigger_o``
  and ``irq_o`` are 0. Every output (``sample_ready_o``, ``pready_o``,
  ``pslverr_o``, ``trigger_o``, ``irq_o``, ``record_o`` and ``prdata_o``) is
  checked for unknown bits in every clock from the first one on, in reset
  and after it.
- ``ID`` and ``BUILD0`` read their constants, and an unmapped address answers
  ``pslverr_o``.
- Slot 0 is set to UART 8N1 at 16 samples per bit on channel 0, comparator 0
  to mask-equal on ``UART_DATA`` 0x41 with mask 0xFF, condition 0 to that
  comparator, and branch 0 of state 0 to trigger on condition 0. ``ARM`` is
  written and ``STATUS`` shows ARMED.
- Three frames follow (0x41, 0x5A, 0x41), with a bubble in every 29th clock.
  Each 0x41 frame must give one record with the timestamp of its last data
  bit's decision sample, state 0, source 0 and field ``UART_DATA``, in the
  clock that the latency rule gives from the accepted words. 0x5A must give
  none.
- ``TRIG_COUNT``, ``LAST_TS_LO``, ``LAST_TS_HI``, ``LAST_INFO`` and
  ``STATUS`` read back the expected values, and ``irq_o`` stays low.
- The time holdoff is set to 8 samples (``SPC``) and ``ARM`` is written
  again. Nine frames follow whose start edges lie in the upper half of their
  words. At 16 samples per bit and sample point 8 every decision of such a
  frame falls at the start edge's position in the word after its bit start,
  so each is carried into that word at position 4 to 7. Four frames (0x41 at
  positions 4, 5, 6 and 7) are spaced apart, and five follow back to back at
  position 6 (0x41, 0x41, 0x96, 0x41, 0x41). Every 0x41 frame must give its
  record as above.
- The trigger history is read again, ``REARM_TS_LO`` and ``REARM_TS_HI`` must
  hold the last timestamp plus 8, and exactly 10 records must have left.

The run on this version's RTL passed with all 10 records in 483 clocks. On
the RTL of 9e8dce1, whose netlist sign-extends the carried bit-recovery
positions, frame 2 of the first arming (start edge at position
5) gave no record and no later frame gave one, so 1 of the 10 records left.
Two faults planted in copies of the netlist of 004cde7 were caught: the
timestamp's bit 0 of ``record_o`` tied to 0 (both records and ``LAST_TS_LO``
wrong), and the reset of the ``pready_o`` flop removed (unknown outputs and
``pready_o`` high in reset).

What was run
------------

========================  =======  ===========================================================
Run                       RTL      Result
========================  =======  ===========================================================
``make synth-small``      41fd2ab  137,567 cells, 3.507 ns setup slack, met
``make synth-unit``       41fd2ab  every unit meets 1.56 ns, the least 2.022 ns in ``lvt_seq``
``make synth``            41fd2ab  529,394 cells, 2.186 ns in ``lvt_bitrec``, met
``make pnr``              66b47bd  every one of the 19 units passes (table under Results)
``make gls``              41fd2ab  pass, 10 records in 483 clocks
========================  =======  ===========================================================

The RTL of 41fd2ab and 66b47bd is the same, and it is this version's. The synthesis runs used the ABC goal
of 80% of the period that this version's ``syn/synth.tcl`` gives, and the
layout the settings of this version's ``syn/config.mk``.

The following were not run:

- KLayout DRC and LVS of the layouts. The router's own DRC is the only
  physical check.
- A layout of the whole small top. Paths across units are timed only before
  placement, by ``make synth-small``.
