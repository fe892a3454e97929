Microarchitecture
=================

This page describes how the units of Rizhao-SCC talk to each other. What is
seen at the block's own ports is specified in the interface specification
(``interface.rst``). The types named here live in ``rz_pkg``.

Units
-----

.. code-block:: text

   CU ports ──> rz_l1 (x NUM_CU) ──> rz_xbar ──> rz_l2_bank (x NUM_BANKS) ──> rz_mem_port (x max(1, NUM_BANKS/2)) ──> AXI4
                                                                 rz_ctrl <── APB4

Every unit except the control block runs on ``clk_i`` and the synchronized
reset from ``rz_reset_sync``. The top holds every CU and AXI ready low until
one cycle after that reset releases, with an enable flop on the same reset,
and holds ``irq_o`` low with the same flop.

The control block runs on a second output of ``rz_reset_sync``, two flops
with no reset of their own that sample the synchronized reset. It enters
reset two or three edges after ``rst_ni`` falls and leaves it two edges
after the other units, in both cases just after a clock edge. We do this
because the APB master need not be reset with the block, and an
asynchronous clear of the response flops could change ``PREADY`` or
``PRDATA`` inside the master's setup window. ``PREADY`` is the control
block's own access flop, which is low while the block is in reset, so the
top does not gate it. The interface specification gives the edges and the
outcome of a transfer that meets a reset. While the control block is in
reset after the others have left it, its outputs to the units hold their
reset values, so the L1s see the reset configuration and no maintenance
request.

Address map
-----------

A byte address has ``AddrW`` (40) bits. The line address is ``addr[39:6]``.
The bank of a line is ``addr[6 +: log2(num_banks)]`` (no bits with one bank).
Inside a bank the set is the next six line-address bits and the tag is the
rest, so every bank sees 64 sets of 16 ways. The L1 uses ``addr[11:6]`` as its
set index.

Unit boundaries
---------------

Every signal between two units leaves a flop or RAM of the sending unit, or
enters a flop of the receiving unit with no logic in front of it. No signal
has logic on both sides of a boundary, and no path runs through a unit from
an input to an output in one cycle. So each unit can be placed and timed
alone, with only its own logic and one wire in any cycle that crosses a
boundary. The table gives the registered side of every channel.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals
     - Registered in
   * - L1 request
     - ``xreq_valid_o``, ``xreq_o``, ``xreq_banks_o``, ``xreq_lane_o``
     - L1 output register
   * - Request credit return
     - ``cu_req_credit_normal_o``, ``cu_req_credit_reserved_o``
     - crossbar flops, and again in the L1 before use
   * - Response to the L1
     - ``cu_rsp_valid_o``, ``cu_rsp_o``
     - crossbar output register, and again in the L1 before use
   * - Offer to a bank
     - ``bank_req_valid_o``, ``bank_req_o``, ``bank_req_lane_o``
     - crossbar offer register
   * - Bank request ready
     - ``xreq_ready_o``
     - bank flop
   * - Bank outcome
     - ``xreq_done_valid_o``, ``xreq_done_cu_o``, ``xreq_done_lane_o``,
       ``xreq_done_retry_o``
     - bank flops
   * - Bank response
     - ``xrsp_valid_o``, ``xrsp_o``, ``xrsp_cu_o``, ``xrsp_lane_o``
     - bank output register
   * - Response credit return
     - ``bank_rsp_credit_normal_o``, ``bank_rsp_credit_reserved_o``
     - crossbar flops, and again in the bank before use
   * - Memory read request
     - ``mem_rd_valid_o``, ``mem_rd_o``
     - bank flops
   * - Memory read ready
     - ``rd_ready_o``
     - memory port flop
   * - Fill beat
     - ``fill_valid_o``, ``fill_o``
     - memory port flops
   * - Write-back
     - ``mem_wb_valid_o``, ``mem_wb_o``
     - bank flops
   * - Write-back ready
     - ``wb_ready_o``
     - memory port flop
   * - Memory drain
     - ``mem_drain_req_o``, ``drain_done_o``
     - bank flop, memory port flop
   * - Errors to the control block
     - ``err_*`` of the banks, ``rd_err_*`` and ``wr_err_*`` of the ports
     - control block input flops
   * - Detector events
     - ``event_promotion_o``, ``event_drain_cmd_o``, ``event_evict_pending_o``
     - bank flops
   * - Maintenance
     - ``l1_flush_req_o``, ``l1_inval_req_o``, ``bank_maint_req_o``,
       ``bank_maint_invalidate_o``, ``flush_done_o``, ``maint_done_o``
     - flops of the sender
   * - Configuration
     - ``cfg_wcb_high_water_o``, ``cfg_wcb_age_limit_o``
     - control block flops, and again in the L1 before use

The CU request ready (``cu_req_ready_o``) also comes from a flop. While it
is high the L1 takes the request offered in that cycle into a two-entry
request buffer, so a request accepted in a cycle in which a fill takes the
front end waits there. The control block decodes an APB access in its setup
phase, so ``pready``, ``prdata`` and ``pslverr`` in the access phase come
from flops too. An access phase whose setup phase the control block did not
see (it fell into the control block's reset) is decoded then and answered
one cycle later, so the bus never hangs. Only the APB request and flops of
the control block feed those three flops. Every input from another unit
enters a control-block flop first. The error valids, addresses and event
pulses have input flops, and flush done and maintenance done go into the
maintenance state. Those units are cleared by ``rst_ni`` while the control
block still runs for two or three edges, so one of these flops may catch an
input as it changes, and it then has a whole cycle to settle before it can
reach the response. The top still ANDs the CU and AXI readies with its own
enable flop, as described under Units, but not ``pready``.

Credits
~~~~~~~

Both networks count credits at the sender. The L1 keeps a counter for each
bank and lane, and the bank keeps one for each CU and lane. A normal counter
starts at ``xbar_depth`` when reset ends. The reserved request lane has two
slots per (CU, bank) pair (``XreqReservedDepth`` in ``rz_pkg``), so the L1's
reserved counters start at two, and the reserved response lane has one slot,
so the bank's reserved counters start at one. The sender takes a credit in
the cycle it decides to send, which is the cycle it loads its output
register, so it never spends a credit twice. An L1 flit for several banks
takes one credit from the counter of each of them. The crossbar returns a
credit as a one-cycle pulse from a flop, one pulse per credit. On the request
network the pulse for (CU, bank, lane) comes the cycle after the bank
reports the flit's commit. On the response network the pulse for (bank, CU,
lane) comes the cycle after the crossbar's output register for that L1 takes
the flit from its crosspoint. The receiver of a pulse registers it, and the
registered pulse counts as a credit at once: a sender may send when its
counter or its registered pulse holds a credit, and the pulse is added to
the counter in the same cycle. Each (CU, bank) pair sees at most one
request credit and one response credit per cycle, because a bank commits
one flit per cycle and an L1 takes one response per cycle.

