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

Release 1.0 contains every feature below, built and tested:

- 32 registers, VLEN 128 to 8,192, 1 to 16 lanes, 2 to 16 banks per lane,
  ELEN 32 or 64, 3 to 8 read ports and 1 to 4 write ports, undo depth 8 to
  256, checked at elaboration.
- A bank map with a per-register skew, so group J of v0, v8, v16 and v24 sit
  in four banks and register strides of 1, 2, 4 and 8 never fall in one bank.
- Issue checks for every RVV 1.0 vtype and EMUL rule, eight tags in flight,
  element-0 operands for reductions and scalar moves, and mask (EEW 1)
  operands.
- Chaining at element-group granularity: RAW, WAR and WAW against older
  instructions, with a dependent read eligible in the cycle of its producer's
  acceptance pulse.
- Per-bank read arbitration with age priority and a 2 x NR wait bound, a
  three-stage read path with a byte merge of queued writes, and data three
  cycles after grant. The read grant holds only an operand select of flops,
  the bank, the RAW flag and the per-bank priority. A read with a wrong group
  is granted as a read of its operand's next group and refused afterwards.
  Ports that read one word for different operands in one cycle are granted
  together from one bank read.
- A port stage at every write port (`dvr_wrport`): three pool entries and
  one kept for the oldest instruction with open destination groups, ready
  from flops, one write per cycle per port, every check from flops, an
  offer from flops that only goes to a bank queue with room, and acceptance
  when the write enters its bank queue, two cycles after the handshake at
  the earliest, shown by a pulse with its tag and group. A write to a full
  queue holds back none of the port's writes to other banks. Write errors
  are reported from the stage.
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
  at one per cycle through a request stage with ready from flops, responses
  six cycles after the handshake, two grants for a window whose two new
  groups share a bank, the byte funnel in its own stage, RAW on every group
  read and the operand held against younger writers until the request with
  last or a kill.

## Builds

| build | VLEN | lanes | banks | ELEN | read ports | write ports | undo words per lane | bank storage |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| large | 4,096 | 8 | 8 | 64 | 8 | 4 | 128 | flops, 32 x 64 per bank |
| small | 256 | 2 | 4 | 64 | 5 | 2 | 32 | flops, 16 x 64 per bank |

No stock ASAP7 register-file macro is 32 or 16 deep, so both shipped builds
keep their banks in flops. The RAM wrapper uses the 64 x 64 and 128 x 64
register-file macros where a bank is 64 or a multiple of 128 rows deep, as in
the 16-lane, VLEN 8,192, four-bank test point. The file lists are
`rtl/build_large.f` and `rtl/build_small.f`. The edge points used in testing
are `rtl/edge_lane1.f`, `rtl/edge_wide.f` and `rtl/edge_elen32.f`, and
`rtl/edge_narrow.f` (one lane, 16 banks, eight undo words) puts UNDO_DEPTH
below BANKS.

## Running

`make ci` is the test command, and `.ci/run` installs what it needs and calls
it. The targets are:

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the two builds and four edge points |
| `make test` | the model self-test, every unit test and every top-level test in `dv/tb/tests.txt`, and the ISA simulator comparison; `make test SIM=verilator` runs the same tests in Verilator |
| `make elab` | synthesis lint of both builds: no latch, loop, undriven or multiply driven net |
| `make formal` | the SymbiYosys proof of the saved-entry invariant on the undo log and its cover run |
| `make mutants` | the committed mutant table, each mutant against its test |
| `make coverage` | line, branch and functional coverage in Verilator over the runs of `dv/coverage/runs.txt`, against 90% and every bin |
| `make model` | the Murphi models of the rollback rules and the transfer buffer (outside CI) |
| `make formal-order` | the ordering proof on the scoreboard by k-induction and its bounded check from reset (outside CI, see known issues) |
| `make synth` | synthesis of the large build at the ASAP7 slow corner with `syn/dvr_top.sdc` (outside CI) |
| `make pnr` | synthesis and layout of the scoreboard, one lane and the cross-lane port at the smallest legal sizes, signed off at both corners (outside CI) |
| `make eq` | equivalence of each routed unit with its RTL, after `make pnr` (outside CI) |
| `make gate` | the small build's netlist in the simulator: a top-level test, and control outputs known after a reset from X (outside CI) |

