# Dravite-VRF

Dravite-VRF is the 32-register vector register file of a lane-based RISC-V
Vector 1.0 unit that is fed speculatively by out-of-order cores. The datapath
is DLEN = 64 x LANES bits wide. Each lane keeps its slice of every register in
BANKS element-interleaved banks with one read and one write port, and has its
own read arbiter and write buffer. A central scoreboard orders every access by
program order at element-group granularity, so execution units chain on each
other's results group by group.

```
          issue  commit  kill           NR read, NW write, load, cross-lane ports
            |      |      |                          |
       +----v------v------v-----+                    |
       |       dvr_chain        |<-------------------+
       | 8 slots, RAW/WAR/WAW,  |   tag, operand, group
       | write port stages      |
       +----+--------------^----+
            | eligible,    | grants, accepts (lane 0)
            | bank, row    |
   +--------v------+  +----+----------+       +---------------+
   | dvr_lane 0    |  | dvr_lane 1    |  ...  | dvr_lane L-1  |
   |  dvr_rdarb    |  |               |       |               |
   |  dvr_wrbuf    |  |               |       |               |
   |  dvr_undo     |  |               |       |               |
   |  dvr_bank x B |  |               |       |               |
   +---------------+  +---------------+       +---------------+
        64 bits            64 bits                 64 bits
```

The design is described in `doc/design.rst`, and everything seen at the ports
is specified in `doc/interface.rst`. The block has no software-visible
registers, so there is no register header.

## Features

Every feature below is built and tested:

- 32 registers, VLEN 128 to 8,192, 1 to 16 lanes, 2 to 16 banks per lane,
  ELEN 32 or 64, 3 to 8 read ports and 1 to 4 write ports, undo depth 8 to
  256, checked at elaboration.
- A bank map with a per-register skew, so group J of v0, v8, v16 and v24 sit
  in four banks and register strides of 1, 2, 4 and 8 never fall in one bank.
- Issue checks for every RVV 1.0 vtype and EMUL rule, eight tags in flight,
  element-0 operands for reductions and scalar moves, and mask (EEW 1)
  operands.
- Segment operands for the load-store unit: a field count at issue
  (`s_iss_nf`, 1 to 8 fields) for the destination or vs3, with field f at
  register base + f x max(1, EMUL), groups numbered field by field, the gaps
  between the fields' bodies closed at issue, reservations, hazards and the
  fault rule over every field, vs3 read segment-first, and the issue errors
  of a segment operand that does not fit.
- Chaining at element-group granularity: RAW, WAR and WAW against older
  instructions, with a dependent read port request eligible in the cycle of
  its producer's acceptance pulse. A far cross-lane window is eligible a
  cycle later (see known issues).
- Per-bank read arbitration with age priority and a 2 x NR wait bound, a
  three-stage read path with a byte merge of queued writes, and data three
  cycles after grant. Ports that read one word for different operands in
  one cycle are granted together from one bank read. A read with a wrong
  group is granted as a read of its operand's next group and refused
  afterwards. The read events leave flops, a cycle after the cycle they
  count.
- A port stage at every write port (`dvr_wrport`): three pool entries and
  one kept for the oldest instruction with open destination groups, ready
  from flops, one write per cycle per port, every check from flops, an
  offer picked a cycle ahead into flops that only goes to a bank queue with
  room, and acceptance when the write enters its bank queue, two cycles
  after the handshake at the earliest, shown by a pulse with its tag and
  group. A write to a full queue holds back none of the port's writes to
  other banks. Write errors are reported from the stage.
- Per-bank write queues, byte enables under mask, tail and vstart (agnostic
  treated as undisturbed), and a load transfer buffer of eight groups whose
  returns leave as their hazards clear, one per bank per cycle, each bank's
  pick made a cycle ahead into flops. Entries are kept only for the loads
  that the issuer marks with `s_iss_ld`: three for the oldest open load, so
  it returns one group per cycle however full the buffer is, and one for
  every other.
- RAW readiness of every read operand computed a cycle ahead into flops.
- In-order commit, retire when committed and complete, and every protocol
  error reported with its code.
