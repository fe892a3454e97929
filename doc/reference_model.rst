Reference model
===============

The reference model is a C library (``dv/model/rz_ref.c``) that the
testbench calls over DPI-C. It sees every request when its handshake
completes and every response when it is sampled, and it knows nothing about
the caches. From that stream alone it decides, for each byte a load returns,
whether the memory model in the interface specification allows that value. It
also rebuilds the order of the atomics on every word and checks that each
request gets exactly one response.

Threads and clocks
------------------

We treat each (CU, wavefront) pair as one thread, so a 16-CU build has at
most 256 threads. Every call into the model takes a sequence number. A
request is known by the sequence number of its issue, and it also records the
sequence number of its response.

Happens-before is kept as vector clocks. A clock holds, for each thread, the
sequence number up to which that thread's answered requests are in the past,
plus a short list of single requests that are in the past on their own (a
release atomic, or a store seen through the same-CU rule, whose own thread
has earlier requests that are not). Each request stores the clock of its
issue, which is everything that happens before it.

The edges are the ones in the Memory model section of the interface
specification:

.. list-table::
   :header-rows: 1

   * - Edge
     - How the model applies it
   * - program order
     - a request's clock covers every request of its wavefront answered
       before it was issued
   * - release and acquire
     - a release atomic carries its issue clock and itself. An acquire
       atomic that reads it, or a later value in its release sequence, joins
       that clock into its wavefront when it is answered
   * - release fence
     - a relaxed atomic write issued after the fence's response carries the
       fence's issue clock and itself
   * - acquire fence
     - the clocks found by relaxed atomic reads answered before the fence was
       issued are joined when the fence is answered
   * - release sequence
     - every later read-modify-write on the word passes the clock on. An
       atomic ``STORE`` starts a new sequence
   * - same CU
     - a load or atomic of CU C issued after a store of C was answered has
       that store and its past in its own past. An answered atomic write of C
       is in the past of such later requests too, without its own past
   * - scope
     - ignored, so a cross-CU wg release and acquire synchronize

Note that the fences are the points that synchronize. Requests issued between
a release fence and the relaxed write are not covered, and requests issued
between a relaxed read and the acquire fence gain nothing. This is the
weaker of the two readings of the fence rule, and it matches what the L1
does: only the fence drains the WCB or invalidates.

Allowed values of a load
------------------------

For every byte the model keeps the list of writes to it: plain stores from
their issue, atomic writes from their issue with the value filled in at their
response, and the initial contents given with ``rz_ref_mem_init`` (zero
otherwise). When a load is answered, each masked byte is judged on its own.

A write is ruled out when another write to the same byte happens before the
load and the first write happens before that other write. The initial value
is ruled out as soon as any write to the byte happens before the load. Every
other write in the list may be returned, because it was issued before the
response. Racing writes are therefore all allowed, and so is an old value
when no synchronization links the load to the newer write.

For example, cu0 stores 0x11 to byte 0 and then does a release store of 1 to
a flag. cu1 does an acquire load of the flag and reads 1, then loads byte 0.
The store of 0x11 is now in the load's past, so the initial 0x00 is ruled out
and only 0x11 passes. Without the acquire, both values pass.

If the value read can only have come from an atomic that is still in flight,
the byte is held back and decided when that atomic is answered. An atomic
reads its word the same way when the word also takes plain stores.

Atomics and their order
-----------------------

Each naturally aligned word that atomics use gets its own chain. Only the
answered old values are visible, so the model rebuilds the order from them.
For every atomic it computes the new value from the old one with the opcode
semantics of the specification (4-byte words wrap at 32 bits and compare
signed for ``SMIN`` and ``SMAX``).

An atomic that changes the value is appended once the chain's latest value
equals its old value. It must not come before an atomic that happens before
it, and its predecessor must have been issued before its response. Atomics
answered out of order wait until their predecessor arrives. Atomics that
read equal values (an A-B-A pattern such as a lock) can be appended in the
wrong place, so such entries are marked and the order is searched again once
no atomic on the word is in flight. If no order uses every atomic, an update
was lost or an old value is wrong, and the model reports the atomics with the
value they read.

