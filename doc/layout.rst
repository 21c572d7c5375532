Layout
======

We lay out the scoreboard (``dvr_chain``), one lane (``dvr_lane``) and the
cross-lane port (``dvr_xlane``) as separate blocks, each at the smallest
parameter set that the parameter checks of ``dvr_top`` accept. Each unit is
synthesized on its own, then placed and routed by the stock
OpenROAD-flow-scripts flow on ASAP7 from that netlist, and signed off at the
slow and the fast corner at 384 MHz. ``make pnr`` runs the three units in turn.
The tool commands are in ``tools/``.

Sizes
-----

A block past 40,000 cells goes through layout at reduced sizes or unit by
unit. The whole block is far past that even at its smallest legal size, so we
lay out units, and we take them at that size too.

=============================  ===============================  ===========
design                         parameters                       cells
=============================  ===============================  ===========
``dvr_top``, large build       as shipped                       1,507,405
``dvr_top``, units kept        smallest set                     96,494
``dvr_chain``                  smallest set                     60,805
``dvr_lane``                   smallest set                     31,854
``dvr_xlane``                  smallest set                     2,181
=============================  ===============================  ===========

The smallest set is VLEN 128, one lane, two banks, ELEN 64, three read ports,
one write port and eight undo words (``syn/pnr/dvr_pnr.f``). The counts are
those of synthesis at the slow corner before layout. The large build's figure
is from ``make synth SYNTH_KEEP=`` (flat), the whole top at the smallest set
from the units' share check of ``make pnr`` (units kept), and the units from
``make pnr``.

A lane keeps 4,096 bits of register storage in flops even at VLEN 128, and
the scoreboard's eight slots, their hazard checks and the write port stage
do not shrink with the parameters. With the three units kept, the top's own
logic is 369 of 96,494 cells, so the units cover the design. ``make pnr``
checks this first and fails if more than 5% of the top's cells lie outside
the units. The lane is laid out once, because every lane is the same.

The scoreboard is half again past the limit. No legal parameter makes it
smaller, because three read ports and one write port are already the
minimum and the slot count is fixed. We lay it out whole, because its
sub-units would time most of its paths in pieces.

Constraints
-----------

``syn/pnr/dvr_pnr.sdc`` holds the clock and the port budgets of the
specification (Port timing): a 2,604 ps clock with 50 ps of uncertainty,
inputs at most 651 ps after the edge, outputs valid 911 ps before the next
edge, and minimum delays of 50 ps on both. Every port gets a maximum and a
minimum delay.

Each unit is timed at its own ports with the block's budgets, the only ones
that the specification gives. A path that crosses from one unit into another
within the cycle is therefore timed in pieces, each against its own budget,
and never whole. The read request, for example, runs through the scoreboard
into the lane's arbiter and back to ``s_rd_ready``. The flat synthesis of the
large build (``make synth SYNTH_KEEP=``) times such paths end to end, and its
figures stand for them.

``rst_n`` is not timed before placement, because its fan-out is unbuffered
until then. From clock tree synthesis on, the layout gives it the budget of
the other inputs (``syn/pnr/reset_timing.tcl``), after the placement steps
have buffered it.

Flow settings
-------------

``syn/pnr/config.mk`` is the one configuration for all units, with the unit
name and its netlist given by the make call.

- Corners ``WC`` (SS, 0.63 V, 100 C) and ``BC`` (FF, 0.77 V, 25 C), with the
  RVT libraries of the platform. Setup and hold are checked at both.
- 45% core utilization and a placement density of 0.60.
- The platform's barred cells, tracks, power grid and RC rules, unchanged.
- After the final report, ``syn/pnr/signoff.tcl`` writes the worst setup and
  hold slack of each corner, the signal nets with two or more pins and those
  without wires, the instance count, and the count of violations that the
  router's design rule check finds on the final layout.

``syn/pnr/signoff.py`` reads those figures and fails on a missing or
unreadable figure, an unrouted net, a design rule violation or a negative
slack.

Results
-------

All figures are from one ``make pnr`` run on the RTL committed with these
notes, with the config as committed. Slacks are in picoseconds, after
extraction of the routed layout.

==================================  ===========  ===========  ===========
figure                              dvr_chain    dvr_lane     dvr_xlane
==================================  ===========  ===========  ===========
cells after synthesis               60,805       31,854       2,181
cells after layout                  73,922       44,606       3,416
signal nets, all routed             79,414       44,975       3,602
design rule violations              0            0            0
WC setup slack                      70.7         22.6         326.2
WC hold slack                       50.0         54.0         34.9
BC setup slack                      547.2        521.7        664.4
BC hold slack                       7.3          -0.9         2.0
synthesis time                      30 s         36 s         1 s
layout time                         453 s        271 s        75 s
==================================  ===========  ===========  ===========

Times are wall-clock times on three cores of a loaded machine. The whole
``make pnr``, with the check of the units' share (369 of 96,494 cells outside
the units), took about 20 minutes.

The lane misses its fast-corner hold by 0.9 ps, so ``make pnr`` fails. As a
second attempt we set ``HOLD_SLACK_MARGIN`` to 20 ps. The lane then closed
with 4.6 ps of fast-corner hold slack and the same other figures, but the
cross-lane port's fast-corner hold fell to -19.7 ps, so the config keeps no
margin and the miss is listed in the README.

The scoreboard has grown to 60,805 cells with the write port stages, half
again past the limit. It is still laid out whole, for the reason given above.

Equivalence
-----------

``make eq`` proves the routed netlist of each unit equal to its RTL at the
same parameters, after ``make pnr``. The check compares the netlist as written
by the final layout step, with fillers and taps left out, against a reference
that is read from the RTL without optimization, guided by the inner stages of
the unit's synthesis. Registers are not paired one to one, because layout
may copy or resize them.

Where the reference holds an x, a netlist value is accepted whatever it is.
This applies to the scoreboard alone, whose issue check reads ``room_ok`` by
a three-bit index over seven entries (``dvr_spec``). The index never reaches
the eighth entry, but the reference cannot tell.

=========  ========  ===========
unit       result    time
=========  ========  ===========
dvr_chain  equal     109 s
dvr_lane   equal     15 s
dvr_xlane  equal     2 s
=========  ========  ===========

Gate-level runs
---------------

``make gate`` synthesizes the small build flat and runs its netlist in the
team's simulator, from X, with the platform's functional cell models and no
timing checks.

- The top-level test ``random`` at seed 1, as ``tb/random/small/1`` runs it,
  but without the bound checkers, which reach into units that a flat netlist
  no longer has. The testbench itself uses the ports alone. The run printed
  the same CHECK and PERF lines as the RTL run of ``make test``.
- ``dv/gate/dvr_gate_reset_tb.sv`` holds every input at rest and ``rst_n`` low
  for four cycles. It asserts that every ready and valid output is low from
  the second edge of reset on, and that every output other than the read and
  cross-lane data is known in each of the 16 cycles after reset. The write
  port stage outputs are checked when the netlist has them.

===============================  ===================  ===========
run                              result               time
===============================  ===================  ===========
synthesis of the small build     170,421 cells        134 s
``random`` at seed 1             passes               27 s
reset from X                     passes               2 s
===============================  ===================  ===========

The times are on two threads. The rollback outputs ``m_rb_tag``,
``m_rb_fault`` and ``m_rb_vstart`` are reset, so every control output is
known after reset.