`make ci` runs lint, test, elab, formal, mutants and coverage in that order.
Tests and mutants run in the team's simulator, and coverage in Verilator.
`.ci/run` on a clean clone took 30 minutes on this machine's eight cores, of
which coverage took about 20 and the formal proof about 7.
The tool-specific commands and versions are in `tools/README.rst`.

## Measured results

The simulation figures come from `make test` at seed 1 (the first seed of
each run in `dv/tb/tests.txt`), on the run named in the last column.

| figure | target | large | small | run |
| --- | --- | --- | --- | --- |
| bank-conflict stalls of read requests, random mix | at most 15% | 8.5% | 10.5% | `tb/random/<build>/1` |
| FMA read ports granted in the cycles they request, chained vle32, vfmacc.vv, vse32 stream, LMUL 8, SEW 32, 20,000 cycles after warm-up | at least 90% (large) | 86.7% (missed) | 59.5% | `tb/chain_stream/<build>/1` |
| eligible read granted within 2 x NR cycles | always | asserted | asserted | every top-level run (bound checkers); `tb/xlane_bound/elen32/1` against a full-rate gather |
| dependent read granted within one cycle of its producer's write being accepted, unless an older request holds the bank | always | asserted | asserted | every top-level run (`dvr_chaining_chk`) |
| dependent reads granted in their first eligible cycle, random mix | | 86% | 81% | `tb/random/<build>/1` |
| rollback done within live entries / BANKS + 6 cycles of the kill | always | 3 cycles | 3 cycles | every top-level run with a kill (`PERF rollback` lines) |
| restore drain, longest of a run | no target | 8 cycles | 8 cycles | `tb/crowded_rollback/<build>/1` |
| issue ready again after a kill with eight restores in one sub-log | no target | 4 cycles | 6 cycles | `tb/crowded_rollback/<build>/1` |
| cross-lane gather at random indices of a written operand | one window per cycle | 544 windows in 544 cycles | 1,418 in 1,418 | `tb/xlane_gather_rate/<build>/1` |
| first speculative writes to one bank, with their closing writes | one per cycle | 32 in 32 cycles a round | 16 in 16 cycles a round | `tb/save_rate/<build>/1` |
| writes of one write port, no hazards | one per cycle | asserted | asserted | `tb/wrport_stream/<build>/1` |

The conflict rate is the sum of the conflict pulses over the sum of grant and
conflict pulses. At the edge points the random mix gives 17.0% (one lane,
two banks), 17.9% (16 lanes, four banks, eight read ports) and 5.2% (ELEN 32,
three read ports). Register strides of 1, 2 and 4 read on all eight ports of
the large build give no conflict, and a stride of 8 gives 15.8%
(`tb/stride_conflict/large/1`). At one lane the gather takes 1,319 windows in
1,398 cycles, because 80 windows need two groups of one bank
(`tb/xlane_gather_rate/lane1/1`).

### The chained stream

At the large build the FMA read ports are granted in 50,404 of the 58,148
cycles they request (86.7%, `tb/chain_stream/large/1`, which prints the
breakdown): 2,925 cycles wait on RAW on the loaded operand, 1,740 on the
accumulator and 3,079 lose their bank. The ports for the loaded operand and
the accumulator always have a read queued, so the figure follows the
stream's throughput, and that is bound by the load port at one return per
cycle. We traced every ungranted cycle of the build before the load flag
(84.8%, 16,256 returns in 20,000 cycles):