- Speculation: an undo log per lane (`dvr_undo`) with sub-logs on free
  bitmaps, reservations at issue with the issue held while a sub-log lacks
  room and ERR_UNDO for a destination that can never fit, a save of the old
  word on the first speculative write of each group in its write's bank
  cycle (a run of first writes to one bank goes at one per cycle), commit
  release, kill and fault rollback marked in one step, rollback done three
  cycles after the kill handshake, and a youngest-first restore drain ahead
  of the queued writes that skips a bank whose save was picked. Kill and
  commit are registered in the lanes, and a write or save of a killed tag
  inside that window is dropped or lands restore-pending. Issue resumes at
  rollback done, and instructions issued during the drain hold their reads
  and writes until it ends.
- The cross-lane port (`dvr_xlane`): a DLEN-bit window of an operand's
  register group from any element, bytes past the group as zero, any window
  at one per cycle through a request stage, responses six cycles after the
  handshake, two grants for a window whose two new groups share a bank, the
  byte funnel in its own stage, RAW on every group read and the operand held
  against younger writers until the request with last or a kill. Its ready
  comes from the operand lookup and flops.

## Builds

| build | VLEN | lanes | banks | ELEN | read ports | write ports | undo words per lane | bank storage |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| large | 4,096 | 8 | 8 | 64 | 8 | 4 | 128 | two 32 x 46 register-file macros per 32 x 64 bank |
| small | 256 | 2 | 4 | 64 | 5 | 2 | 32 | flops, 16 x 64 per bank |

The large build holds each 32 x 64 bank in two ASAP7 `fakeregfile_32x46`
register-file macros side by side, four bytes of the word in each, 128
macros in all. The small build keeps its 16 x 64 banks in flops, because a
16-deep bank would fill only half of a 32-deep pair, which the design review
did not count as a fit. The undo sub-logs (16 and 8 entries deep) are flops
in both builds. The RAM wrapper also uses the 64 x 64 and 128 x 64 macros
where a bank is 64 or a multiple of 128 rows deep, as in the 16-lane, VLEN
8,192, four-bank test point. The file lists are
`rtl/build_large.f` and `rtl/build_small.f`. The edge points used in testing
are `rtl/edge_lane1.f`, `rtl/edge_wide.f` and `rtl/edge_elen32.f`, and
`rtl/edge_narrow.f` (one lane, 16 banks, eight undo words) puts UNDO_DEPTH
below BANKS.

## Running

`make ci` is the test command, and `.ci/run` installs what it needs and calls
it. The targets are:

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the two builds, four edge points and the load-store unit's three lists |
| `make test` | the model self-test, every unit test and every top-level test in `dv/tb/tests.txt`, and the ISA simulator comparison; `make test SIM=verilator` runs the same tests in Verilator |
| `make elab` | synthesis lint of both builds and the load-store unit's lists: no latch, loop, undriven or multiply driven net |
| `make formal` | the SymbiYosys proof of the saved-entry invariant on the undo log and its cover run |
| `make mutants` | the committed mutant table, each mutant against its test, and the eqy proofs of the rows marked proved |
| `make coverage` | line, branch and functional coverage in Verilator over the runs of `dv/coverage/runs.txt`, against 90% and every bin |
| `make model` | the Murphi models of the rollback rules, the transfer buffer and the load-store unit's ordering (outside CI) |
| `make formal-order` | the ordering proof on the scoreboard by k-induction and its bounded check from reset (outside CI, see known issues) |
| `make synth` | synthesis of the large build at the ASAP7 slow corner with `syn/dvr_top.sdc` (outside CI) |
| `make pnr` | synthesis and layout of the scoreboard, one lane and the cross-lane port at the smallest legal sizes, signed off at both corners (outside CI) |
| `make eq` | equivalence of each routed unit with its RTL, after `make pnr` (outside CI) |
| `make gate` | the small build's netlist in the simulator: a top-level test, and control outputs known after a reset from X (outside CI) |
| `make mutants-draw` | draws new mutant rows, `DRAW_ARGS='--since REV --count N'` for lines new since a commit |

