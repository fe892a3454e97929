Promotion protocol models
=========================

The scope-promotion protocol is checked with two Murphi models before the
detector RTL is written. The message model follows every message of a
promotion between the L1s, the crossbar lanes and the detector slices, with
each bank access done in one step. The pipeline model follows one L2 bank
cycle by cycle, with the detector set read in the tag stage and written in the
data stage. Both run under rumur with ``make model``, which is not part of CI.

Message model
-------------

``dv/murphi/rz_promotion_msg.m`` has 3 CUs with two wavefronts each, 2 banks,
two sync words (A and B) and one data line d in bank 1. Every CU writes only
its own 8-byte slot of d, so each slot has a single writer and a version
number gives its coherence order. The model contains:

- per CU: the L1 copy of d, a one-line WCB with its snapshot mark, two miss
  entries with no-install and waiters, the drain engine (pending and covered
  commands per bank, drain-dones owed per bank, held agent releases and
  release fences, write epochs for "every write sent before the snapshot"),
  and the acquire slot count (sync_slots is 1)
- per CU and bank: the L1's ordered normal queue, the normal request lane of
  ``LANE_DEPTH`` entries and the reserved request slot, with the L1's two
  credit counters and the credits on their way back to it
- per bank and CU: the bank's response queue, the normal response lane of
  ``LANE_DEPTH`` entries and the reserved drain-command slot, with the bank's
  two credit counters and the credits on their way back to it
- per bank: a one-set, one-way detector slice whose entry has pending, writer
  and seen masks per 4-byte half, the per-CU command, fresh-drain and
  eviction-wait state, and a promotion buffer of 3 entries

A message in a state that does not expect it fails an assertion. The
wavefront programs come from eight scenarios, and where a step allows several
kinds (for example a wg store, wg RMW, agent store or agent RMW release) the
checker tries each.

.. list-table::
   :header-rows: 1
   :widths: 5 20 75

   * - No.
     - Placement
     - Scenario
   * - 1
     - A in bank 0
     - Y stores d and releases A with every release kind. X loads d, acquires
       A (wg load, wg acq_rel RMW or agent load) and loads d. A second
       wavefront of Y acquires A and is never promoted.
   * - 2
     - A and B in one 8-byte word
     - X holds an old d and release-stores A. Y stores d and releases B.
       X acquires B. Z release-stores A.
   * - 3
     - A in bank 0
     - Two wavefronts of Y: an agent release of A, and a store of d followed
       by a wg release of A. X acquires A and loads d.
   * - 4
     - A and B in one detector set
     - Y releases A, Z releases B and evicts A's entry. One wavefront of X
       acquires A, another loads A relaxed and issues an acquire fence.
   * - 5
     - A in bank 0, B in bank 1
     - Y stores d, releases A, stores d, releases B. X acquires A and Z
       acquires B, so two banks order drains with a store between them.
   * - 6
     - A in bank 0
     - X and Y run a wg barrier (release RMW, then acquire) on A. Z stores d,
       issues a release fence and writes A with a relaxed store or RMW.
   * - 7
     - A in bank 0
     - Y releases A twice with a store between. X acquires A, and Z loads A
       relaxed and issues an acquire fence, so two CUs promote against Y.
   * - 8
     - A in bank 0
     - X acquires A, loads d, acquires A again with an RMW and loads d, while
       Y and Z release A. This checks the seen bit.

Credits
~~~~~~~

The lanes count credits at the sender, as the crossbar does (see Credits in
``microarchitecture.rst``). ``LANE_DEPTH`` stands for ``xbar_depth`` and is 1
by default. The L1 has a normal and a reserved counter for each bank, and the
bank has one of each for every CU. They start at ``LANE_DEPTH`` and one. A
flit takes a credit when it leaves its sender's queue for the lane. Its slot
frees when the bank commits the request or the L1 takes the response, and the
credit then travels back as a count of its own, which the sender adds to its
counter in a later step. So a slot is never used again in the step that frees
it. In every state the model checks, for each pair and lane, that the credits
at the sender, the flits in the lane and the credits on their way back add up
to the depth.