- RAW on the loaded operand (3,397 cycles). The return the FMA needs is
  mostly due at the load unit, which offers another ready tag's return,
  because it picks among them at random. This is the stream's, not the
  block's.
- RAW on the accumulator (3,468). In 1,341 of them the group's closing
  write is the second half of a split FMA result, which the testbench's FMA
  unit sends one to three cycles after the first half and queues behind
  later results on its one write port. Write port 0 was ready in all but 4
  of those cycles. This accounts for the 628 untraced cycles of the
  previous release as well.
- Bank conflicts (991), all lost to older reads of other words or to a
  lower port at equal age, none to a save or the cross-lane port.

That build's load port refused 760 offers, each of a tag whose free entries
were kept for older open instructions that never use the load port. A
change that kept entries only for instructions that had returned a group
gained 1.2 and 1.6 points at two seeds and was reviewed and not taken
(`doc/design_review.rst`, keep-rule trial). The load flag at issue now keeps
entries for loads only, and the refusals fell to 454. Before this release
the figure was 85.6%. The port stages move a write's acceptance two cycles past its
handshake, which the accumulator's RAW now waits for.

### Synthesis and timing

`make synth SYNTH_KEEP=` synthesizes the large build flat at the ASAP7 slow
corner against `syn/dvr_top.sdc`: a 2,604 ps clock (384 MHz) with 50 ps of
uncertainty, inputs arriving within 25% of the period and outputs valid 35%
of the period before the next edge, the port budgets of the interface
specification. The design misses the clock.

| figure (`make synth SYNTH_KEEP=`) | large build | small build (`SYNTH_LIST=rtl/build_small.f`) |
| --- | --- | --- |
| worst slack | -378.5 ps | -146.9 ps |
| total negative slack | -851.1 ns | -11.8 ns |
| failing endpoints | 13,746 | 238 |
| cells | 1,507,405 | 170,421 |
| registers | 279,903 | 24,922 |
| area | 210,999.6 um2 | 23,179.4 um2 |
| layout estimate | clock missed by 296 ps | clock met with 37 ps to spare |

The worst path of each kind at the large build:

| path | slack |
| --- | --- |
| transfer buffer into the cross-lane written flag (`tb_tag_reg` to `op_written_reg`) | -378.5 ps |
| transfer buffer into a bank write queue (`tb_tag_reg` to `wq_save_reg`) | -322.7 ps |
| issue request into the cross-lane written flag (`s_iss_vsew` to `op_written_reg`) | -216.7 ps |
| kill and commit flops into the write queues | -189.6 ps |
| cross-lane request to `s_xl_ready` | -43.6 ps |
| read request to `s_rd_ready`, with the shared reads | -170.9 ps |
| queue pointer to `s_rd_ready` (the read events now leave flops) | +86.8 ps |
| scoreboard head into the write buffer | +63.3 ps |
| scoreboard into the transfer buffer | +71.1 ps |
| load return to `s_ld_ready` | +132.6 ps |
| load return into the transfer buffer | +177.8 ps |
| undo log out to the ports | +211.6 ps |
| into the undo log's read stage | +254.7 ps |
| write request into a port stage | +407.7 ps |
| restores into the banks | +415.0 ps |
| write request to `s_wr_ready` | +725.8 ps |
| banks to the read arbiter | +1,929.4 ps |

Two changes for timing went in with this release, and each was measured:
the write port stages with the read group checks off the grant (the write
path into the queues went from -980 ps to -127 ps on their own branch), and
the registered kill and commit fan-out with the head tag and the rollback
window in flops (the head into the write buffer went from -181 ps to
+63 ps). The misses left are listed below.

### Layout

