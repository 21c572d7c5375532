Layout
======

We lay out the scoreboard (``dvr_chain``), one lane (``dvr_lane``) and the
cross-lane port (``dvr_xlane``) as separate blocks, each at the smallest
parameter set that the parameter checks of ``dvr_top`` accept. Each unit is
synthesized on its own, then placed and routed by the stock
OpenROAD-flow-scripts flow on ASAP7 from that netlist, and signed off at the
slow and the fast corner at 384 MHz. The lane's banks are register-file
macros, four of them at this size. ``make pnr`` runs the three units in turn.
The tool commands are in ``tools/``.

Sizes
-----

A block past 40,000 cells goes through layout at reduced sizes or unit by
unit. The whole block is far past that even at its smallest legal size, so we
lay out units, and we take them at that size too.

=============================  ===============================  ===========
design                         parameters                       cells
=============================  ===============================  ===========
``dvr_top``, large build       as shipped                       927,397
``dvr_top``, units kept        smallest set                     86,184
``dvr_chain``                  smallest set                     67,432
``dvr_lane``                   smallest set                     15,696
``dvr_xlane``                  smallest set                     1,979
=============================  ===============================  ===========

The smallest set is VLEN 128, one lane, two banks, ELEN 64, three read ports,
one write port and eight undo words (``syn/pnr/dvr_pnr.f``). The counts are
those of synthesis at the slow corner before layout, and a macro counts as
one cell. The large build's figure is from ``make synth SYNTH_KEEP=``
(flat), the whole top at the smallest set from the units' share check of
``make pnr`` (units kept), and the units from ``make pnr``.

At the smallest set each of the lane's two banks is 32 x 64, which the RAM
wrapper maps to a pair of fakeregfile_32x46 macros, so the lane holds four
macros. Its undo log, arbiter and write queues stay in flops. The
scoreboard's eight slots, their hazard checks and the write port stage do
not shrink with the parameters. With the three units kept, the top's own
logic is 402 of 81,941 cells, so the units cover the design. ``make pnr``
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
inputs at most 651 ps after the edge, and outputs valid 911 ps before the
next edge. Every port gets a maximum and a minimum delay.

Both sides of a port hold their data at least 50 ps after the edge, and the
two minimum delays differ in sign for it:

- An input has a minimum delay of +50 ps, the earliest change that the
  requester's flops make after the edge.
- An output has a minimum delay of -50 ps, because the minimum delay of an
  output is the negative of the hold that the receiver needs. With the
  uncertainty, an output must not change within 100 ps of the edge at
  either corner.

The output check is what covers a flop-to-flop path from one unit into
another, such as the offer flops of a write port stage in the scoreboard
into a lane's write queue. The receiving unit's input check assumes the
50 ps that the sending unit's output check guarantees. A path from an input
straight to an output must take at least 50 ps at the fast corner.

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
- The LEF and Liberty views of fakeregfile_32x46 from the platform, read for
  every unit. The Liberty view has a single corner (218 ps from clock to
  read data, 50 ps of setup and hold), so it times the macros at both
  corners. No placement file is given, so the flow's macro placer places
  them, with a 2 um halo, and the platform's power grid connects them on M4
  and M5.
- The platform's barred cells, tracks, power grid and RC rules, unchanged.
- After clock tree synthesis and its repair, ``syn/pnr/hold_repair.tcl``
  repairs hold again with a budget of up to half the cells in buffers.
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
notes, with the constraints and the config as committed. Slacks are in
picoseconds, after extraction of the routed layout.

==================================  ===========  ===========  ===========
figure                              dvr_chain    dvr_lane     dvr_xlane
==================================  ===========  ===========  ===========
cells after synthesis               67,432       15,696       1,979
cells after layout                  83,015       25,084       3,268
signal nets, all routed             89,225       25,604       3,457
design rule violations              0            0            0
WC setup slack                      21.8         105.0        338.6
WC hold slack                       78.9         47.8         34.6
BC setup slack                      526.1        557.6        680.6
BC hold slack                       10.4         9.4          8.9
synthesis time                      32 s         7 s          1 s
layout time                         302 s        112 s        57 s
==================================  ===========  ===========  ===========

Times are wall-clock times on four cores of a loaded machine. The check of
the units' share took 41 s.

Every unit signs off at both corners. Hold is repaired to 10 ps past zero
(``HOLD_SLACK_MARGIN`` in ``syn/pnr/config.mk``) after clock tree synthesis
and again after global routing, and detailed routing takes a few
picoseconds of that back. With no margin the lane missed its fast-corner
hold by 0.9 ps, and with a margin of 20 ps the repair of the cross-lane port
stopped at its buffer limit with -19.7 ps. The lane's inputs arrive 50 ps
after the ideal edge while its own clock tree adds about 200 ps, so most of
its input paths need hold buffers. The repair after the clock tree may
insert buffers for a fifth of the cells, at which the lane stopped with
2,728 endpoints to pad and then signed off at -85.0 ps (WC) and -66.0 ps
(BC) hold. ``syn/pnr/hold_repair.tcl`` therefore repairs hold once more
after the clock tree, with up to half the cells in buffers, and the repair
after global routing completes it.

The worst fast-corner hold ends are these:

- in the cross-lane port, its bank row outputs (``xl_row``), against the
  output minimum delay,
- in the lane, a read register of an undo sub-log,
- in the scoreboard, a slot register of the segment state.

The scoreboard has grown to 67,432 cells with the write port stages, well
past the limit. It is still laid out whole, for the reason given above.

Equivalence
-----------

``make eq`` proves the routed netlist of each unit equal to its RTL at the
same parameters, after ``make pnr``. The check compares the netlist as written
by the final layout step, with fillers and taps left out, against a reference
that is read from the RTL without optimization, guided by the inner stages of
the unit's synthesis. Registers are not paired one to one, because layout
may copy or resize them.

The reference of every unit now holds no x, so no netlist value is taken as
don't care. The issue check of the scoreboard decodes its ready flags over
all sixteen values of its index (``dvr_spec``), where it read seven flags by
a three-bit index before. The lane's four macros are cells in both netlists
and are compared at their pins.

The results below are from ``make eq`` on the layouts of the Results
section, on four threads.

=========  ========  ===========
unit       result    time
=========  ========  ===========
dvr_chain  equal     82 s
dvr_lane   equal     7 s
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
  the same CHECK lines as the RTL run of ``make test``. Its PERF lines come
  from the bound checkers and are not printed.
- ``dv/gate/dvr_gate_reset_tb.sv`` holds every input at rest and ``rst_n`` low
  for four cycles. It asserts that every ready and valid output is low from
  the second edge of reset on, and that every output other than the read and
  cross-lane data is known in each of the 16 cycles after reset. The write
  port stage outputs are checked when the netlist has them.

===============================  ===================  ===========
run                              result               time
===============================  ===================  ===========
synthesis of the small build     181,931 cells        108 s
``random`` at seed 1             passes               31 s
reset from X                     passes               2 s
===============================  ===================  ===========

The times are on two threads. The rollback outputs ``m_rb_tag``,
``m_rb_fault`` and ``m_rb_vstart`` are reset, so every control output is
known after reset.
