Formal property checks
======================

We prove a few properties that random simulation reaches only by luck: the
order and credit bookkeeping of the crossbar, the MSHR target lists, the L2
tag rows, the detector's drain commands and parked responses, the
memory port's read IDs and write-back queue, and the L2 walk engine's hold on
the ways it visits. Each property set is a
property module under ``dv/formal`` that is bound to its RTL module with
``bind``, so no RTL file carries it. The same module is compiled two ways:

- with ``FORMAL`` defined, it holds immediate assertions, and SymbiYosys
  proves them on a small build inside a harness that drives the unit's inputs
  legally (``make formal``);
- without it, it holds the same checks as concurrent assertions, and the
  unit testbenches of ``make test-xbar``, ``make test-l2``, ``make test-det``
  and ``make test-mem`` run them on every test.

Each property module keeps a shadow of what the unit was asked to do, built
from its ports only: the flits a source sent and the bank has not committed,
the targets that joined an MSHR, the rows that the tag stage wrote, the
drains that a CU owes, and the write-backs whose last beat has not gone. The
assertions compare the unit's outputs with that shadow.

The ``walk`` set is written in its harness instead, because its property
spans the walk engine, the tag stage and the D decision. The bank's own
``visit_finds_way_open_a`` checks the same in every bank test.

Property sets
-------------

.. list-table::
   :header-rows: 1

   * - Set
     - Unit
     - Properties
   * - ``xbar``
     - ``rz_xbar``
     - A flit that a bank takes is the oldest flit of its (CU, lane) that the
       bank has not committed, and a response delivered to a CU is the oldest
       of its (bank, lane). A commit or delivery has a flit behind it. A
       request credit pulse comes exactly in the cycle after each commit, a
       response credit pulse exactly in the cycle of each delivery, and no
       flit is sent to a lane whose slots are all taken. Together these say
       that per-source order holds and that no flit or credit is lost or
       duplicated. A fence sent to several banks counts as one flit sent to
       each of them, so every bank in its mask takes exactly one copy, in
       order with the CU's other flits to it, and returns one credit.
   * - ``mshr``
     - ``rz_l2_mshr``
     - No two valid entries hold the same line. An entry replays its targets
       in the order they joined, each in its own slot and exactly once, and
       it is freed only after its last target has replayed.
   * - ``tags``
     - ``rz_l2_tags``
     - No two ways of a set that hold a line (valid or pending) have the
       same tag. The set is checked in the cycle after D changed its state,
       against the row that M writes in that cycle.
   * - ``det``
     - ``rz_scope_detector``
     - At most one drain command is out per CU, from its send to the
       drain-done that answers it. An acquire of a tracked 4-byte half that
       finds another CU's wg release to that half not yet covered by a drain
       is parked. A parked response leaves only after the drain-done of every
       drain it needs. A parked acquire of the tracked half alone leaves
       within ``num_cu * sync_slots + 1`` cycles in which the response lane is
       ready, counted from when the detector's drain rules let it go and its
       old value is in, as long as no entry with a pending CU was evicted.
   * - ``mem``
     - ``rz_mem_port``
     - At most one read is out per AXI ID. The write-back queue takes one
       write-back a cycle and only into a slot whose last W beat has gone.
       AWs and W beats leave in queue order with the line and data that the
       bank handed over.
   * - ``walk``
     - ``rz_l2_walk`` with the bank's ``rz_l2_tag_stage``,
       ``rz_l2_decide`` and ``rz_l2_tags``
     - A walk visit never finds its way with an MSHR in D
       (``visit_way_open_a``). The way is held from the cycle the walk picks
       it, so no miss or refetch can allocate on it before the visit is
       decided, and D's copy of the line state is the state of that cycle.

A drain "covers" a release as the detector document defines it: a command
covers every wg release of its CU that was processed at the bank up to and
including the cycle it was sent. The parked-response check uses this
definition alone. The bound uses the detector's own rules (the ``fresh``
bit), because the detector may keep a pending bit that a drain already
covered, and then it orders one more drain.

Sizes and results
-----------------

An unbounded proof holds for every reachable state of the harness. A bounded
check holds for every input sequence up to its depth in cycles, counted from
reset, and says nothing beyond it. The MSHR and tag harnesses read the
packages at a smaller size: ``formal.mk`` builds a copy of ``rz_pkg`` with
``NumMshr`` set to 4, and a copy of ``rz_l2_pkg`` with 8 sets of 4 ways,
which the walk harness reads as well. A copy that no longer changes the line
fails the run.

.. list-table::
   :header-rows: 1

   * - Set
     - Size
     - Proof
     - Engine
   * - ``xbar``
     - 2 CUs, 2 banks, crosspoint depth 2, two reserved request entries
     - unbounded
     - abc pdr
   * - ``mshr``
     - 4 entries, 4 targets each, 2 replays in flight, four lines
     - bounded, depth 13
     - abc bmc3
   * - ``tags``
     - 8 sets of 4 ways in 4 sub-banks, 3-bit tags
     - bounded, depth 12
     - abc bmc3
   * - ``det``
     - 2 CUs, 1 bank, 8 entries, 1 sync slot, two words
     - bounded, depth 18
     - abc bmc3
   * - ``mem``
     - 2 banks, write-back queue of 2, MSHRs 0 to 3
     - bounded, depth 12
     - abc bmc3
   * - ``walk``
     - 8 sets of 4 ways in 4 sub-banks, 2 CUs
     - unbounded
     - abc pdr

