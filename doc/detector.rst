Scope-mismatch detector
=======================

Every L2 bank holds one slice of the scope-mismatch detector,
``rz_scope_detector``. The slice watches the atomics and acquire fences that
reach its bank and finds the case where a CU synchronizes at wg scope with a
release that another CU made. It then promotes the synchronization: it sends
drain commands to the releasing CUs, holds the acquire's response until their
drains are done, and sets the invalidate flag so that the acquiring L1 drops
its stale lines. Acquires that need no promotion leave the bank exactly as a
relaxed atomic would, because the slice is read beside the L2 tags and never
stalls the pipeline.

The rules come from the protocol models (Promotion protocol models, section
Rules the RTL must follow). This page gives them in the form the RTL
implements, with the few choices the models leave open.

The table
---------

A slice has ``det_entries / num_banks`` entries in four ways, all in flops
(32 entries in 8 sets for the default build). An entry is keyed by an
8-byte word address and keeps three masks of ``num_cu`` bits for each 4-byte
half of the word:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Mask
     - Meaning
   * - pending
     - CUs with a wg release of this half that no drain has covered yet
   * - writer
     - CUs whose atomic writes make up the release sequence of the current
       value
   * - seen
     - CUs that were invalidated after the last write to this half by another
       CU

A 4-byte atomic uses the half given by ``addr[2]`` and an 8-byte atomic uses
both. Each set also has a true LRU order of its four ways.

Set index
~~~~~~~~~

Let ``L`` be the line address without the bank bits, ``addr[39 : 6+b]`` with
``b = log2(num_banks)``, and let ``w = addr[5:3]`` be the word within the
line. With ``S = log2(sets)`` set bits, the set is ``L[S-1:0]`` with word bit
``i`` XORed into set bit ``i mod S``. The tag is ``{L[top:S], w}``. Words of
one line therefore land in different sets, and flags packed into one line do
not fight over one set.

For the default build (8 banks, 8 sets per slice) the set is
``addr[11:9] ^ addr[5:3]``. In bank 0 the words at 0x0000, 0x1000, 0x2000,
0x0208 and 0x0410 all map to set 0, so the fifth of them evicts one of the
others.

Normal operation
----------------

Atomics
~~~~~~~

Every atomic is looked up in T and updated in D. A release (``RELEASE`` or
``ACQ_REL``) that misses allocates an entry, and nothing else allocates. A new
entry starts with empty pending and seen masks and every CU in both writer
masks, because the sequence it continues is unknown. On the entry it hit or
allocated, an atomic from CU X then does the following for each half it
touches:

* A wg release sets X's pending bit. A release at agent or system scope
  leaves the pending mask alone, and no release ever clears a pending bit.
* A ``STORE`` sets the writer mask to {X}. Every other write (``ADD``,
  ``MIN``, ``MAX``, ``XCHG`` and ``CAS``, which counts as a write even when the
  compare fails) adds X. A ``LOAD`` leaves the mask alone.
* Any write clears the seen bits of the other CUs.
* The entry becomes the most recently used way of its set.

These updates apply to atomics of every ordering, so a relaxed store after a
release fence also resets the writer mask.

An acquire (``ACQUIRE`` or ``ACQ_REL``) from X then decides two things. The
drain set holds every CU other than X that is pending on a touched half of
the entry it hit, plus every CU in the eviction-wait set other than X. The
invalidate flag is left off only when the access hit and every touched half
either had no CU other than X in its writer mask when the access read it, or
had X's seen bit set. A miss always invalidates. For loads and RMWs this is
the same as checking the writer mask after the access's own update, as the
protocol model does. For an acquiring ``STORE`` it also covers the old value
that the store returns.

When the drain set is empty, the response leaves with the pipeline as usual.
Otherwise it is parked in the promotion buffer until the drains are done.

Drains
~~~~~~