A flit waits at its sender while the sender has no credit. The L1 keeps one
ordered normal queue per bank, as the RTL does. A load miss puts the WCB's
line and then its read into that queue in one step. An acquire fence goes
into the queue of every bank at once, and each copy leaves on its own credit.
At depth 1 the read therefore leaves only after the write's credit has come
back. The bank keeps its responses to each CU in order, and a drain command
waits in the detector for its reserved credit. A finished drain owes a
drain-done to every bank it covers, and each drain-done leaves when its
reserved credit is back, so a held release can reach its bank before it.

Three shortcuts keep the state count down without losing a behaviour. A flit
leaves its queue in the step in which its sender has a credit for it, because
it can then wait in the lane for as long as any later step needs. A credit on
its way back is counted only once a flit waits for it. Until then the return
changes nothing that another rule reads, so counting it later only removes
interleavings. The miss entries and the promotion buffer entries are
scalarsets, so states that differ only in which entry holds what count once.

Pipeline model
--------------

``dv/murphi/rz_promotion_pipe.m`` has one bank and 3 CUs. The bank holds line
S (sync words A and B) and line D (one slot per CU). One clock rule moves the
tag, data, execute and write-back stages at once, and the arbitration picks an
MSHR replay, then a reserved lane, then a normal lane, or nothing. Memory
returns the fill at any time after the allocation, and the replay of the first
target completes the line in the data stage (memory data under the dirty
bytes) before its own access, as the install does in the RTL. The tables are
the L2 line state with dirty bits per word and slot, one MSHR with a target
list of 2 and owed-MSHR bits, a detector set of two ways (one in scenario 3),
the per-CU command, fresh-drain and eviction-wait state, and a promotion
buffer of 3 entries. The CUs send scripted requests, and each answers a drain
command with a drain line (when its WCB holds a store) and then drain-done on
its reserved lane.

.. list-table::
   :header-rows: 1
   :widths: 5 95

   * - No.
     - Scenario
   * - 1
     - A release store, an acquire, a release RMW and an acq_rel RMW to word A.
       The cold miss puts them on one target list, so they replay back to back.
   * - 2
     - Releases of A and B into two ways of one set, a relaxed load and an
       acquire fence.
   * - 3
     - One way. A release of B evicts A's pending entry while X acquires A.
   * - 4
     - Writes and reads of line D behind a read miss, a drain line joining
       the target list, an agent release, and the single MSHR contended.
   * - 5
     - Y releases A again after its drain command (fresh drain) while an
       acquire and an acquire fence wait on Y.

What the models check
---------------------

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Property
     - Message model
     - Pipeline model
   * - Data
     - Every wavefront keeps a happens-before vector of d's slot versions,
       joined from the release sequence of each sync word it acquires. Every
       load of d must return at least that version in every slot.
     - An acquire response (or fence answer) may leave the bank only after a
       drain covering every wg release of another CU in the release sequence
       it read, and it must carry the invalidate flag if another CU wrote that
       sequence. Reads and atomics return the values of the arrival order.
   * - Order
     - Writes of one CU reach the L2 in program order. A line is never in
       flight on both lanes.
     - Same-line requests perform in arrival order, and the final line and
       word values equal the sequential ones.
   * - Ownership
     - One drain command per bank and CU, one parked response per wavefront.
     - One detector way per key, one parked response per CU.
   * - Credits
     - For every pair and lane, the credits at the sender, the flits in the
       lane and the credits on their way back add up to the depth. A flit
       waits at its sender only without a credit, and no queue overflows.
     - Not modelled. Each CU has a one-entry normal lane and may refill it in
       any cycle after the commit, which covers a credit that comes back late.
   * - Responses
     - Every response has a waiting wavefront, and a run ends with every
       wavefront done and every lane empty.
     - Every response has a waiting request, and a run ends idle.
   * - Deadlock
     - No state without an enabled rule before the end (the model has no
       cycles, so every run ends).
     - From every state the idle end state is still reachable (rumur
       liveness), and no state is stuck.

Running the models
------------------

``make model`` generates the verifiers from the sources, compiles them with
``-O2 -mcx16`` into ``build/model/`` and checks them with two threads
(``MODEL_THREADS``). A run fails if its verifier finds an error or runs past
five minutes. The message model is checked at lane depth 1, the default
``xbar_depth``, and again at depth 2. Each depth is split into two runs of
four scenarios, so that no run comes near the limit. The split leaves nothing
out, and neither depth needed a cut-down model (fewer CUs, banks, lines or
operations). Measured with one ``make model`` on a shared eight-core machine
that other jobs kept busy:

.. list-table::
   :header-rows: 1
   :widths: 34 12 12 14 14 14

   * - Run
     - Lane depth
     - Scenarios
     - States
     - Check time
     - Build time
   * - ``msg-1-4``
     - 1
     - 1 to 4
     - 1,308,476
     - 149 s
     - 114 s
   * - ``msg-5-8``
     - 1
     - 5 to 8
     - 1,074,564
     - 116 s
     - 94 s
   * - ``msg-1-4-LANE_DEPTH-2``
     - 2
     - 1 to 4
     - 957,525
     - 120 s
     - 119 s
   * - ``msg-5-8-LANE_DEPTH-2``
     - 2
     - 5 to 8
     - 580,891
     - 73 s
     - 126 s
   * - ``pipe-0`` (pipeline model)
     - 1
     - 1 to 5
     - 81,559
     - 6 s
     - 53 s

The whole target took 16 min 10 s. Build time is rumur plus gcc, and both
times vary with the load on the machine. Scenario 4, the eviction race, is the
largest, with 1,197,805 states at depth 1 when checked alone. The deeper lane
gives fewer states, because fewer flits wait at their sender for a credit.

A single model is run with ``model-one``, which also takes a range of
scenarios (``MODEL_SCENARIO=5-8``) and sets constants:

.. code-block:: sh

   make model-one MODEL_NAME=msg MODEL_SCENARIO=3 MODEL_SET="FIX_AGENT_KEEPS_PENDING=false"

Counterexamples
---------------

Each constant below selects the plan's rule (``false``) or the fixed rule
(``true``). ``make model`` runs the fixed rules. The trace is in the ``.log``
file that ``model-one`` names. The two message-model cases are still found
with the credits at lane depth 1.

Shared writer mask of one 8-byte entry
   .. code-block:: sh

      make model-one MODEL_NAME=msg MODEL_SCENARIO=2 MODEL_SET="FIX_HALF_MASKS=false"

   X loads d and keeps the old line. Y stores d and release-stores flag B,
   which allocates the entry with pending and writer {Y}. X release-stores
   flag A, the other half of the same word, and the store resets the writer
   mask to {X}. X acquires B and reads Y's value. The bank drains Y, but the
   entry hits with writer {X}, so the response has no invalidate flag and X's
   next load of d hits its old copy. The fix keeps pending and writer masks
   per 4-byte half. Test: ``promo_shared_word_mask``.

Agent release clears a pending bit
   .. code-block:: sh

      make model-one MODEL_NAME=msg MODEL_SCENARIO=3 MODEL_SET="FIX_AGENT_KEEPS_PENDING=false"

   W1 on Y issues an agent release RMW of A, and the L1 holds it while the
   (empty) snapshot drains. W2 on Y then stores d and issues a wg release RMW
   of A, which reaches the bank first and sets Y's pending bit. W1's RMW
   arrives and clears the bit, although d is still in Y's WCB. X acquires A,
   finds no pending CU, and reads the old d from the L2. The fix never clears
   a pending bit on a release. Test: ``promo_agent_release_pending``.

Detector read in the tag stage misses the data-stage write
   .. code-block:: sh

      make model-one MODEL_NAME=pipe MODEL_SCENARIO=1 MODEL_SET="FIX_DET_BYPASS=false"

   Y's wg release store of A misses in the L2 and allocates the MSHR, and
   X's acquire of A joins its target list. After the fill the two replay in
   consecutive cycles. The release sets Y's pending bit in the data stage in
   the same cycle in which the acquire reads the set in the tag stage, so the
   acquire sees no pending CU and is answered before Y drains. The plan names
   no stall or bypass for the detector, and the same lookup also loses
   allocations (two releases of one word can take two ways) and drain-done
   clears. The fix forwards the data-stage write of the set to the tag-stage
   read in the same cycle. Test: ``promo_detector_back_to_back``.