Counted this way, a slot is always either a credit at the sender, a flit in
the sender's output register, the wire or the crosspoint buffer, or a
credit on its way back. A reset clears all of them together, because the
L1s, the crossbar and the banks share one reset.

The credit loop of a one-entry normal lane is longer than before the
boundary registers. A flit leaves the L1's output register, is written into
its crosspoint, offered, taken into the bank, decided in D and reported in
the outcome register, and then its credit is registered twice on the way
back before the L1 can pick that bank and lane again, about nine cycles in
all. That is why the reserved request lane has two slots. A releasing CU
whose 16 dirty lines all map to the flag's bank then has three slots to
that bank (two reserved, one normal) instead of two, which keeps a promoted
acquire inside 48 cycles plus 4 per dirty line. Two normal entries would do
the same, at about twice the buffer bits.

Bank request input
~~~~~~~~~~~~~~~~~~

The bank's ready is a flop. While it is high, the bank takes any flit offered
in that cycle, so the crossbar never waits on logic in the bank. The bank
holds taken flits in a two-entry input buffer in front of T and lowers the
ready for the next cycle when the buffer could be full after this cycle.
T takes a buffered reserved-lane flit first, then the older buffered
normal flit, or the offered flit straight from the port when the buffer is
empty, so an idle bank adds no cycle. A reserved head can meet at most two
buffered normal flits and one normal flit standing in the crossbar's offer
register, so it reaches T after at most three free T cycles of normal
traffic ahead of it, against one before the input buffer. The buffered flits
are in the bank pipeline as far as the crossbar is concerned: their (CU,
lane) stays busy until its outcome, and a flit that cannot commit is
reported with retry and offered again, as before. A buffered flit keeps its
place behind the fill replays and the walk, and a reserved-lane flit may go
to T ahead of a normal one in the buffer.

The outcome leaves flops of the bank's M stage, in the same cycle as before
the input buffer. The crossbar still pops a committed head and returns its
credit from the outcome, and still offers a retried head again after it.

Bank response output
~~~~~~~~~~~~~~~~~~~~

The response queue and the detector's drain commands compete for one output
register. The bank loads the register with a response whose CU has a normal
credit in the bank's counter, or with a drain command whose CU has a reserved
credit, and takes that credit at the load. Drain commands go first. The
register can load again in the cycle its flit is on the wire, because the
crossbar always takes a flit sent with a credit, so a bank sends one
response per cycle back to back.

Memory port handshakes
~~~~~~~~~~~~~~~~~~~~~~

The memory port's read and write-back readies are flops, with the same rule
as the bank's request ready: while a ready is high, the port takes the
request offered in that cycle. The port keeps a two-entry buffer per bank for
each of the two channels and arbitrates between the two banks from the
buffers. The bank drives its read request and its write-back head from flops,
so the MSHR's read queue and the write-back queue each get an output register
in the bank. Fill beats leave the port's R register, valid included.

A write-back in the port's buffer of its bank counts as handed over. A read
is compared with that buffer as well as with the queue and the
outstanding-write table, so a refetch of an evicted dirty line never
overtakes its write-back while the write-back waits for the queue. A drain
covers every write-back in the bank's buffer at the port. The bank raises
``mem_drain_req_o`` only once every write-back that was in the bank when the
walk's last visit settled, its write-back output register included, has
been handed over, so every write-back the walk made is covered.

L1 to crossbar
--------------

The L1 sends at most one request flit (``rz_xreq_t``) per cycle. All of its
request outputs come from its output register.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``xreq_valid_o``
     - 1
     - A flit is on ``xreq_o``.
   * - ``xreq_o``
     - ``rz_xreq_t``
     - The flit.
   * - ``xreq_banks_o``
     - ``num_banks``
     - One bit for every bank that takes the flit.
   * - ``xreq_lane_o``
     - ``rz_lane_e``
     - The lane, the same for every bank in the mask.

Every bank whose bit is set takes the flit exactly as if it had been sent to
that bank alone, into its own crosspoint and on its own credit. A flit has
one bit set, except a normal-lane ``RZ_XREQ_FENCE``, which may have several
(see L1 data cache below). The L1 may only load the output register when its
credit counter for the flit's lane is above zero for every bank in the mask,
and it takes one credit from each of them at the load (see Credits above).
There is no ready, because a flit sent with a credit is always taken. The
crossbar fills in the ``cu`` field.

The reserved lane carries only drain lines (``RZ_XREQ_WRITE`` with
``drain`` set) and ``RZ_XREQ_DRAIN_DONE``. A drain line is a line that the
WCB gives up on its own (for a drain, the age limit, the high-water mark or a
store that finds it full) while no normal-lane request of the same line is
out. Such a line waits while an older write of its line is still on the
reserved lane, because a later load of the line tracks only one reserved
write. Every other flit uses the normal
lane, and so may a drain line when the normal lane to its bank holds nothing
but drain traffic.

Besides its kind and ``drain``, a drain line sets only ``id``, ``mask``,
``data`` and a line-aligned ``addr``, and a drain-done sets nothing but its
kind. The crossbar keeps no other field of a reserved-lane flit and delivers
those fields as zero.

Crossbar to L1
--------------

The crossbar delivers at most one response flit (``rz_xrsp_t``) per cycle on
``xrsp_valid_i`` and the L1 always takes it. The crossbar fills in the
``bank`` field. Reserved-lane responses (drain commands) win over normal ones,
and each class is served round-robin over the banks.

Crossbar to bank
----------------

Each bank sees one offered head per cycle on ``bank_req_valid_o`` with the
flit and its lane. The crossbar picks reserved heads first and normal heads
second, round-robin over the CUs in each class, and skips any (CU, lane) head
that is already in the bank. ``bank_req_ready_i`` comes from a flop of the
bank, and while it is high the bank takes the offered flit into its input
buffer (see Bank request input above).

The flit stays at the head of its crosspoint buffer until the bank reports
its fate with ``bank_done_valid_i`` for that CU and lane. With
``bank_done_retry_i`` low the request has committed, so the crossbar pops it
and returns its credit to the CU. With the retry bit set the head stays and
is offered again. A bank reports at most one outcome per cycle, exactly one
per accepted flit.