An atomic that leaves the value unchanged (a ``LOAD``, a failing ``CAS``, or
a ``MIN`` that loses) must read a value that the chain holds after the
latest atomic that happens before it. While part of the chain is still a
guess, a value that rule 1 allows against the chain's writes is accepted. The synchronizing clock of an acquire
is the meet of the clocks of every write it may have read from, so an
ambiguous read never adds a happens-before edge that may not exist.

Mixed blocks
~~~~~~~~~~~~

A word can also take plain stores, or atomics of the other size on the same
bytes. The chain above cannot describe that, so we then order the naturally
aligned 8-byte block around the word instead. We call the word and its
block mixed once one of these holds:

* a plain store writes bytes of a word that atomics have already used,
* a plain store to the word's bytes was issued before its first atomic,
* an 8-byte atomic and a 4-byte atomic overlap.

Every block that atomics use records its atomics and the plain stores that
write its bytes, starting with the stores still in the byte histories when
its first atomic is issued. The initial contents give the starting bytes.
Once the block is mixed, the model looks for one order of all of these
events in which every atomic reads exactly the bytes that the events before
it left, and in which u comes before x whenever

* u happens before x (so a store of CU C comes before a later atomic of C),
  or
* u is an atomic that was answered before x was issued.

An atomic is performed at one instant between its request and its response,
which gives the second edge. A store has no such bound, because it can sit in
its CU's WCB long after its response, so a store that is never read can go
anywhere after its request. Two 4-byte atomics on the two halves of a block
share the order too. This costs nothing, because they do not touch the same
bytes.

For example, cu0 does an 8-byte ``XCHG`` of 0x11 and is answered with 0.
Later cu1 issues a 4-byte ``ADD`` on the low half and reads 0. The byte rule
below allows that value, since nothing synchronizes the two CUs, but the
``XCHG`` was answered before the ``ADD`` was issued, so no order exists and
the model reports a lost or reordered atomic under rule 2.

The search runs when no atomic on the block is in flight and its history has
doubled since the previous search, and once more in ``rz_ref_final``. It is
a depth-first search over the next event to place. An atomic that leaves the
bytes unchanged is placed at once. Otherwise the search tries the atomics
that can read the current bytes, in the order of their responses, then the
stores that let a waiting atomic read its value, then the other stores.

Three things keep the search short.

* Dead ends are remembered by the set of placed events and the eight bytes,
  in a table that grows as needed, so no point of the search is explored
  twice.
* A byte that an atomic read is pinned once no unplaced event can still
  write that value there. A writer does not count when it must come after
  the atomic, or when it must come before another write of the byte that
  must itself come before the atomic. A pinned byte may not change until
  its atomic is placed, so a wrong choice fails at once instead of many
  events later. For example, if cu2's ``XCHG`` read 0x5e in byte 4 and the
  only store that wrote 0x5e there is placed, then any event that writes
  byte 4 before the ``XCHG`` ends that branch. The pin fails as soon as it
  is set if an unplaced event that must come before the ``XCHG`` writes
  another value to byte 4.
* The search restarts with a new order of the stores after slices of the
  step limit that follow the Luby sequence (1, 1, 2, 1, 1, 2, 4, ... times
  1,024 steps). The first order is by deadline (the earliest response among
  the atomics the store must precede), the second by request, and the
  others are drawn from the restart number, so a run is repeatable. Every
  second drawn order also drops the preference for stores that let a
  waiting atomic read its value. A store
  can sit in its CU's WCB for hundreds of cycles, and one store placed too
  early can cost more steps than the limit, so no one order suits every
  history. The dead ends found before a restart are kept.

A slice that ends before its steps run out has decided, either with an order
or with the proof that none exists. An order that is found is replayed from
the starting bytes before it is trusted, and one that does not hold is
reported as undecided, because it would be a fault of the model. A block that has no order is reported
once as a rule 2 violation, with the end of the longest order found and the
atomics that cannot follow it.

The atomics of a mixed word are also judged byte by byte like loads, and
they do not synchronize. Their acquire and release edges are dropped, which
can hide a violation but never invent one.

At the end, ``rz_ref_word_value`` gives the last value of a word, and
``rz_ref_check_line`` compares a drained line with the model. Each byte must
hold a write that no other write to it happens after, and an atomic word must
hold the end of its chain.

Responses and errors
--------------------

Requests are matched by CU and tag. A response for a tag with nothing
outstanding, a second response and a request still outstanding at
``rz_ref_final`` are rule 3 violations. The data of store and fence
responses is not checked.