Forwarding gap after a refused atomic
   .. code-block:: sh

      make model-one MODEL_NAME=pipe MODEL_SCENARIO=1 MODEL_SET="FIX_ATOMIC_BYPASS=false"

   This one tests a reading of the plan, not the plan itself. If the tag
   stage lets an atomic follow only an atomic that sits in the data stage,
   and only the execute stage takes the write-back line, a refused atomic
   breaks the chain. Y's release replays and performs, Z's RMW behind it is
   refused because the target list is full, and X's acquire replays behind
   Z. X reads the data array while Y's result is still in write-back, and at
   execute there is nothing to forward, so X reads the old value. The fixed
   rule is given below. Test: ``promo_atomic_refused_gap``.

Rules the RTL must follow
-------------------------

These were open in the plan and the models fix them.

- A drain covers exactly the commands and the held agent releases and
  release fences that arrived before its snapshot. It waits for the snapshot
  lines and for every plain write sent before the snapshot, tracked by a write
  epoch bit that flips at the snapshot.
- A store to a WCB line that is in the snapshot but not yet sent merges into
  it and leaves with the drain.
- A snapshot line goes on the normal lane when a normal-lane request of that
  CU to the line is outstanding. Otherwise it takes the reserved slot, or the
  normal lane when that lane holds only drain lines. A normal-lane request to
  a line waits while a reserved-lane write of that line is unacknowledged.
- Pending, writer and seen masks are kept per 4-byte half of the entry. An
  allocating release sets the written half's writer mask to {Y} for a store
  and to every CU for an RMW, and the other half to every CU.
- Only a wg release sets a pending bit, and no release clears one. A pending
  bit is cleared only by a drain-done whose command was sent after the CU's
  last wg release at that bank. Only wg releases mark a fresh drain as needed.
- An eviction waits for a current or a fresh drain by the same rule as an
  acquire. An acquire fence waits for eviction-wait CUs too.
- The invalidate flag is computed after the access's own writer-mask update,
  so an acq_rel RMW by X on an entry written only by X needs no invalidate.
- The seen bit of X is set when X's flagged acquire response leaves the bank,
  and only if no other CU wrote that half since the acquire was performed. A
  write by another CU clears the bit and cancels the pending set of every
  parked response. Both are needed: without either, scenario 8 reads an old d.
- The detector set read in the tag stage takes the set written by the data
  stage in the same cycle (allocation, eviction, pending, writer and
  drain-done clears). The per-CU drain state and the promotion buffer are
  read and written in the data stage only.
- An atomic in the tag stage goes on behind older same-line atomics in any
  later stage. The data-stage read and the execute stage both take the line of
  a same-line atomic in write-back. An older same-line plain write or
  allocating read stalls the tag stage. The replay that installs a line
  completes it in the data stage and stalls nothing behind it. A refused
  request forwards nothing.
- An atomic that joins a target list touches the detector only when it
  replays. The promotion buffer entry is allocated in the data stage and
  leaves after write-back.

What the models leave out
-------------------------

- System scope, memory ordering on the AXI side, walks and invalidate-all.
- The bank's ready set and the order of replays of different lines, because
  the pipeline model has one MSHR, and failed fills.
- More than one data line, so the WCB has one line and no high-water mark.
  The age drain is a write that may leave at any time.
- A wavefront waits for each response before its next access, so one
  wavefront has no load miss in flight while it stores. The other wavefront
  of the same CU covers that case.
- 8-byte accesses to the sync words. The half masks are checked with 4-byte
  flags only.
- In the message model, L2 misses, MSHRs and retries (a bank takes any head
  that has left its sender, in any order), the bank's one output register for
  responses and drain commands, and the cycles of the credit loop. A credit
  comes back in some later step, not after exactly two cycles. The L1 queue
  per bank and the bank's response queue per CU hold 4 flits, and a fifth
  fails an assertion, so a bank that stalls on a full response queue is not
  modelled. In the pipeline model, the L1s, the write-retire buffer, sub-bank
  conflicts and victim write-back.
- The owed-MSHR rule is in the pipeline model, but a liveness check without
  fairness cannot show that a CU refused an MSHR is served in the end.
- Detector sets of more than two ways, and more than 3 CUs. The seen bit is
  only in the message model, and only with one wavefront of X.