Bank to crossbar
----------------

A bank sends at most one response flit per cycle from its output register,
with the destination CU and the lane. It may only load the register when its
own credit counter for that CU and lane is above zero, and a flit sent with a
credit is always taken. A credit comes back as a pulse the cycle after the
L1's output register takes the flit from its crosspoint buffer. Drain commands use the
reserved lane and every other response uses the normal lane. A drain command
sets no field but its kind, so the crossbar rebuilds it at the L1 side and
fills in the bank.

Bank to memory port
-------------------

.. list-table::
   :header-rows: 1

   * - Channel
     - Handshake
     - Meaning
   * - ``rd``
     - valid/ready
     - Fetch a line (``line``) for MSHR ``mshr``.
   * - ``fill``
     - valid only
     - One 256-bit beat of a fetched line. ``last`` low is bytes 0 to 31 and
       ``last`` high is bytes 32 to 63. ``err`` marks a beat that came back
       with SLVERR or DECERR. The bank always takes a fill beat.
   * - ``wb``
     - valid/ready
     - Write back a line with ``strb`` as the byte strobe.
   * - ``drain``
     - request and done pulses
     - ``drain_done`` pulses once every write-back the bank handed over before
       ``drain_req``, or in the same cycle, has its B response. A bank has one
       drain outstanding at a time.