.. list-table::
   :header-rows: 1

   * - Request
     - ``err`` allowed when
     - Otherwise
   * - misaligned atomic or opcode above 8
     - always, and it must be set with data zero
     - violation, and memory must be unchanged
   * - load or atomic on a poisoned line
     - ``rz_ref_poison_line`` was called for the line
     - violation
   * - store or fence
     - never
     - violation

An atomic answered with ``err`` is taken as not performed.

Testbench use
-------------

.. list-table::
   :header-rows: 1

   * - Function
     - Use
   * - ``rz_ref_init(num_cu, num_banks)``
     - clears all state, also after a reset of the block
   * - ``rz_ref_mem_init(line, data)``
     - initial contents of one line
   * - ``rz_ref_poison_line(line)``, ``rz_ref_unpoison_line(line)``
     - marks a line whose reads may fail
   * - ``rz_ref_issue(...)``
     - at each request handshake. Returns the number of testbench errors
       found (a tag still outstanding, a CU contract broken)
   * - ``rz_ref_complete(cu, tag, data, err, cycle)``
     - at each response. Returns the number of violations found
   * - ``rz_ref_final(cycle)``
     - missing responses and the last search of every chain
   * - ``rz_ref_check_line(line, data, cycle)``
     - final memory contents of one line after the caches are drained
   * - ``rz_ref_word_value(addr, size64, value)``
     - last value of an atomic word, returns 0 when it is not known
   * - ``rz_ref_errors()``, ``rz_ref_rule_errors(kind)``
     - violation counts (kind 0 err, 1 to 3 the rules, 4 testbench use, 5
       order searches that ran out of steps)
   * - ``rz_ref_report()``, ``rz_ref_set_print_limit(n)``
     - summary lines, and how many violations are printed in full

Every violation is printed as one line with the cycle, the rule, the request
(CU, wavefront, tag, operation, address and the cycles it was issued and
answered) and the value seen, followed by the allowed values or the chain and
the writes involved. Violations past the print limit are still counted.

Limits
------

A write is dropped from a byte's list once it is ruled out for every thread
and for every load in flight. A thread that has never issued anything may
read any old value, so a CU that stays idle keeps the lists long. A list
that grows past 64 writes is cut to 32, and the values cut off are accepted
from then on for that byte. The report counts these cuts and the bytes accepted unchecked.

A chain keeps at most 1,024 entries, and its search for an order stops after
two million steps. The search of a mixed block stops after one million steps
in all. A search that stops there is reported as undecided (kind 5). It
counts as a violation, so the test fails, but it says nothing about the
design until the history has been decided some other way. The report line
``block order search`` gives the steps and time of the block searches and
the number left undecided. A block keeps at most 2,048 events.
Past that, and when a byte history of the block was cut before its first
atomic, the block is left unordered, and the report counts such mixed
blocks. ``rz_ref_word_value`` and ``rz_ref_check_line`` do not give or check
the final value of a mixed word, because several orders can fit.

The C unit tests in ``dv/model/test`` run with ``make test-model``. Besides
hand-made histories they replay generated histories from a memory that
performs each request at one instant, with and without per-CU caches, and
check that these pass and that a corrupted load, a corrupted atomic and a
dropped response are caught. A mixed variant puts atomics of both sizes and
plain stores on the same 16 bytes, and two mutations of it must be caught in
every run: an atomic whose write is lost, and an atomic performed on the
bytes as they were before the previous atomic. A run counts once an atomic
issued after the mutated one was answered has read the bytes with no store
landing on them first. A caught mutation must be a rule 2 violation, not an
undecided search. The busy variant runs sixteen threads on eight CUs
(``generated_mixed_busy_histories``), where an earlier version of the search
ran out of steps on seeds 6 and 7 without caches, and the lost-atomic
mutation must be caught there too.

Setting ``RZ_REF_TRACE`` to a file name makes the model write every call it
gets to that file, one line each. ``make model-replay`` builds
``build/model_c/replay_rz_ref``, which replays such a trace without the
simulator and prints the same report, which helps when a search needs a
closer look. ``make model-mixed-sweep`` runs ``sys_mixed_words`` at 4x2 for
seeds 1 to 10 (``REFMODEL_SWEEP_SEEDS``) and prints the search line of each
run.