`make ci` runs lint, test, elab, formal, mutants and coverage in that order.
Tests and mutants run in the team's simulator, and coverage in Verilator.
The tool-specific commands and versions are in `tools/README.rst`.

## Measured results

The simulation figures come from `make test` at seed 1 (the first seed of
each run in `dv/tb/tests.txt`), on the run named in the last column, all
from one run of `make ci` on the tree that these notes describe.

| figure | target | large | small | run |
| --- | --- | --- | --- | --- |
| bank-conflict stalls of read requests, random mix | at most 15% | 7.2% | 8.8% | `tb/random/<build>/1` |
| FMA read ports granted in the cycles they request, chained vle32, vfmacc.vv, vse32 stream, LMUL 8, SEW 32, 20,000 cycles after warm-up | at least 90% (large) | 87.9% (missed) | 61.6% | `tb/chain_stream/<build>/1` |
| eligible read granted within 2 x NR cycles | always | asserted | asserted | every top-level run (bound checkers); `tb/xlane_bound/elen32/1` against a full-rate gather |
| dependent read granted within one cycle of its producer's write being accepted, unless an older request holds the bank | always | asserted for the read ports | asserted for the read ports | every top-level run (`dvr_chaining_chk`); far cross-lane windows miss it by one cycle (known issues) |
| dependent reads granted in their first eligible cycle, random mix | | 84% | 83% | `tb/random/<build>/1` |
| rollback done after the kill handshake | | 3 cycles | 3 cycles | every top-level run with a kill (`PERF rollback` lines) |
| rollback finished (last restore write) within live entries / BANKS + 6 cycles of the kill, restores spread over the banks | always | 11 cycles against 14 (64 entries) | 7 against 10 (16 entries) | `tb/rollback_spread/<build>/1` |
| the same, restores crowded into one bank | always | missed: 8 cycles against 6.625 (five restores), 11 against 7 (eight) | missed: 8 against 7.25, 11 against 8 | `tb/rollback_bound/<build>/1` (listed) |
| issue ready again after a kill with eight restores in one sub-log | no target | 4 cycles | 6 cycles | `tb/crowded_rollback/<build>/1` |
| cross-lane gather at random indices of a written operand | one window per cycle | 556 windows in 556 cycles | 1,352 in 1,352 | `tb/xlane_gather_rate/<build>/1` |
| first speculative writes to one bank, with their closing writes | one per cycle | 32 in 32 cycles a round | 16 in 16 cycles a round | `tb/save_rate/<build>/1` |
| writes of one write port, no hazards | one per cycle | asserted | asserted | `tb/wrport_stream/<build>/1` |

The conflict rate is the sum of the conflict pulses over the sum of grant and
conflict pulses. `tb/random` issues 1,500 instructions at the large build and
5,000 at the small one, ALU, FMA, mask, widening, narrowing, reduction and
scalar-move operations with 16% loads and 15% stores, at random SEW, LMUL and
vl (EMUL 1/8 to 8, a tenth of the loads and stores below EMUL 8 as segments),
on random bases that are a multiple of the EMUL, redrawn while a destination
overlaps a source unless it is an element-0 destination or one updated in
place. The FMA unit reads on three ports (NR - 2 below five), the store unit
on the last, the other units on the rest, loads return through the load port,
and the cross-lane port is not used. At the edge points the mix gives 15.6%
(one lane, two banks), 18.0% (16 lanes, four banks, eight read ports) and 5.2%
(ELEN 32, three read ports).
Register strides of 1, 2 and 4 read on all eight ports of the large build
give no conflict, and a stride of 8 gives 15.8%
(`tb/stride_conflict/large/1`). At one lane the gather takes 1,390 windows
in 1,450 cycles, because 61 windows need two groups of one bank
(`tb/xlane_gather_rate/lane1/1`).

### The chained stream

Each iteration of the stream loads v0 or v8, alternating between the two
from one iteration to the next, accumulates v24 times the loaded group into
v16 with vfmacc.vv, and stores v16. The FMA's read ports thus read v24
(vs1), the loaded group (vs2) and the accumulator v16 (vs3).