Each CU Y has three state bits in the slice. ``cmd_out`` is set while a drain
command to Y is outstanding, from the cycle it is ordered until Y's
drain-done arrives. ``cmd_unsent`` is set while that command still waits for
the reserved response lane. ``fresh`` is set when a wg release from Y was
processed in D after its command was sent, in a later cycle than the send.

A command covers every release from Y processed at this bank up to and
including the cycle in which it was sent, because Y takes its snapshot only
after the command arrives. A waiter on Y therefore waits for the current drain
when Y has no command outstanding (one is ordered at once) or when ``fresh``
is clear. It waits for the next drain when a command is outstanding and
``fresh`` is set.

When drain-done from Y is processed in D, the waits for Y's current drain are
satisfied and the waits for its next drain become waits for the current one.
If any such wait existed, a new command to Y is ordered in the same cycle.
When ``fresh`` was clear, Y's pending bit is cleared in every entry of the
slice. ``fresh`` is cleared either way.

Promotion buffer
~~~~~~~~~~~~~~~~

The buffer has one row of ``sync_slots`` entries per CU, and a parked
response takes the lowest free entry of its CU's row, numbered
``cu * sync_slots + k`` (``d_slot_o``). An entry holds the transaction id, the
invalidate flag, the old value, and for each CU whether it waits for that CU's
current or next drain. An atomic's entry becomes ready when the bank hands
over its old value from A. A fence's entry is ready at once. Ready entries
with an empty wait set leave oldest first by parking order, one per cycle.
Each L1 keeps at most ``sync_slots`` acquire-type accesses outstanding, so a
row never overflows.

Acquire fences
~~~~~~~~~~~~~~

An acquire fence (a fence with ``ACQUIRE`` or ``ACQ_REL`` ordering) from X
uses as its drain set every CU other than X that is pending on any half of any
valid entry of the slice, plus the eviction-wait set. Its response always
carries the invalidate flag. Release and relaxed fences are not detector
operations.

Seen bits
~~~~~~~~~

When X's acquire hit or allocated and its response carries the invalidate
flag, X's seen bit is set on the touched halves as the response leaves. That
happens in D for a response that is not parked, and in the cycle of the
``rsp_valid_o`` handshake for a parked one. While the response is parked, a
write to the same half by another CU cancels the seen bit it would set, and
so does the replacement of the entry. The next acquire by X then needs no
invalidate as long as no other CU has written.

Special cases
-------------

Eviction
~~~~~~~~

The victim of an allocation is the lowest-numbered invalid way, else the
least recently used way whose pending masks are both empty, else the least
recently used way. Evicting an entry with pending CUs orders their drains by
the rules above and adds them to the eviction-wait set with the same current
or next kind. Until those drains are done, every acquire and acquire fence at
this bank from another CU waits for them, because the address that held the
pending bits is gone. An acq_rel atomic that allocates waits for the CUs its
own allocation evicted.

Back-to-back accesses
~~~~~~~~~~~~~~~~~~~~~

The set read in T takes everything written in the same cycle: the D-stage
update of that set (allocation, masks and LRU), the pending clear of a
drain-done in D, and the seen bit set by a parked response leaving. A release
in D and an acquire of the same word in T therefore behave exactly as if they
were a cycle apart. The tag compare runs on the stored tags and on the D-stage
tag in parallel, and a D-stage allocation picks between them late, because
the commit comes from the L2 hit decision in D.

Same-cycle order
~~~~~~~~~~~~~~~~

Several things can happen at one clock edge. The slice resolves them as if
the D-stage operation came first, then the parked response leaving, then the
drain command being sent. In particular, a wg release in D in the cycle its
CU's command is sent is covered by that command, and a write in D cancels the
seen bit of a parked response that leaves in the same cycle.

Ports
-----