``make formal`` prints one ``PASS`` or ``FAIL`` line per set with its proof
kind, depth and time. Every run is capped at 4 GB and 480 s
(``FORMAL_TIMEOUT``), and a run that is cut off or ends undecided fails.
``make formal-faults`` plants one fault per set in a copy of the tree and
checks that the proof fails. The faults and their results are listed in
``dv/formal/README.rst``.

On this tree all five sets pass ``make formal``, which took 222 s with
``JOBS=2`` on a shared 8-core machine (xbar 154 s, mem 130 s, det 56 s,
mshr 40 s, tags 35 s). The bounded depths are what fits the CI budget of
about ten minutes. At these sizes a step costs two to three times the one
before it. We also ran abc pdr on the MSHR, tag and memory port harnesses
for about ten minutes each, and none of them converged, so those three stay
bounded. The detector set was proved unbounded with abc pdr in 56 s before
the detector's evict mask and promotion buffer writes were reworked for
timing. On the reworked detector pdr did not finish within 480 s, so the set
now runs as a bounded check to depth 18 (26 s) and says nothing about
runs longer than that.

The ``xbar`` figure in that run predates fences sent to several banks. With
them in the harness, abc pdr proved the set alone through its ``make
formal`` rule in 51 s.

The ``walk`` set was added after that run. Run alone through its ``make
formal`` rule on the retimed bank, abc pdr proved it in 23 to 30 s on the same
shared machine, and its cover task reached all three of its cover points
within 8 steps. We have not timed ``make formal`` with all six sets
together.

Harnesses
---------

Each harness drives its unit as the neighbouring units do, following the
interface and microarchitecture documents:

- ``xbar``: every CU and bank keeps a credit counter per pair and lane that
  starts at the lane's slots, and sends only while the counter or this
  cycle's pulse holds a credit. Spending a pulse in the cycle it arrives is
  earlier than any L1 or bank does, so the proof covers every sender that
  registers its pulses first. A CU names one bank per flit, except that a
  normal-lane fence may name any non-empty set of banks (at this size, both
  banks), and then it needs a credit at every one of them and spends one at
  each. CUs send only drain writes and drain-done on the reserved lane. A
  bank reports done or retry only for a flit it took and has not finished,
  and sends drain commands alone on the reserved lane.
- ``mshr``: a T stage looks the line up and loads a D register with this
  cycle's allocation and free applied, as the bank's tag stage does. D
  allocates only on a miss with ``alloc_ok_o`` and joins only a hit with
  room. The memory fills only MSHRs whose read it took, and replays leave D
  in the order they entered T. Merged lines (the keep RAM) and the owed-entry
  grants are not driven.
- ``tags``: a T, D and M pipeline looks a tag up, allocates any way on a
  miss in D and writes the row back in M. An access does not enter T while
  its set is in D or M, so the harness needs none of the bank's row
  bypasses. Other sets are invalidated or change state beside it.
- ``det``: the L1s answer each received drain command with one drain-done,
  D may decline to perform any access, old values follow their parked
  atomics, and a CU keeps at most ``sync_slots`` acquires outstanding.
  Accesses use two words of one line, so no entry is evicted.
- ``mem``: a bank keeps one read per MSHR, and the AXI slave answers only
  reads and writes it was sent, two beats a read. Drains are not driven.
- ``walk``: the walk engine, tag stage, D decision and line state are wired
  as in the bank. The decision reads D's own copy of the request, and the
  walk engine and the system replay check read the main D register. The
  harness also copies two pieces of logic that sit in ``rz_l2_bank.sv``
  itself. The first is the registered reset, so the tag stage and line state
  (``rst_front_nq``) and the walk engine (``rst_miss_nq``) leave reset one
  cycle after ``rst_ni``. The second is the select of the rows in D, which
  takes the row written in M when the tag stage flags a bypass and the RAM
  row otherwise. Both rows behind that select are free inputs, so the proof
  holds for any row contents and any timing of the M-stage write.
  Everything else is a free input: crossbar heads, the MSHR file's replays,
  lookups and allocation answers, fills, the later stages and queues, walk
  turns, maintenance requests and write-back room. The one assumption is
  that a replay which keeps its MSHR finds the MSHR's way pending, because
  a way stays pending from its allocation to its last replay. The bank
  checks this in simulation with ``replay_hits_line_a``, for fills without
  error only, and it is not proved. A cover task of ``walk.sby`` (run by hand) reaches visits in D,
  visits put back for write-back room, and visits in the second set.

In simulation the detector set tracks the first 4-byte half that a wg
release reaches, where the proof lets the solver pick any half. The proofs
compare a short key of each flit, target and beat (kind and id, source and
id, one byte and its strobe), because the solver is free to pick distinct
values, and the simulation compares whole flits and beats.

What is not covered
-------------------

The proofs are unit proofs. The tag and MSHR harnesses stand in for the
bank's pipeline, so the bank's own bypasses are checked only by the same
assertions in ``make test-l2``. Liveness of the crossbar and memory port is
not proved, and the detector bound is proved only without evictions of
pending entries and for acquires of one 4-byte half.