At the large build the FMA read ports are granted in 50,588 of the 57,561
cycles they request (87.9%, `tb/chain_stream/large/1`, which prints the
breakdown). The ports for the loaded operand and the accumulator always have
a read queued, so the figure follows the stream's throughput, and that is
bound by the load port at one return per cycle. The release gave 84.8%.
Three changes were made for it and each was measured alone on its own tree:
shared bank reads (86.2%), transfer-buffer entries kept for loads only
(86.7%, with the nominee picked a cycle ahead), and the port stage offer
from flops (85.6%). The 6,973 ungranted requesting cycles of the merged
tree are:

- RAW on the loaded operand (2,929 cycles). The return the FMA needs is
  mostly due at the load unit, which offers another ready tag's return,
  because it picks among them at random. This is the stream's, not the
  block's.
- RAW on the accumulator (3,039). On the shared-read tree 1,341 of 3,468
  such cycles waited for the closing second half of a split FMA result,
  which the testbench's FMA unit sends one to three cycles after the first
  half and queues behind later results on its one write port, with write
  port 0 ready in all but 4 of them. This is the cause of the 628 cycles
  that the release left untraced. The rest wait for the acceptance of the
  producer's write, two cycles after its handshake.
- Bank conflicts (1,005), lost to older reads of other words or to a lower
  port at equal age, none to a save or the cross-lane port. The store and
  the next FMA no longer lose the accumulator group to each other, which
  cost 1,336 cycles in the release.

The load port refused 454 offers (760 in the release), each of a tag that
the buffer did not take that cycle.

### Synthesis and timing

`make synth SYNTH_KEEP=` synthesizes the large build flat at the ASAP7 slow
corner against `syn/dvr_top.sdc`: a 2,604 ps clock (384 MHz) with 50 ps of
uncertainty, inputs arriving within 25% of the period and outputs valid 35%
of the period before the next edge, the port budgets of the interface
specification. The small build meets the clock with 16.6 ps to spare. The
large build misses it by 83.9 ps on 31 endpoints.

| figure (`make synth SYNTH_KEEP=`) | large build | small build (`SYNTH_LIST=rtl/build_small.f`) | large build, release |
| --- | --- | --- | --- |
| worst slack | -83.9 ps | +16.6 ps | -378.5 ps |
| total negative slack | -1.1 ns | 0 | -851.1 ns |
| failing endpoints | 31 | 0 | 13,746 |
| cells | 927,397 | 181,931 | 1,507,405 |
| registers, macros not counted | 153,648 | 26,024 | 279,903 |
| register-file macros | 128 | 0 | 0 |
| area, macros included | 135,133.9 um2 | 24,478.4 um2 | 210,999.6 um2 |
| layout estimate | clock missed by 195 ps | clock met with 41 ps to spare | clock missed by 296 ps |

The macros took 2,048 flops out of each of the large build's 64 banks. No
failing path starts or ends at a macro pin: the read from a macro through
the byte merge into the port alignment flop has +2,014.1 ps, and the writes
into the macros +773.3 ps.

The paths that failed in the release, and where they are now:

| path | release | now |
| --- | --- | --- |
| transfer buffer into the cross-lane written flag | -378.5 ps | gone: the flag comes from the slot flops, +815.9 ps into it |
| transfer buffer into a bank write queue | -322.7 ps | gone: each bank's nominee is picked a cycle ahead, the queue path +653.9 ps |
| issue request into the cross-lane written flag | -216.7 ps | gone with the first |
| kill and commit flops into the write queues | -189.6 ps | +917.0 ps |
| cross-lane request to `s_xl_ready` | -43.6 ps | +130.3 ps |
| read request to `s_rd_ready` | -16.6 ps | -83.9 ps |
| queue pointer to a performance event | -16.5 ps | gone: the read events leave flops |
| write port stage into the read readiness flops | -119.5 ps (hidden in the release) | gone: the offer is picked a cycle ahead, and no readiness flop fails |

The endpoint groups that fail in the large build:

| path | slack | endpoints |
| --- | --- | --- |
| read request to `s_rd_ready` (`s_rd_tag`) | -83.9 ps | 8 |
| issue request into the RAW readiness flops (`s_iss_vl` to `op_ready_reg`) | -74.1 ps | 9 |
| issue request into the closed bitmap (`s_iss_vsew` to `closed_reg`) | -61.6 ps | 13 |
| issue request into the reservation count (`s_iss_vl` to `reserve_need_reg`) | -0.8 ps | 1 |

Every failing path starts at an input. The issue paths carry the body of
the destination and operands, from vl, vstart and the element widths, into
flops of the expected slot.

The signals between units that do not leave a flop are tabled, with their
launch, capture and share of the period and the slack of this run, in
`doc/design.rst` (Paths that do not start at a flop).

### Layout

The block is far past the 40,000 cells at which layout goes unit by unit, even
at its smallest legal size (86,184 cells at VLEN 128, one lane, two banks,
three read ports, one write port and eight undo words). `make pnr` therefore
synthesizes and lays out the scoreboard, one lane and the cross-lane port at
that size, from one config and SDC (`syn/pnr/`), under the stock
OpenROAD-flow-scripts flow at the slow (WC) and fast (BC) corners at 384 MHz,
with the port budgets of the specification as maximum and minimum delays on
every port, and hold repaired to 10 ps past zero, twice after the clock
tree. An output's minimum delay
is -50 ps, so every output holds its value at least 100 ps after the edge
with the uncertainty, and a path from one unit's flops into another is
hold-checked at the sending unit's output. At this size the lane's two
32 x 64 banks are four `fakeregfile_32x46` macros. The units hold all but
0.5% of the top's cells. The reasons and settings are in `doc/layout.rst`.

| figure (`make pnr`) | dvr_chain | dvr_lane | dvr_xlane |
| --- | --- | --- | --- |
| cells, synthesized / laid out | 67,432 / 83,015 | 15,696 / 25,084 | 1,979 / 3,268 |
| signal nets, unrouted | 89,225, 0 | 25,604, 0 | 3,457, 0 |
| router DRC violations | 0 | 0 | 0 |
| WC setup / hold slack | +21.8 / +78.9 ps | +105.0 / +47.8 ps | +338.6 / +34.6 ps |
| BC setup / hold slack | +526.1 / +10.4 ps | +557.6 / +9.4 ps | +680.6 / +8.9 ps |
| sign-off | met | met | met |

`make eq` proves each routed unit equal to its RTL (all three exit 0, the
lane's macros compared at their pins). `make gate` synthesizes the small
build (181,931 cells), runs `random` at seed 1 on its netlist with the
testbench's file list less the bound checkers and cover module (passes, with
the same CHECK lines as the RTL run), and asserts that every control output
is known after a reset from X (passes).

## Verification

Units with their own testbench are dvr_map, dvr_body, dvr_ram, dvr_rdarb,
dvr_wrbuf, dvr_ready, dvr_undo, dvr_xlane, dvr_wrport and dvr_chain (with
dvr_slots and dvr_spec). The top-level testbench (`dv/tb/`) was written from
the specification without reading the RTL. It drives behavioural ALU, FMA,
mask, widening, reduction, load (segment loads included) and store units
with random latency and backpressure, and a scalar-core model that issues
and commits. A C reference model (`dv/model/`) over DPI holds the
architectural registers and checks every read response against program
order. Bound checkers in `dv/checkers/` assert handshakes, arbitration
priority and bounds, queue, stage and buffer invariants, and that all lanes
agree.

Spike is not served by the package registries here, so the model's merge,
vstart, fault-only-first and segment rules are compared with the nearest
served ISA simulator, QEMU's user-mode emulator with the V extension, on
small RVV programs in `dv/tests/cases/isa/` (`dv/isa/run.sh`, part of
`make test`, 112 runs).

`make formal` proves the third invariant of the requirements (each
speculatively overwritten group holds exactly one saved entry until it is
committed or restored) by k-induction on the undo log at one lane, two
banks and four registers, with the rest of the block as free inputs under
the specification's rules, faults of segment destinations included. The second invariant (no read sees a group before
its producer's write or after a younger writer's write) is checked on the
scoreboard by `make formal-order`, by k-induction over ten auxiliary
invariants, and is not proved: the induction step stays undecided, and the
bounded check holds it for the first five cycles from reset (see known
issues). The same properties and invariants run as concurrent assertions in
every top-level simulation (`dv/checkers/dvr_formal_props.sv`).