The slice is parameterized by ``Cfg`` (``rz_cfg_t``) and the response type
``xrsp_t``. ``SlotW`` is ``log2(num_cu * sync_slots)``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``bank_index_i``
     - in
     - 3
     - index of the bank, a constant tied at the instance
   * - ``t_advance_i``
     - in
     - 1
     - the access in T moves to D at the next edge
   * - ``t_kind_i``
     - in
     - ``rz_xreq_kind_e``
     - request kind of the access in T
   * - ``t_cu_i``
     - in
     - 4
     - its CU
   * - ``t_addr_i``
     - in
     - 40
     - its byte address
   * - ``t_size64_i``
     - in
     - 1
     - 8-byte atomic
   * - ``t_amo_i``
     - in
     - ``rz_amo_e``
     - atomic opcode
   * - ``t_order_i``
     - in
     - ``rz_order_e``
     - ordering
   * - ``t_scope_i``
     - in
     - ``rz_scope_e``
     - scope
   * - ``d_perform_i``
     - in
     - 1
     - the access in D performs: an atomic that hits or replays without error,
       or a committed fence or drain-done
   * - ``d_id_i``
     - in
     - 8
     - transaction id of the access in D
   * - ``d_park_o``
     - out
     - 1
     - the access in D must park its response
   * - ``d_slot_o``
     - out
     - ``SlotW``
     - buffer entry of that response
   * - ``d_inval_o``
     - out
     - 1
     - invalidate flag of the response of the access in D
   * - ``park_valid_i``
     - in
     - 1
     - old value of a parked atomic, from A
   * - ``park_slot_i``
     - in
     - ``SlotW``
     - its buffer entry
   * - ``park_data_i``
     - in
     - 64
     - the old value
   * - ``rsp_valid_o``
     - out
     - 1
     - a parked response leaves
   * - ``rsp_ready_i``
     - in
     - 1
     - the bank takes it
   * - ``rsp_cu_o``
     - out
     - 4
     - its CU
   * - ``rsp_o``
     - out
     - ``xrsp_t``
     - the response (``ATOMIC`` or ``FENCE``, id, old value, ``inval``)
   * - ``cmd_valid_o``
     - out
     - ``num_cu``
     - a drain command to CU y waits for the reserved lane
   * - ``cmd_ready_i``
     - in
     - ``num_cu``
     - the bank sends the command to CU y
   * - ``event_promotion_o``
     - out
     - 1
     - pulse, a response was parked
   * - ``event_drain_cmd_o``
     - out
     - 1
     - pulse, a drain command was sent
   * - ``event_evict_o``
     - out
     - 1
     - pulse, an allocation replaced a valid entry

``d_park_o``, ``d_slot_o``, ``d_inval_o``, ``rsp_valid_o``, ``rsp_o``,
``rsp_cu_o`` and ``cmd_valid_o`` come from registers and do not depend on any
input in the same cycle. Every valid output and event is low while ``rst_ni``
is low. The table has no clear input, so flush and invalidate-all leave it
alone and only reset empties it, because a pending bit may stand for a
release that no drain has reached yet.

Handshake with the bank pipeline
--------------------------------

The bank drives the T ports from its T register in every cycle, whatever the
access is. The slice looks only at atomics, drain-dones and acquire fences and
ignores the rest. ``t_advance_i`` must be high exactly in the cycles in which
the bank's T register loads its D register, so the two D registers hold the
same access. Fill beats never take the D slot, and the install of a fill
line is a replay that the slice sees like any other.

In D, the bank drives ``d_perform_i`` from its hit decision, and the slice
writes its table and per-CU state at the end of that cycle only when it is
high. An atomic that misses, joins a target list or is retried does nothing,
and touches the detector only when it replays. The bank carries ``d_park_o``,
``d_slot_o`` and ``d_inval_o`` down its pipeline. A response that is not
parked gets ``d_inval_o`` as its ``inval`` bit. A parked atomic hands over its
old value with ``park_valid_i`` in A, and a parked fence hands over nothing.
Neither goes into the bank's response queue.

