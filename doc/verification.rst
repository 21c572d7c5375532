Verification plan
=================

The block is checked against one transaction-level reference model, written
in C from the specification by engineers who did not read the RTL. The
top-level testbench calls it over DPI, so every read response is compared
with the value that program order gives, byte for byte, and every refused
request with the error the model expects. The hardest units also have a
testbench of their own, and bound checkers carry the handshake, arbitration
and queue invariants into every simulation.

Every run starts from random initial state (Verilator's ``--x-initial unique``
with a per-run seed), with assertions on, on fixed seeds. A test ends with a
``PASS`` line, and a failure, an assertion or the testbench's cycle watchdog
fails it.

Reference model
---------------

``dv/model/`` holds the architectural registers with a known mask per byte,
the in-flight instructions in program order with their write overlays, the
issue checks, the body ranges and byte-enable rules, and the kill and fault
rules. It flags a read of a group that an older writer has not closed, and a
write-port write that overtakes an older reader or writer. Its self-test
(``model/selftest``) checks these rules on hand-computed cases.

The model's merge, vstart and fault-only-first rules are compared with QEMU's
user-mode emulator with the V extension (``dv/isa/run.sh``), on the RVV
programs in ``dv/tests/cases/isa/`` at VLEN 256 and 128. Spike is not served
by the package registries here.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 12 60 28

   * - unit
     - what is checked
     - configurations
   * - dvr_map
     - every (register, group): one-to-one, ranges, v0, v8, v16 and v24 in
       four banks, strides 1, 2, 4 and 8 never all in one bank, same-bank
       (G, G+1) pairs listed
     - all five, two map shapes, NREGS 4
   * - dvr_body
     - EMUL, alignment and body ranges of every vtype, EEW and element-0 case
       against an independent model
     - all five
   * - dvr_ram
     - random byte-enable traffic, a read of the row being written returns
       the old word
     - depths 16 and 32 (flops), 64 and 256 (macros)
   * - dvr_rdarb
     - grants, priority, the 2 x NR bound, bypass merge, latency, drops, reset
       in mid-traffic
     - all five
   * - dvr_wrbuf
     - bank picks, queue order, bypass overlay, transfer buffer arrival order
       and candidate, tag_busy, reset
     - all five
   * - dvr_chain
     - every issue error, body ranges, byte enables, RAW, WAR and WAW
       ordering, protocol errors, commit, retire and reset, against an SV
       model of the specification
     - all five
   * - dvr_top
     - bring-up: writes, chained reads, partial load returns, reset with a
       read in flight, first cycle after reset
     - all five

Top-level tests
---------------

The testbench (``dv/tb/``) drives behavioural ALU, FMA, mask, widening,
narrowing, reduction, load and store units with random latency and
backpressure, and a scalar-core model that issues speculatively and commits
in order. The load unit returns groups out of order 20 to 60 cycles after the
request, sometimes in two parts. Every register is written before it is
checked, and every register is read back and compared with the model at the
end of each test.

====================  ======================================================
test                  purpose
====================  ======================================================
random                chained random mix of every unit at all five
                      configurations, with conflict rate and chaining figures
chain_stream          vle32, vfmacc.vv, vse32 at LMUL 8 and SEW 32, with the
                      FMA read-port grant rate over 20,000 cycles
r1_transfer_buffer    design review R1: younger load returns fill the
                      transfer buffer while the oldest load's group is out
r5_partial_return     design review R5: a group returned in two parts
r6_element0           design review R6 and S5: element-0 operands, vl = 0
stride_conflict       register strides 1, 2, 4 and 8 read on every port
waw_shared_port       design review S2: a younger write waits on WAW behind
                      an older write through the same port
errors                every issue error and protocol error built so far
reset_traffic         reset in mid-traffic, and an issue and a read in the
                      first cycles after reset
undo_stall            issue held while the undo log lacks entries (known to
                      fail until the undo log is built)
====================  ======================================================

Checkers
--------

=================  =========================================================
checker            assertions
=================  =========================================================
dvr_top_chk        requests held until ready (environment), quiet during
                   reset, read data exactly three cycles after grant, all
                   lanes take the same decisions
dvr_chain_chk      tags in order, head and window, retire only when
                   committed, closed bits never clear, grant and accept only
                   for eligible requests, oldest open load progresses
dvr_rdarb_chk      one grant per bank, priority order, 2 x NR bound,
                   response latency
dvr_wrbuf_chk      queue bounds, one accept per bank, arrival order within a
                   (tag, group), candidate of the oldest tag, tag_busy
dvr_chaining_chk   RAW eligibility recomputed from the slot state, so a read
                   is eligible in the cycle after its producer's closing
                   write is accepted, and an eligible read that is not
                   granted lost its bank to an older, urgent or lower-port
                   request
dvr_lane_chk       bank rows in range, grants and accepts only on request
dvr_ram_chk        no unknown address or enable, addresses in range
=================  =========================================================

Other checks
------------

- ``make mutants`` runs the committed table of 30 one-line RTL faults, drawn
  across the units with ``shuf``, each against its test. Two rows are waived
  as equivalent, with the reason in the table.
- ``make model`` runs the Murphi models of the speculation and rollback rules
  (``dv/murphi/``). Each model says at its top what it leaves out.
- ``make formal`` runs six SymbiYosys tasks at one lane, two banks and four
  registers (``dv/formal/``). Read order and the 2 x NR progress bound are
  proved. Hazard ordering, write queue order, transfer buffer order and
  ownership are bounded checks to depth 10 from reset. The same properties
  run in simulation from ``dv/checkers/dvr_formal_props.sv``. The proofs are
  not yet in CI.
- Line and branch coverage is not yet part of the flow.