The block is far past the 40,000 cells at which layout goes unit by unit, even
at its smallest legal size (96,494 cells at VLEN 128, one lane, two banks,
three read ports, one write port and eight undo words). `make pnr` therefore
synthesizes and lays out the scoreboard, one lane and the cross-lane port at
that size, from one config and SDC (`syn/pnr/`), under the stock
OpenROAD-flow-scripts flow at the slow (WC) and fast (BC) corners at 384 MHz,
with the port budgets of the specification as maximum and minimum delays on
every port. The units hold all but 0.4% of the top's cells. The reasons and
settings are in `doc/layout.rst`.

| figure (`make pnr`) | dvr_chain | dvr_lane | dvr_xlane |
| --- | --- | --- | --- |
| cells, synthesized / laid out | 60,805 / 73,922 | 31,854 / 44,606 | 2,181 / 3,416 |
| signal nets, unrouted | 79,414, 0 | 44,975, 0 | 3,602, 0 |
| router DRC violations | 0 | 0 | 0 |
| WC setup / hold slack | +70.7 / +50.0 ps | +22.6 / +54.0 ps | +326.2 / +34.9 ps |
| BC setup / hold slack | +547.2 / +7.3 ps | +521.7 / -0.9 ps | +664.4 / +2.0 ps |
| sign-off | met | missed (BC hold) | met |

`make eq` proves each routed unit equal to its RTL (all three exit 0; the
scoreboard takes an unknown of its RTL as don't care). `make gate`
synthesizes the small build (170,421 cells), runs `random` at seed 1 on its
netlist with the testbench's file list less the bound checkers and cover
module (passes, with the same checks as the RTL run), and asserts that every
control output is known after a reset from X (passes).

## Verification

Units with their own testbench are dvr_map, dvr_body, dvr_ram, dvr_rdarb,
dvr_wrbuf, dvr_ready, dvr_undo, dvr_xlane, dvr_wrport and dvr_chain (with
dvr_slots and dvr_spec). The top-level testbench (`dv/tb/`) was written from
the specification without reading the RTL. It drives behavioural ALU, FMA,
mask, widening, reduction, load and store units with random latency and
backpressure, and a scalar-core model that issues and commits. A C reference
model (`dv/model/`) over DPI holds the architectural registers and checks
every read response against program order. Bound checkers in `dv/checkers/`
assert handshakes, arbitration priority and bounds, queue, stage and buffer
invariants, and that all lanes agree.

Spike is not served by the package registries here, so the model's merge,
vstart and fault-only-first rules are compared with the nearest served ISA
simulator, QEMU's user-mode emulator with the V extension, on small RVV
programs in `dv/tests/cases/isa/` (`dv/isa/run.sh`, part of `make test`).

`make formal` proves the third invariant of the requirements (each
speculatively overwritten group holds exactly one saved entry until it is
committed or restored) by k-induction on the undo log at one lane, two
banks and four registers, with the rest of the block as free inputs under
the specification's rules. The second invariant (no read sees a group before
its producer's write or after a younger writer's write) is checked on the
scoreboard by `make formal-order`, by k-induction over ten auxiliary
invariants, and is not proved: the induction step stays undecided, and the
bounded check holds it for the first five cycles from reset (see known
issues). The same properties and invariants run as concurrent assertions in
every top-level simulation (`dv/checkers/dvr_formal_props.sv`).

`make coverage` runs 101 of the top-level runs, at all six builds, in
Verilator (`dv/coverage/runs.txt` names the runs left out and why) and
merges their data. Over the whole RTL it counted 344 of 347 lines (99.1%)
and 317 of 322 branches (98.4%), all six cover properties of the checkers,
and 88 of the 89 bins of the covergroups in `dv/tb/dvr_cov.sv`, with the one
missed bin excluded with its reason in `dv/coverage/exclusions.txt` (see
known issues). Verilator counts no point for continuous assignments, so
`dvr_bank.v` has no figure and `dvr_top.v` and `dvr_lane.v` one line each.
The run took 26 minutes on a loaded machine.

The design review findings and the tests that cover them are in
`doc/design_review.rst`.

Checks that are waived, excluded or not run for this release:

- Two of the 43 mutants are waived as equivalent, each with its reason in
  `dv/mutants/mutants.tsv` (m03 in `dvr_body`, m10 in `dvr_chain`).
- Coverage leaves out the constant functions of `dvr_spec.v`, which run only
  at elaboration (`dv/coverage/exclusions.txt`). The bin of a read that
  merges several queued writes, excluded in the release run, is now hit by
  `tb/cov_merge/small/1`. The runs it leaves out are named with their reasons
  in `dv/coverage/runs.txt`.
- `make formal-order` is outside CI, because its induction did not close
  in the time CI allows. `make formal-top` was removed, since none of its
  tasks closed on the connected design and the ordering tasks now run on
  the scoreboard (`doc/verification.rst`, Formal proofs).
- `make model` was rerun for every model on the current rules.
- `make test SIM=verilator` was not run in full on this release. Coverage
  runs 101 of the top-level runs in Verilator.

## Known issues

Each line is a missed target, a check that is not met, or a test listed in
`dv/known_issues.txt`. None is a known data corruption or hang.

- The chained-stream target is missed: the FMA read ports are granted in
  86.7% of the cycles they request at the large build, against at least 90%
  (`tb/chain_stream/large/1`, listed), for the causes given above.
- The large build misses 384 MHz at the slow corner by 379 ps (worst slack
  -378.5 ps, 13,746 failing endpoints, `make synth SYNTH_KEEP=`) after two
  attempts in this release. The failing paths are listed under Synthesis and
  timing, and the second attempt below.
- The ordering invariant is not proved. In two attempts the induction step
  of `make formal-order` stayed undecided (20 minutes, and 37 minutes),
  and its bounded check holds the invariant for the first five cycles from
  reset. It runs outside CI. `make formal-top` was removed.
- `tb/fault_lmul8/lane1/1` cannot run its scenario, because at one lane and
  two banks the LMUL 8 bound is the whole sub-log, so no vl lets the LMUL 8
  FMA issue behind the uncommitted load and compare. It runs at the small
  and large builds.
- `tb/log_full` cannot produce ERR_UNDO at the small and ELEN 32 builds,
  because no destination there needs more entries than a sub-log holds. It
  runs at the narrow build (one lane, 16 banks, eight undo words).
- The random mix stalls more than 15% of read requests on bank conflicts at
  two edge points: 17.0% at one lane with two banks and 17.9% at 16 lanes
  with four banks and eight read ports (`tb/random/lane1/1`,
  `tb/random/wide/1`). The shipped builds stay under it. Two banks, or four
  banks for eight ports, leave few banks per port.
- The restore drain can take longer than live entries / BANKS + 6 cycles
  when the restores crowd one sub-log (16 cycles against 15 in
  `tb/save_rate/large/1`). Rollback done, which the requirement bounds, comes
  after three cycles, and reads and saves of a pending row wait.
- A cross-lane operand at a fractional EMUL holds younger writers of its
  whole register, not only of its group.
- The Murphi pipeline model was cut into two parts to stay inside five
  minutes, and what each leaves out is in `doc/verification.rst`.
- The ISA simulator comparison runs at VLEN 256 and 128 only.
- The lane's layout misses the fast-corner hold by 0.9 ps (`make pnr`). A
  second attempt with a 20 ps hold margin in the flow closed the lane
  (+4.6 ps) but left the cross-lane port at -19.7 ps, so the config keeps no
  margin. Layout runs unit by unit at the smallest legal size, so paths
  that cross units are timed only in the flat synthesis.
- The second attempt at the clock, not taken: computing the cross-lane
  written flag from registered state and moving the transfer buffer's age
  order into a per-entry matrix removed both failing paths, but flat
  synthesis then gave -392.5 ps worst slack (15,658 failing endpoints) on a
  write port stage's path into the read readiness flops, against -378.5 ps
  without it, so it was not merged.