The example shows Y's wg release store of flag F followed in the next cycle by
X's acquire of F, with Y's drain-done arriving later.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Cycle
     - Bank
     - Slice
   * - 1
     - release in T, ``t_advance_i`` high
     - reads F's set, misses
   * - 2
     - release in D, ``d_perform_i`` high. Acquire in T
     - decides to allocate F with Y pending. The acquire's read of F's set
       misses in the table
   * - 3
     - acquire in D, ``d_perform_i`` high. Release in M
     - writes F's entry from the M register. The acquire's D view takes that
       write by bypass and hits, so ``d_park_o`` is high and a command to Y
       is ordered
   * - 4
     - takes the command with ``cmd_ready_i[Y]``
     - ``cmd_valid_o[Y]`` high
   * - 5
     - acquire in A, ``park_valid_i`` with the old value
     - entry becomes ready
   * - n
     - Y's drain-done in D, ``d_perform_i`` high
     - clears Y's waits and Y's pending bits
   * - n+1
     -
     - picks the response
   * - n+2
     - takes the response with ``rsp_ready_i``
     - ``rsp_valid_o`` high, sets X's seen bit on F

A parked response is thus shown two cycles after the drain-done that frees it
is in D, or two cycles after its old value is handed over, whichever is later.

The bank must observe three rules at these ports:

1. At most one bit of ``cmd_valid_o & cmd_ready_i`` is set per cycle, since
   the bank has one response port. A command counts as sent in the cycle of
   its handshake, and the bank must send it on the reserved lane without
   further delay.
2. A parked response taken with ``rsp_ready_i`` must enter the bank's response
   queue in that cycle, ahead of any response to the same CU from an access
   that is in D in that cycle or later. The seen bit it sets relies on this
   order, because a later acquire by the same CU may then leave without the
   invalidate flag.
3. Drain-done reaches D only for a command that was sent. The L1 answers every
   command exactly once, so this holds by construction.

Timing
------

T holds a set multiplexer (8 to 64 sets) and four tag compares. D holds the
victim choice, the mask updates, the drain ordering per CU and the buffer
allocation, and registers its table write (entry, LRU, tag and the pending
clear of a drain-done) with ``d_perform_i`` in an M register. The table is
written from that register one edge later. Every reader takes the M write by
bypass, selected by flops only: T's read of the set, and the D view, which is
the set copied in T with the M write and the seen bit of a leaving parked
response applied. ``d_perform_i`` is the latest input and now goes straight
into a flop for the table, so the L2 decision and the table update do not add
up on one path. It still gates the narrow per-CU drain state and the buffer
allocation in D. The buffer's oldest-first choice over
``num_cu * sync_slots`` entries uses an age matrix and has a stage of its own
before ``rsp_valid_o``. The old values sit in an ``rz_ram_1r1w`` of
``num_cu * sync_slots`` words of 64 bits, which is read as an entry is
picked. Nothing searches a RAM.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Checks
   * - ``hit_onehot_a``, ``hit_current_a``
     - at most one way hits, and the hit taken in T matches the table in D
   * - ``hit_view_a``, ``view_current_a``
     - the hit and the set that D uses equal the table with the M write
       applied, which checks the bypasses
   * - ``copy_current_a``
     - the set copied in T equals the table in D
   * - ``tags_unique_a``
     - no two valid ways of a set hold one tag
   * - ``done_outstanding_a``
     - drain-done arrives only for a command that was sent
   * - ``waits_have_command_a``, ``fresh_waits_need_fresh_a``
     - every waiter has a command to wait for, and a wait for the next drain
       has ``fresh`` set
   * - ``one_command_sent_a``, ``command_held_a``
     - one command sent per cycle, and a waiting command stays until sent
   * - ``no_overflow_a``, ``alloc_free_entry_a``
     - a CU never parks more than ``sync_slots`` responses
   * - ``leave_empty_wait_a``, ``leave_stable_a``
     - a response leaves only with an empty wait set and holds while not taken
   * - ``park_once_a``
     - an old value is handed over once, to a parked atomic
   * - ``no_own_wait_a``, ``oldest_onehot_a``
     - no response waits for its own CU, and one entry is the oldest