`make coverage` runs the 183 top-level runs of `dv/coverage/runs.txt`, at all
six builds, in Verilator and merges their data. Over the register file's RTL
it counted 404 of 412 lines (98.1%) and 395 of 408 branches (96.8%), all six
cover properties of the checkers, and 113 of the 114 bins of the
covergroups in `dv/tb/dvr_cov.sv`. The missed bin is excluded with its
reason in `dv/coverage/exclusions.txt` (see known issues). Verilator
counts no point for continuous assignments, so `dvr_bank.v` has no figure.
The load-store unit's units run only in their unit tests, which coverage
does not take. The run took 23.4 minutes on an otherwise idle eight-core
machine.

The design review findings and the tests that cover them are in
`doc/design_review.rst`.

Checks that are waived, excluded or not run:

- The mutant table has 50 rows. 46 are killed by their tests, m03
  and m55 are proved equivalent by eqy at six builds, and m10 and m48 in
  `dvr_chain` are waived as equivalent, each with its reason in the table
  and no proof by a tool. The
  thirteen rows of the draw on the lines new since the release whose lines
  remain, and six rows that had left while their lines were still in the
  design, came back to the table (`doc/verification.rst`, Mutants).
- Coverage leaves out the constant functions of `dvr_spec.v`, which run only
  at elaboration (`dv/coverage/exclusions.txt`). The bin of a read that
  merges several queued writes, excluded in the release, is now hit by
  `tb/cov_merge/small/1`. The runs it leaves out are named with their
  reasons in `dv/coverage/runs.txt`.
- `make formal-order` is outside CI, because its induction did not close
  in the time CI allows. `make formal-top` was removed, since none of its
  tasks closed on the connected design and the ordering tasks now run on
  the scoreboard (`doc/verification.rst`, Formal proofs).
- `make model` was run for every model on the rules of this tree before the
  last merges. The pipeline and message models were not changed by them.
- `make test SIM=verilator` was not run in full. Coverage runs its
  top-level runs in Verilator.

## Load-store unit

The load-store unit (`dvr_lsu`) is the first companion block, usable alone
and joined to the register file's load port and three of its read ports. It
is under way. Its specification is `doc/lsu.rst`, its shared codes
`rtl/dvr_lsu_defs.vh`, and its file lists `rtl/lsu_large.f`,
`rtl/lsu_small.f` and `rtl/lsu_lane1.f`. What exists:

- The ordering, commit, kill and fault rules, model-checked in Murphi
  (`dv/murphi/lsu_order.m`, in `make model`) with two loads and two stores
  in either pipe order, two beats, early commit, probes, merges and writes
  in flight. The three clean parts explore 2.07, 1.32 and 2.17 million
  states, and each of the eight rules turned back gives its counterexample,
  kept as a directed case in `dv/tests/cases/lsu/`. The review rows L1 to
  L5 are in `doc/design_review.rst`.
- The decode stage (`dvr_lsu_decode`): every RVV 1.0 vector load and store
  encoding, EEW, EMUL, evl and nf, and the error causes. Its unit test checks
  60,200 descriptors at each of four builds against a decode written in the
  testbench (`unit/lsu_decode/<build>`).
- The descriptor queue (`dvr_lsu_iq`): eight entries, address ranges from a
  pipelined multiply, in-order dispatch to both pipes in one cycle, commit,
  early store commit and the committed-store-pending status, kill, fault and
  one done report per instruction. Its unit test runs 40,000 cycles at each
  of three builds with a reset in mid-traffic against a reference in the
  testbench (`unit/lsu_iq/<build>`), with a bound checker.

The pipes, the store queue, the write-combining buffer, the LSU top, its
testbench, the system test with the register file and the rate targets are
not built yet. The lists are linted and read by synthesis lint at
`dvr_lsu_iq`, the top the unit has so far.

## Known issues