The memory port gives every MSHR its own read ID, ``{bank within port, mshr}``,
and writes back on one ID per bank, ``{bank within port, 6'd0}``. A read of a
line is not sent while a write-back of the same line waits in the port's
input buffer, is queued, or is waiting for its B response.

L1 data cache
-------------

The L1 is a three-stage pipeline. The front end picks one operation per cycle
(fill work first, then internal answers, then the CU request) and reads the
tags. Stage 1 compares tags, consults the miss table and the WCB, and reads
or writes the data RAM. Stage 2 answers the CU, which is why the CU never sees
more than one response per cycle. A store hit is a read-merge-write on the
maskless data RAM, so every store takes a second pipeline slot.

CU requests come in through a two-entry buffer behind the ready flop. The
ready falls for the next cycle when the buffer could be full after this one,
counting a request in every cycle in which the ready is high, so it never
looks at the valid. An idle front end takes the offered request straight
into stage 0, and a load hit still takes three cycles. A request that meets
fill work in the front end waits in the buffer. Responses and the two WCB
thresholds are registered before any use, so a response reaches the front
end one cycle after it arrives. The tag RAMs have a write address of their
own, which only fill work drives, so the CU request reaches the tag read
address but never a tag write or the victim choice.

A fill's victim is chosen in its stage 1. Stage 0 registers the valid bits
and the PLRU state of the fill's set, and whether the fill ahead of it, then
in stage 1, installs into the same set. Stage 1 picks the victim from these
registers, so it is the way that stage 0 would have picked, and writes the
tag, clears the way's valid bit and installs the line in the same cycle. A
tag read in that cycle returns the old tag of the set, so the array keeps
the written tag and its way for one cycle and the compare uses it for that
way. The valid bits of a set are read with its tags too, as they will be
after that cycle's updates, so the stage-1 compare starts at registers. The
stage-1 line reaches every tag, miss entry and WCB entry compare, so the
array, the miss table and the WCB each keep a copy of it in a register of
their own. A replay in the cycle after the install takes the victim
straight from stage 1. The fill buffer keeps its head record in a register.

The tag read address is the longest path into the arrays, so we keep it
short. Each fill buffer record carries the set of its miss entry's line,
looked up when the response is pushed, and the entry's address cannot change
before the record leaves. A response that goes straight to stage 0 looks up
its set and whether it is held through a copy of its miss index in the
front end, because the shared response register drives most of the L1.

A fill writes its victim way whether or not it may install, and the loads
waiting on it re-read that way back to back before anything else enters. So a
no-install entry still answers its own loads, and a later store can never
leak into an earlier waiter's answer. A WCB entry stays allocated until the
bank acknowledges it, and its index is the write's ``id``. The drain engine
therefore only has to wait for the entries it marked at the snapshot.

Each bank has an ordered normal queue and a drain queue in the L1, and one
bank whose head has a credit is picked round-robin each cycle. The pick
takes the credit from the L1's counter for that bank and lane and goes into
a pick register, and the next cycle reads the flit from the WCB line or the
miss entry into the output register. A picked WCB line is closed and the
miss fields the flit carries do not change while it is out, so the read can
wait a cycle. The fence step and its order can change, so they are taken at
the pick. The miss table only records that its request is out, so it is
told from a register loaded at the pick, a cycle before the flit leaves and
well before any response can come back. The WCB is told in the pick cycle,
because a drain line that takes the normal lane becomes a normal-lane line
at its send, and the next cycle's stage-1 and side lookups read that. Each
bank works out its WCB entry before the arbiter, and the one-hot grant
selects it. A returned credit sits in its register for one cycle, where it
already counts, and is added to the counter at the end of that cycle. A
normal-lane request for a line whose drain write is on the reserved lane
waits for that write's acknowledgment, so a line is never in flight on both
lanes.

A fence that needs the banks is pushed into the normal queue of every bank
as one descriptor, naming its miss entry. This holds for an acquire fence, a
system-scope release fence and the fence steps of an ordered system-scope
atomic. When the pick's winner sends such a fence copy from its normal head,
every other bank whose normal head is a copy of the same entry joins the
flit, as long as that bank has a normal credit and no drain-done or drain
line is chosen for it in this cycle. The pick takes one normal credit for
each bank of the group and pops each of their heads, and the round-robin
pointer moves past the winner only. A copy that cannot join leaves later,
alone or with other late copies. For example, when every queue's head is the
same acquire fence but bank 5 has no normal credit, one flit goes to the
other seven banks and bank 5's copy follows alone once its credit is back.
With every queue empty the fence reaches all banks in one flit, in the cycle
in which a miss would reach its one bank (``make test-l1``, tests
``fence_group`` and ``fence_split``).

The group is worked out beside the arbiter, not after it. For each bank, a
row holds the other banks whose heads are copies of the same entry and could
send, from a compare of the heads' miss indices. Behind the arbiter the
one-hot grant selects the winner's row with an AND-OR, and the result is ORed
into each bank's credit take, queue pop and pick register bit. Nothing else
is added between the arbiter and those flops.

Stage 1 decides late whether a request allocates a miss entry, which WCB
entry a store writes and what goes to the bank queues, so none of these
decisions enables a wide register directly. The miss table writes the fields
and flags of a new entry into its first free entry in every cycle, and the
allocation only sets the entry's state. The sequencer gives the flag values
from signals that do not wait for the hit or the join. For example, a new
entry holds a sync slot only when it is an atomic or fence that goes out at
once, which a load never is. In the same way the waiting entry in the miss
table's pick takes its bank-wait bits and its reserved-lane hazard in every
cycle, because no one reads them while it waits, and only its state and its
held slot wait for the take. The WCB writes a store's mask and data
one cycle after stage 1, from registers. The next store reaches stage 1 two
cycles later at the soonest, and a line closed in this cycle is read for its
flit two cycles later at the soonest, so nothing sees the difference. A push
into a bank queue lands in a staging register, and in the next cycle the
staged descriptor counts as the tail of its queue, or as its head when the
queue is empty. Its hazard and fence lookups are made once for every bank,
and each bank chooses between them and its head register's lookups at the
end. While the queue behind the head is not full, the slot at its write
pointer is free, so the staged descriptor is written there before the pick
is known, and only the pointers and the count wait for the grant. The CU
request buffer writes a taken request into its free
slot before the front end knows whether stage 0 takes it, and only the count
depends on that. When stage 1 queues nothing, the cycle goes to the miss
table's pick or the WCB's, and the lines of both picks are looked up side by
side, so no lookup waits for that choice. None of these changes the L1's
behaviour at its ports.

The WCB's drain pick and the miss table's pick of a waiting entry come from
registers too. Each is worked out a cycle ahead twice, once over every
candidate and once without the current pick, and both results are
registered. Whether the current pick was closed or taken is registered as
well and chooses between them in the next cycle, so that late decision only
reaches one flop. So a line or an entry can still be handed on every cycle.
The WCB hands out both candidate lines with its select, and the miss table
and the sequencer compare each of them, so the select chooses between
compare results and not in front of the compares. A registered WCB pick
that another request closed meanwhile is dropped for a cycle. The aged flags are set a
cycle ahead, which keeps the age limit exact.

The boundary registers cost a miss two cycles in the L1, one for the output
register and one for the response register. A miss that hits in the L2 spends
seven cycles in the L1 (``make test-l1``, test ``latency``). The credit loop
of a bank and lane gains the output register and the credit register, also
two cycles.

Lines given up for the age limit or the high-water mark take the reserved
lane for a reason. On the normal lane they would queue behind the CU's loads
to the same bank, and when that bank's MSHRs are full each of those loads
waits for a freed MSHR and for the CU's next turn at the crosspoint. A drain
that snapshots such a line waits just as long. With 15 CUs streaming misses
into one bank at 16x8 this held a promoted acquire for 833 to 1,211 cycles
(``promo_drain_mshr_full``). The releasing CU's lines had left for the age
limit on the normal lane, and the first of them reached the bank about 750
cycles after the drain command, behind about ten of the CU's loads, which
the bank refused a dozen times between them. On the reserved lane the same
rounds take 27 to 34 cycles.

Two behaviours go beyond the plan. A write that left on the normal lane
before a snapshot, ahead of a load or atomic of its line or behind a request
of its line that was still out, leaves with ``drain`` low, and the drain
still waits for its acknowledgment. A
system-scope release fence sends ``RZ_XREQ_FENCE`` to every bank after its
drain, so every bank writes back and drains its memory port. A system-scope
release or acq_rel atomic sends the same release fence to every bank after its
drain and waits for every answer before it sends the atomic. A system-scope
acquire or acq_rel atomic keeps its old value, sends an acquire fence to
every bank, and answers the CU only after every fence answer and the flash
invalidate. Every ordered system-scope atomic holds one sync slot from its
first step to its answer, because the detector may park any fence.

Crossbar
--------

Every (CU, bank) pair has a crosspoint at the bank side with a FIFO of
``xbar_depth`` entries for the normal lane and one of ``XreqReservedDepth``
(two) entries for the reserved lane. Every (bank, CU) pair has a crosspoint
at the L1 side with ``xbar_depth`` normal entries and a one-entry reserved
slot. Each bank has two round-robin arbiters (reserved first) and an offer
register, and each (CU, lane) has a busy bit from the offer until its done.
The response network mirrors this with one output register per L1. Each
direction takes exactly two cycles.

The crossbar keeps no credit counters. Each crosspoint has a pulse flop per
lane that is set in the cycle after the crosspoint pops its head, and that
flop drives the credit return port with no gate after it. A request head is
popped when the bank reports its commit, and a response head when the
crossbar's output register for that L1 takes it, so the response pulse goes
out in the same cycle as the flit it frees. Assertions in every crosspoint
check that no push finds its lane full, which is where a sender that sends
without a credit is caught, and that the flits a lane has taken and not yet
returned are exactly the flits it holds plus the pulse going out, never more
than the lane's slots.

A sender names the banks of a request flit in a mask (``cu_req_banks_i``),
one bit per bank. Every flit has exactly one bit set, except a normal-lane
``RZ_XREQ_FENCE``, which may have several, so that one flit carries a fence
to every bank it must reach. The column for bank b takes the flit from CU c
when c's valid and bit b of c's mask are high, on the lane given, and pushes
it into its (c, b) crosspoint just as it would a flit sent to b alone. From
there each copy is on its own. Its bank offers, retries and commits it in
order with the CU's other flits to that bank, and its crosspoint returns its
own credit pulse, so a fence sent to k banks brings back k pulses. The
sender needs a normal credit for every bank in the mask. For example, when
CU 3 sends an acquire fence with the mask 0xFF into an idle 16x8 crossbar,
all eight banks are offered their copies two cycles later. A bank whose
crosspoint from CU 3 still holds older flits, or whose arbiter serves other
CUs first, offers its copy later. Assertions in ``rz_xbar_req_net`` check
that a valid send names at least one bank, that a reserved-lane send names
exactly one, and that a send naming several is a normal-lane fence.

The crosspoint FIFO (``rz_xbar_fifo``) keeps a valid bit per entry, and
every entry whose bit is clear loads the flit on its lane's wires in every
cycle, whether or not anything is sent. An entry's write enable is then its
own valid flop, and a push only sets the valid bit at the write pointer and
moves the pointer, so the sender's valid drives a handful of flops instead
of the enables of every stored bit. This is safe because a sender spends a
credit on every flit, so a push never lands on a full entry. The cost is
switching power, because the free entries of every crosspoint toggle with
every flit on their wires, sent to them or not. The head valid that the
arbiters read is a flop of its own, next to the valid bits.

A crosspoint keeps only the fields its lane carries. The crossbar fills in
``cu`` and ``bank`` itself, so no buffer holds them. A normal request entry
keeps every other field, because a write needs its line and mask and an
atomic its byte address, operands and order. A reserved request entry keeps
a drain-done bit, ``id``, the line address, ``mask`` and ``data``, and the
head is rebuilt with the other fields zero. A normal response entry keeps
``kind``, ``id``, ``data``, ``err`` and ``inval``. The reserved response slot
is only a valid bit, because a drain command carries nothing but its kind.
Assertions at every push check that the slot keeps every field the sender
set. The table counts payload bits only. Valid bits, FIFO pointers, the
pulse flops, the offer registers and the output registers come on top, and
the whole crossbar holds 323,384 flops at 16x8 (counted with Yosys ``stat``
on one bank column and one CU row).

.. list-table::
   :header-rows: 1

   * - Buffer
     - Bits per entry
     - Entries per pair
     - Bits at 16x8, ``xbar_depth`` 1
   * - Request, normal lane
     - 637
     - ``xbar_depth``
     - 81,536
   * - Request, reserved lane
     - 619
     - 2
     - 158,464
   * - Response, normal lane
     - 525
     - ``xbar_depth``
     - 67,200
   * - Response, reserved lane
     - 0 (valid bit only)
     - 1
     - 0
   * - Total
     -
     -
     - 307,200

The normal request entry is not packed further. Reads, fences and atomics
leave most of the line unused, so their order, scope and operation fields
could share it with the write data, but that would save only 16 bits per
entry (2,048 bits at 16x8).

Parts and timing
~~~~~~~~~~~~~~~~

All of the crossbar's flops and logic sit in its parts, the bank columns
(``rz_xbar_req_bank``) and the CU rows (``rz_xbar_rsp_cu``), so that each part
can be placed and timed alone. The glue (``rz_xbar``, ``rz_xbar_req_net`` and
``rz_xbar_rsp_net``) holds no flops and no gates. It takes every L1's valid,
lane and flit to every column, and bit b of every L1's bank mask to column b
only. It takes every bank's valid, CU, lane and flit to every row, ties each
row's index input to its position, and reorders the pulse wires from column
order into CU order and from row order into bank order. A column ANDs each
sender's valid with that sender's select bit and decodes the lane into one
push bit per crosspoint and lane, right next to the crosspoints it enables. A
row does the same after comparing the banks' CU field with its own index. The
index is an input, not a parameter, so all rows are one module.

A column gets its own mask bits rather than the whole mask and an index
input. In the column's own timing run the index would not be a constant, so
picking bit b there would put an eight-way multiplexer on the push path and
eight times as many wires on the column's pins. The inputs are driven from flops
of the L1s and the banks, so the decode, the valid bits of the FIFO entries
and, in a column, the next pick are the only logic behind them, and a part
gets the crossbar's whole share of the cycle for these. No path runs from an input of the crossbar to an output in
one cycle (checked with Yosys on the 2x1 and 4x2 builds, by following every
output back through gates to the flops).

.. list-table::
   :header-rows: 1

   * - Signal between a part and the glue
     - Direction
     - Side of the part
   * - ``cu_index_i`` of a row
     - glue to part
     - tied to the row's position
   * - ``push_valid_i``, ``push_lane_i`` of both parts, ``push_select_i`` of a
       column (bit c is bit b of CU c's mask), ``push_cu_i`` of a row
     - glue to part
     - wire from the crossbar's input, into the send decode and the valid
       bits and pointers of the crosspoint FIFOs, and in a column on to its
       pick registers
   * - ``push_flit_i`` of both parts
     - glue to part
     - wire from the crossbar's input, into the crosspoint storage
   * - ``req_ready_i``, ``done_valid_i``, ``done_cu_i``, ``done_lane_i``,
       ``done_retry_i`` of a column
     - glue to part
     - wire from the crossbar's input, into logic
   * - ``req_valid_o``, ``req_o``, ``req_lane_o`` of a column
     - part to glue
     - offer register
   * - ``rsp_valid_o``, ``rsp_o`` of a row
     - part to glue
     - output register
   * - ``credit_normal_o``, ``credit_reserved_o`` of both parts
     - part to glue
     - pulse flops of the crosspoints

A column's two arbiters pick a cycle ahead. A round-robin pick over 16 CUs
followed by the 619-bit select of the winning head did not fit into one
cycle with the wires of a placed column, so each arbiter's grant is a
register. In every cycle we compute the grant from the values that the head
valid bits, the busy bits and the pointer will hold after the next edge,
and each crosspoint FIFO gives its next head valid (``head_valid_next_o``)
for this. The offer register then selects its flit with the registered
grant, which is the pick an arbiter would make on the registered state in
the cycle of the load, so the order at the ports does not change. For
example, when CU 3's normal head is loaded into the offer register, CU 3 is
marked busy and the pointer moves past it at the same edge, and the grant
registered at that edge already skips CU 3. Assertions check in every cycle
that each registered grant matches a pick made on the current state
(``grant_normal_current_a`` and ``grant_reserved_current_a``). The senders'
valids and the bank's done and ready now reach the grant registers through
the pick, which still fits their share of the cycle (see Synthesis and
timing). A row picks in the cycle it pops, as before, and leaves the next
head valid unread.

Credit loop and throughput
~~~~~~~~~~~~~~~~~~~~~~~~~~

A bank must report done no earlier than the cycle after it accepts a flit. A
given (CU, lane) can be offered again two cycles after the crossbar sees its
done. The credit pulse goes out one cycle after the done, and the L1 can
have the next flit on the wire two cycles after the pulse (its pulse
register and its output register), which is offered two cycles later. With
the bank's done three cycles after it takes a flit, a one-entry lane
therefore carries one flit every eight cycles. A one-entry response lane
carries one flit every four cycles: crosspoint, output register with the
pulse, the bank's pulse register and its output register.

The unit testbench (``make test-xbar``, test ``throughput``) models exactly
these delays: every bank reports done three cycles after it takes a flit,
takes every offer, and spends a returned credit two cycles after its pulse,
and so does every L1. The CUs send every cycle, each to a random bank with a
credit, and every bank sends to CU 0 every cycle it has a credit. The floors
follow from the two loops, capped at one flit per cycle. The delays can be
changed with ``+done_latency`` and ``+sender_delay``, and at 16x8 both depths
still give 1.000 on both networks with a done after two or three cycles and
a sender delay of three.

.. list-table::
   :header-rows: 1

   * - Build
     - Accepted flits per bank per cycle (worst bank)
     - Responses into one L1 per cycle
   * - 16x8, ``xbar_depth`` 1
     - 1.000
     - 1.000
   * - 16x8, ``xbar_depth`` 2
     - 1.000
     - 1.000
   * - 4x2, ``xbar_depth`` 4
     - 0.800
     - 1.000
   * - 2x1, ``xbar_depth`` 1
     - 0.250
     - 0.250

The small builds have too few pairs to fill a bank. At 4x2 a (CU, lane) is
offered at most once every five cycles whatever the depth, so four CUs give
0.8, and at 2x1 each of the two CUs has one flit every eight cycles.

A long drain into a single bank has three lines in flight at ``xbar_depth``
1, two on the reserved lane and one on the normal lane (see Credits above).
The ``promo_latency`` figures (87 cycles at ``xbar_depth`` 1 and 79 at 2 for
16 dirty lines in the flag's bank) were measured before the boundary
registers and the second reserved entry, and have not been measured since.

L2 bank
-------

Accesses flow through five stages, one per cycle. T reads the tags and
matches the MSHRs, D decides hit or miss and reads the data array, M writes
the tag and dirty rows and answers reads, A runs the atomic unit and the
write merge, and W hands merged lines to the write-retire buffer. A request
waits in T while an older access to its set is in D, or in M when that access
writes rows or a line, and W forwards its merged line into the D read.

Tags and dirty masks are stored one row per set, split over four sub-banks by
``set[1:0]`` like the data. A read hit never touches the dirty-mask RAM, and a
dirty mask only counts while its line is partial or dirty.

A line read that finds a partial line, or an atomic whose word is not dirty
there, allocates an MSHR on the line's own way. The way stays partial and
keeps its dirty bytes while the fill is in flight, and later accesses to the
line join the target list as they do for any miss. The fill takes only the
bytes that are not dirty, so the installed line is full and stays dirty, and
the targets then replay in order. The dirty mask is left as it was, so a later
write-back still carries only the written bytes in its strobe. There is no
write-back on this path and exactly one memory read.

For example, a producer's store to bytes 8 to 15 of line L allocates a partial
line without a fetch. A consumer's line read of L then reads L from memory
once and gets bytes 8 to 15 from the store and the other 56 bytes from memory.

The MSHR keeps the bytes its fill must skip in a 64-entry keep RAM. A line
read does not read the dirty row in T, so the allocation reads it late in M,
as a read miss with a dirty victim does, and writes it to the keep RAM from
A. The first fill beat is read from the keep RAM at least one cycle after
that, because the memory read leaves only after the allocation. How the fill
puts the dirty bytes back is described under the data array below.

If the fill of such a line fails, the line is not installed. It stays partial
with its dirty bytes, reads and atomics in the target list get the error, and
writes in it are performed on the partial line. The next read of the line
fetches it again.

Each MSHR has four targets, held in a 256-entry RAM. A write is acknowledged
when it joins a list. A request to an MSHR whose fill failed retries until
that MSHR has drained, rather than joining it. CUs refused an MSHR are owed
one and get freed MSHRs round-robin. A grant holds the MSHR only until the
CU's next access reaches D. If that access does not allocate (it is retried
on a full target list, a walk turn or a drain, or it no longer misses), the
grant lapses and the MSHR is free for anyone, and the CU becomes owed again
only when it is next refused. An owed CU that finds a free MSHR on its own is
no longer owed. The response queue has eight entries and
sends the oldest entry whose CU has a credit, with at most four per CU. When
it runs short of room, a crossbar request is retried and a replay waits in T.

Fill beats do not enter the pipeline. Each beat is registered twice beside
T and D and then written, merged as described under the data array, into
the fill line of its MSHR, so a missed line costs only two pipeline slots
(its crossbar head and the replay of its first target). The last beat makes
the MSHR ready. The replay of target 0 of an MSHR whose fill did not fail
carries an install flag. It enters T like any replay, reads the fill line as
it leaves T, and in D it writes the whole line into the data array, sets the
way ``CLEAN`` (``DIRTY`` for a merged line, which keeps its dirty mask) and
answers its own read or atomic from the fill line. The decision in D treats
the way as already filled, so an atomic as target 0 starts from a clean line
and a read finds no partial line. Target 0 is always the access that
allocated, a line read or an atomic, so the install never carries a write.
Joined targets replay after it in list order and read the installed line
from the array, or from A and W through the usual forwarding. An MSHR whose
fill failed gets no install, and its targets replay as described above.

The way stays pending from the allocation to the last replay, so nothing
else can write it between the fill and the install. An access that reaches
T while the install is in D either joins the list (more targets remain) or,
for a one-target MSHR, finds the MSHR freed by the install, takes the line
state from the D bypass and reads the array one cycle after the install
wrote it.

Filled MSHRs wait in a ready set, one bit per MSHR. A round-robin pick chooses
one ready MSHR a cycle ahead into a pick register, and a head register takes
the pick when it is free and issues the waiting targets of its MSHR in order,
one per cycle, as a FIFO head would. The pick is the lowest ready MSHR at or
above a pointer, or else the lowest ready MSHR, and the pointer then moves one
past it. It is built as two find-first trees of six levels rather than with
``rz_rr_arb``, whose two 64-bit carry chains took most of the cycle. We
register the pick because a pick and the head's last-issue compare do not fit
into one 2.5 ns cycle together. The head leaves T one free cycle after the
last target of each MSHR, so walk visits and reserved-lane drain lines are
never locked out by a long run of replays. With all 64 MSHRs ready and four
targets each, a drain line waits for T at most six cycles (``drain_wait``). A
join into a filled MSHR that is not queued, or that is just leaving the head,
sets its ready bit again. A last beat and such a join can land in the same
cycle, which is why a set replaced the FIFO. Replays of different lines no
longer follow the fill order, which nothing relies on, and an MSHR still waits
behind at most 63 others, so the bound on a walk's wait for one way is
unchanged.

Two banks share a 256-bit port, so to keep the port busy with 200 cycles of
memory latency each bank must finish 0.25 lines per cycle. The table gives
the figures of ``miss_stream`` (``make test-l2``, seed 1), in which all 16
CUs keep four misses each queued at one bank, over 8,000 cycles, with fill
beats in the D slot (before) and with the fill line (now). The second phase
adds 30% stores to lines read a few reads earlier. Slots are D-stage cycles.

==================================  ======  ======  ======  ======
Figure                              Before          Now
----------------------------------  --------------  --------------
\                                   reads   stores  reads   stores
==================================  ======  ======  ======  ======
lines per cycle                     0.181   0.190   0.277   0.280
MSHRs in flight, mean               55.0    50.4    59.7    59.7
MSHR lifetime, cycles               299.5   263.5   213.9   213.5
last fill beat to free, cycles      89.1    54.3    6.6     6.6
slots, head that allocated          1,452   1,551   2,229   2,237
slots, head that hit                0       640     0       908
slots, head refused, no MSHR        1,929   893     3,125   2,048
slots, fill beat                    2,958   3,038   0       0
slots, replay of target 0           1,450   1,519   2,216   2,241
slots, held by a hazard             211     359     430     566
==================================  ======  ======  ======  ======

With two slots per line the pipeline has room to spare, and the 64 MSHRs
become the limit. About 61 of them are not held for owed CUs, and over a
lifetime of 214 cycles they give 0.28 lines per cycle.

Reset
~~~~~

The bank registers ``rst_ni`` once more in four copies, one each for the
front end (input buffer, tag stage, rows and glue), the MSHRs with the walk
engine and write-back queue, the back end (data array, M, A and W and the
response path) and the detector slice. Each copy asserts asynchronously with
``rst_ni`` and releases on the next edge, so the recovery check of every
flop starts at a flop of its own group instead of at the port. The copies
release at the same edge as the bank's enable flop, which held every part
idle in the cycle they add, so the bank's ports behave exactly as before and
its input ready still rises on the edge after the enable.

Boundary registers
~~~~~~~~~~~~~~~~~~

Crossbar flits enter through the input buffer (``rz_l2_req_input``), whose
ready flop and two entries are described under Bank request input above.
T asks the buffer for a flit in every cycle it is free of replays and walk
visits, and the buffer hands over its head or lets the offered flit pass
straight through. The outcome comes from a valid flop of its own in the M
stage, beside the CU, lane and retry flops that were there already.

Responses leave through ``rz_l2_rsp_port``. It registers the crossbar's
credit pulses, keeps a counter per CU for the normal lane (reset to
``xbar_depth``) and a bit per CU for the reserved lane, and tells the
response queue which CUs have a normal credit. A normal credit is taken off
its counter in the cycle its response sits in the output register, so that
the counters do not wait for the queue's pick, and a CU has a credit when its
counter and its registered pulse add up to more than the response in the
register. A drain command with a reserved credit wins the output register,
and otherwise the queue's pick is loaded. The output register is not counted in the queue's
eight entries or its limit of four per CU, because it sends in the cycle
after every load.

The MSHR keeps the oldest memory read in a head register, which an
allocation enters directly when no read is queued. The hold against a
write-back of the same line is checked between that register and the
output register, and the write-back queue's output register is one of the
places checked. The write-back queue keeps its four entries and adds the
output register as a fifth slot, which the write-back room check and the
walk's handover count include. The walk raises the drain request from a
flop in the first cycle of its drain, as before, and the detector's three
event pulses are registered once more in the bank.

The table gives what each register adds to a path. A cycle counts from one
clock edge to the next.

===============================================  ==================
Path                                             Cycles added
===============================================  ==================
L2 read hit, offered flit to response flit       1 (6 in all)
outcome of a flit                                0
response credit loop, at the bank                2 (register, pulse)
request credit loop, at the bank                 0
memory read, allocation to ``mem_rd_valid_o``    1
write-back, A stage to ``mem_wb_valid_o``        1
drain request                                    0
detector events                                  1
===============================================  ==================

A buffered flit waits only while T is taken by replays, walk visits or a
held access, so the figures hold for an idle bank. With one normal credit
per CU (``xbar_depth`` 1) the bank can load a response for a CU again four
cycles after the last one, when the crossbar's output register for that L1
takes each flit in the cycle after it is written.

L2 data array
-------------

The data array of a bank (``rz_l2_data``) has four sub-banks, picked by
``set[1:0]`` like the tag rows. Each sub-bank is two one-port RAMs, one per
256-bit half of the line, addressed by the rest of the set and the way. The
RAMs have no write mask and every write is a whole beat, so each one maps
onto a plain one-port ASAP7 fakeram macro. Read data appears the cycle after
the read and holds until the next read.

==========  =========  ============  =======================================
RAM         Instances  Words x bits  Use
==========  =========  ============  =======================================
data half   8          256 x 256     line data, one port (``rz_ram_sp``)
saved line  1          64 x 512      partial line of each merging MSHR, one
                                     read and one write port
                                     (``rz_ram_1r1w``)
fill line   2          64 x 256      one half of the line of each filling
                                     MSHR, one read and one write port
                                     (``rz_ram_1r1w``)
==========  =========  ============  =======================================

In D, an access reads both halves of its line's sub-bank, or an install writes
both halves with the fill line. The write-retire buffer (``rz_l2_retire``)
holds up to eight merged lines from W, one entry per line, and a second push
of a line overwrites its entry. An entry is written back, both halves at once,
in any cycle in which D leaves its sub-bank alone. A read of a line that is in
the buffer, or is pushed into it in the same cycle, gets the buffered copy
instead of the RAM data. T holds writers while the buffer and the writers
ahead in the pipeline could fill it, so a push always finds room.

The way of a read is known only late in D, after the tag compare, so the
buffer compares it against its eight entries and registers which entry
matched, and the 512-bit line is selected from that entry in M, next to the
RAM data. The entry cannot change at the edge in between. A push to it in the
same cycle would be a push of the read's own line, which is forwarded from
the pushed line instead, and an entry in the sub-bank that D reads is neither
retired nor reused. An install matches the buffer on the way its MSHR
reserved, which comes from a register, so the line enables of the entries
never wait for the tag compare either.

When a fill completes a partial line, the bytes that are dirty must survive
it. We keep a copy of the partial line for that. The allocating read reads
the line in D like any other line read, and in M its newest copy (including
a write still in A or W) goes into the saved-line RAM at the MSHR's index.
Each fill beat reads the saved line the cycle after it arrives, and the
cycle after that the beat is written into its half of the fill line with the
saved bytes under the keep mask and the memory bytes elsewhere. The first
beat always comes after the save, because the memory read leaves after the
allocation. The port sends at most one beat per cycle, so each fill-line RAM
takes at most one write per cycle and a beat never waits. If the retire
buffer still holds the way when the install comes (the victim's line, or
the partial line from before the allocation), the install replaces that
entry with the fill line, so nothing older retires over it later.

For example, if a store left bytes 8 to 15 of line L dirty and a line read
allocated MSHR 5 for L, entry 5 of the saved-line RAM holds the store's bytes.
Fill beat 0 then writes half 0 of fill line 5 as memory bytes 0 to 7 and 16
to 31 with the saved bytes 8 to 15, and beat 1 writes memory bytes only. The
read's replay installs fill line 5 into L's way as a dirty line.

Two other ways were considered, a read-modify-write of each merged beat
through the one port and assembling the line in the retire buffer. Both need
fill beats to wait, and fills cannot wait because the memory port passes R
beats on without a ready, up to one per cycle. A read-modify-write needs a
second array cycle for every merged beat, and with interleaved bursts the
merged beats of different lines in one sub-bank half collide, so it needs a
queue as deep as the merged beats in flight (up to 128). The retire buffer
cannot promise a free entry either, because a sub-bank that D keeps busy
never retires its entries. The saved line has one entry per MSHR and costs
no cycle, so fills keep their rate of one beat per cycle. The full-line load
of ``partial_line_read`` (``make test-top``) took 250 cycles at 2x1 and 249
at 4x2 both with the byte-masked array and with this one. The price is 32
Kbit per bank, 6% of the 512 Kbit of line data, and the fill line costs
another 32 Kbit. Merging each beat in place in one RAM would save the second,
but then a save and a beat could want its one write port in the same cycle,
and neither can wait.

The rule from DR17 is unchanged. A walk skips a way with an active MSHR and
comes back after the fill and its targets, so it never drops a partial line
whose fill is still to be merged.

Memory port
-----------

Each bank has two input buffers at the port (``rz_mem_in_buf``), one for
reads and one for write-backs, of two entries each. A buffer's ready is a
flop. While it is high the buffer takes whatever the bank offers, and the
ready drops for the next cycle when both entries will be in use. One
round-robin arbiter per channel picks between the heads of the two banks'
buffers, so at most one read enters the check stage and one write-back enters
the queue per cycle. The buffers add one cycle to a read and to a write-back,
which is small against the memory latency, and with both banks streaming a
port still reaches 0.5 lines per cycle for reads and for writes (``make
test-mem``, tests ``bw_read`` and ``bw_write``).

Reads go out on one ID per MSHR. Each R beat is registered, and the valid of
its bank is decoded from the ID on the way into its own flop, so fill beats
leave the port from flops. Write-backs pass through an in-order queue whose
data sits in an ``rz_ram_1r1w``, and each waits afterwards in a 128-entry
outstanding-write table until its B response. A write-back takes its table
slot when it leaves its input buffer for the queue. The W burst of a
write-back starts only after its AW.

Every read is compared with the table in the check stage. A read that matches
a write-back is parked in one of four slots until exactly the write-backs it
matched have their B responses, and later reads pass it. A write-back that is
still in an input buffer has no slot yet, so a read whose line matches any
buffered write-back stays at the head of its own buffer until that
write-back has moved into the queue. It then finds the slot in the check
stage and parks. For example, while AWREADY is held low the queue is full,
and a bank that hands over a write-back of line L and a read of L in the same
cycle keeps both in its buffers. The read leaves only after the write-back
has its slot, and goes out on AR after L's B response. The compares use the
low 24 line-address bits, so two lines 1 GiB apart may hold a read longer
than needed but never out of order.

A drain counts the write-backs of its bank in the table and in the bank's
input buffer after the cycle of the request, which includes a write-back
handed over in that cycle. B responses come back in order per bank, so the
drain waits for that many of them and completes one cycle after the last.

Walk engine and system scope
----------------------------

Each bank has a walk engine for flushes (write back every dirty line and
keep it clean) and invalidations (write back dirty lines and drop every
line). Walk visits enter the T stage below replays and above
the crossbar heads, so traffic keeps flowing during a walk. A way whose line
has an active MSHR is skipped, and the walk stays on that set until the fill
and its targets are done. The walk then writes back the bytes that the
targets changed before it drops the line, so a write that was acknowledged
when it joined the list is never lost. A visit that D refuses (the write-back
queue is full) goes back on the list. A partial line holds only dirty bytes,
so a flush writes it back and drops it.

To keep the wait on a busy way short, the walk holds every way of its set
that it still has to visit, including visits on their way to D. A miss never
takes a held way as its victim, and a partial-line refetch into a held way is
retried, so a held way gets no new MSHR. A way is held from the cycle the
walk picks it, so a visit never finds its way with an MSHR in D, which the
``walk`` set of ``make formal`` proves. Ways that need no visit (clean lines
in a flush, invalid ways) leave the list at once and stay free for misses.
Without the hold, a stream of misses into the set could keep handing the way
to new MSHRs, and the walk would never leave the set. While a walk runs, the
last write-back queue slot is kept for its visits, so evictions of crossbar
misses cannot refuse a visit over and over.

After its last visit the engine waits until every write-back of the bank has
reached the memory port, pulses ``mem_drain_req_o`` and waits for
``mem_drain_done_i``. Only then does the request that started the walk get its
response. A walk costs about three cycles per set plus one per visited way,
so at least about 200 cycles.

A fence of system scope (not relaxed) starts a flush walk at every bank when
it releases and an invalidate walk when it acquires. The L1 sends it to every
bank and waits for every answer. A fence or system atomic that arrives while
a walk runs is retried at its crosspoint head.

The maintenance command of the control block reaches the walk engine through
``maint_req_i`` once every L1 has drained its WCB. The engine keeps one such
request queued behind a running walk and starts it from set 0 when it is
idle, so the maintenance walk is always full. The queued request keeps the
engine busy, so no fence can start in between. A maintenance walk parks no
response: after its drain it pulses ``maint_done_o`` and goes idle. The
control block sums the detector's promotion, drain-command and
pending-eviction pulses of all banks into its event counters.

A system-scope atomic of any order always reads its line from memory. On a
hit it writes the dirty copy back first and refetches into the same way. It
performs the operation, writes the line through and waits for the memory
port's drain before it answers, so memory holds the result when the response
leaves. It is retried while an MSHR for its line is active.

Turns for the walk engine are handed out by ``rz_l2_walk_turn``. A CU whose
fence or system atomic is retried is owed a turn, and turns go round-robin to
the owed CUs. While a turn is owed, a newcomer is retried as well, so at most
``num_cu - 1`` walks of other CUs start before an owed CU gets its turn. The
CU with the turn also locks the line of its atomic from its first retry.
Until that atomic starts, another CU's miss or refetch that would allocate an
MSHR for the line is retried, although it may still join the MSHR already
there. For example, when CUs 0 to 7 send system atomics to one word and CUs 9
to 15 keep reading and writing that line, each atomic waits for at most the
walks of the other seven atomic CUs and the one fence CU, and at most one
fill of the line once it has the turn.
