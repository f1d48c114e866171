Implementation
==============

The block is built for IHP SG13G2 with the stock OpenROAD flow scripts at one
64 MHz clock (15.625 ns). The large build is synthesized and timed as a whole
but not laid out. The small build is laid out unit by unit, because the whole
small top has 106,949 cells after synthesis (``make synth-small``) and every
unit on its own stays under the 40,000 cells that one layout run may take.

Layout flow
-----------

``make pnr`` runs the flow once per unit from ``syn/config.mk`` and
``syn/pnr.sdc``, each in its own folder ``build/pnr/<unit>``. The unit is
named by ``PNR_UNIT`` (``front``, ``slot``, ``tree``, ``seq``, ``stamp``,
``regs``, ``bist``, or ``small`` for the whole top), and the design is the
module ``lvt_<unit>``. The sources are the small build's file list as it
stands, and a unit takes those of the small build's parameters that its own
module declares. ``make pnr-<unit>`` lays out one unit, and ``make
pnr-report`` prints the table of the finished ones.

The settings common to every unit are:

- slang front end, ``SYNTH_ARGS = -noabc`` so that adders keep the flow's
  Kogge-Stone structure, no memory inference above 4,096 bits
- core utilization 40% with a square core placed 20 µm inside the die, which
  keeps the smallest unit's core well above the 100 µm that the power ring
  needs, and a placement density of 0.60
- the slow (1.08 V, 125 °C) and fast (1.32 V, -40 °C) corners, hold repaired
  with a margin of 0.2 ns
- fill cells only (``sg13g2_fill_1``, ``sg13g2_fill_2``), because the decap
  cells break rule M1.b of the kit's DRC deck
- ``PNR_JOBS`` flows at once (3 by default) with ``PNR_CORES`` threads each
  (1 by default)

After the final report the flow runs ``syn/pnr_corners.tcl``. With the
parasitics that the flow extracted, it writes the worst setup and hold slack
and their totals per corner, the count of routed and unrouted signal nets,
and the worst path of each kind and corner to ``6_corners.rpt``.
``syn/pnr_report.py`` reads that file, the router's metrics and the final DEF
of every unit and fails on a missing file or section, an unparsed line, a
router DRC violation, an unrouted net, negative slack at either corner, or a
unit over 40,000 cells.

Constraints
-----------

One SDC serves every unit and the top. Every input except ``clk_i`` comes
from a flop on the same clock and every output goes to one, so each side
gets a fifth of the period. No path is excepted.

=======================  ==========  ==========
Item                     Maximum     Minimum
=======================  ==========  ==========
Input delay              3.125 ns    0.1 ns
Output delay             3.125 ns    0.0 ns
Input drive              ``sg13g2_buf_4``
Output load              6 fF
=======================  ==========  ==========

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

RESULTS

Synthesis of the large build
----------------------------

SYNTH

Netlist simulation
------------------

GLS

Not run
-------

- KLayout DRC and LVS of the layouts. The router's own DRC is the only
  physical check.
- The top level glue of the small build (``lvt_top``, 1,299 cells, and
  ``lvt_rst_sync``) is not laid out, and no layout of the whole small top
  exists.