Each line is a missed target, a check that is not met, or a test listed in
`dv/known_issues.txt`. None is a known data corruption or hang.

- The large build misses 384 MHz at the slow corner in flat synthesis
  (`make synth SYNTH_KEEP=`) by 83.9 ps on 31 endpoints, all of them on
  paths from the read and issue inputs. The failing paths are listed
  under Synthesis and timing.
- The chained-stream target is missed: the FMA read ports are granted in
  87.9% of the cycles they request at the large build, against at least 90%
  (`tb/chain_stream/large/1`, listed), for the causes given above.
- A far cross-lane window is eligible in the cycle after its producer's
  acceptance pulse, one cycle after a read port request, because its
  written flag comes from the slot flops. A gather of a just-written group
  is therefore granted two cycles after the write was accepted, past the
  chaining rule of the requirements, which `dvr_chaining_chk` checks for
  the read ports only (design review C1).
- The ordering invariant is not proved. In two attempts the induction step
  of `make formal-order` stayed undecided (20 minutes, and 37 minutes),
  and its bounded check holds the invariant for the first five cycles from
  reset. It runs outside CI. Its auxiliary invariants on bodies,
  destinations and the watched operand are stated for slots of one field,
  as the proof runs, so simulations do not check them on segment slots.
- After a fault, the faulting tag's slot is freed while its kept load
  returns can still be written. The ordering properties do not watch a slot
  that is no longer in flight, so such a return overwriting a word that an
  older reader still needs would not be flagged. No run has shown it.
- `tb/fault_lmul8/lane1/1` cannot run its scenario, because at one lane and
  two banks the LMUL 8 bound is the whole sub-log, so no vl lets the LMUL 8
  FMA issue behind the uncommitted load and compare. It runs at the small
  and large builds.
- `tb/log_full` cannot produce ERR_UNDO at the small and ELEN 32 builds,
  because no destination there needs more entries than a sub-log holds. It
  runs at the narrow build (one lane, 16 banks, eight undo words).
- The random mix stalls more than 15% of read requests on bank conflicts at
  two edge points: 15.6% at one lane with two banks and 18.0% at 16 lanes
  with four banks and eight read ports (`tb/random/lane1/1`,
  `tb/random/wide/1`). The shipped builds stay under it. Two banks, or four
  banks for eight ports, leave few banks per port.
- The rollback target is missed when the restores crowd one bank. A rollback
  finishes with its last restore write, and a bank takes one restore per
  cycle from the fourth cycle after the kill, so N restores in one bank end
  N + 3 cycles after it, against live entries / BANKS + 6. Five restores in
  one bank end after 8 cycles against 7.25 (small) and 6.625 (large), eight
  after 11 against 8 and 7 (`tb/rollback_bound/<build>/1`, listed, and
  `tb/crowded_rollback`), and `tb/save_rate/large/1` ends after 19 against
  14. Restores spread over the banks meet it with 3 cycles to spare
  (`tb/rollback_spread`). Eight restores of one word also take eight
  cycles, although only the oldest value stays.
- A port stage offers a write only while its bank queue held at most two
  writes, so the last place of a queue goes only to a load return. A
  stream of younger load returns that keeps a queue at three writes holds
  back the ports' writes to that bank, older ones included. No run has
  shown it.
- A cross-lane operand at a fractional EMUL holds younger writers of its
  whole register, not only of its group. A segment vs3 holds younger writers
  of the whole operand, not field by field.
- No test has a cross-lane read of a register that an older segment
  destination writes.
- One covergroup bin is excluded because no run hits it: a write offer
  refused at a full queue, which the room rule of the port stages removed.
- The Murphi pipeline model was cut into two parts to stay inside five
  minutes, and what each leaves out is in `doc/verification.rst`.
- The ISA simulator comparison runs at VLEN 256 and 128 only.
- The descriptor queue of the load-store unit misses 384 MHz by 57 ps on
  its range multiply in a synthesis of the unit alone at the large build,
  run by hand with the synthesis script, since `make synth` takes only
  `dvr_top`. The reference models of its decode and queue tests were
  written by the designer of the units, from the specification.