Verification
------------

``dv/det`` holds a testbench that plays the bank pipeline and the L1s around
the slice. The bank holds requests in T and retries atomics at random, the
response port and the reserved lane take their outputs at random, and each L1
answers a drain command with drain-done after 2 to 20 cycles. A behavioural
reference model, written from this page, predicts ``d_park_o``,
``d_inval_o``, ``d_slot_o``, the waiting commands, the events and the order
and contents of the parked responses, and checks each in every cycle. An
end-to-end check that knows nothing of the table tracks the release sequence
of every 4-byte half and every drain. It fails an acquire answered before a
drain covering a wg release it read, and an acquire without the invalidate
flag that read another CU's write made after the acquirer's last invalidate.

With ``+no_model`` the testbench skips every comparison with the reference
model and keeps only the end-to-end checks, the directed checks and the
assertions, which shows that a fault is caught without the model's help.

``make test-det`` (in ``dv/det/det.mk``) builds three configurations (CUs x
banks x entries x sync_slots) and runs the directed tests on the first two
and random traffic on three fixed seeds on all three. ``make lint-det`` runs
Verilator ``-Wall`` and slang at 16 CUs with 32 entries per slice, 4 CUs with
32, and 2 CUs with 64.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Case
   * - ``message_passing``
     - X's acquire of Y's wg flag is parked, one command goes to Y, and the
       response leaves with the flag after drain-done
   * - ``own_acquire``
     - Y's acquire of its own flag is not parked and has no flag. A counter
       allocated by an RMW still invalidates
   * - ``two_promoters``
     - two CUs acquire against one releaser, one command serves both, and the
       older leaves first
   * - ``evict_race``
     - a release evicts a pending entry while an acquire of it follows one
       cycle behind, and acquires of other words wait for the evicted CU
   * - ``fresh_drain``
     - a release after the command was sent needs the next drain, and a
       release while the command still waits for the lane does not
   * - ``back_to_back``
     - release then acquire, two releases of one word, and drain-done then
       acquire, each in consecutive cycles
   * - ``shared_word``
     - two 4-byte flags in one 8-byte word keep their own masks
   * - ``agent_release``
     - an agent release leaves a wg release pending
   * - ``seen_bit``
     - the seen bit saves a second invalidate, a write by another CU clears
       it, and a write while the response is parked cancels it
   * - ``fence``
     - a relaxed read and an acquire fence, and a release fence followed by a
       relaxed store
   * - ``barrier``
     - a wg barrier of release RMWs, whose last acquire must invalidate
   * - ``reset``
     - reset in mid-traffic, then an access in the first cycle after it
   * - ``full_row``
     - one CU parks ``sync_slots`` responses against one releaser, the last
       an acquire fence. One command serves them all, they leave in parking
       order after drain-done, and a second round reuses the row
   * - ``random``
     - 12,000 cycles of random atomics, fences and drains on 18 words in
       three sets, then a drain of all traffic

Results of ``make test-det`` and ``make lint-det``:

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Build
     - Directed
     - Random (seeds 1 to 3)
     - Lint
   * - 16 x 8 x 256 x 4
     - 13 of 13 pass
     - 3 of 3 pass
     - clean
   * - 4 x 2 x 64 x 2
     - 13 of 13 pass
     - 3 of 3 pass
     - clean
   * - 2 x 1 x 64 x 1
     - not run (needs 4 CUs)
     - 3 of 3 pass
     - clean

A random run at the default build performs about 7,300 accesses with about
1,100 parked responses, 1,450 drain commands and 950 evictions. A generic Yosys synthesis of the default slice (no ASAP7 mapping and no
timing) gives about 64,500 two-input gates and 14,100 flops, of which 4,096
stand for the old-value RAM and 992 hold tags. Its longest path is 40 gate
levels, from the D-stage copy through the victim choice to the table write.
