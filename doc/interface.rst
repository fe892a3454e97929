Interface specification
=======================

Rizhao-SCC is the memory side of a GPU with ``num_cu`` compute units (CUs).
Each CU drives one load-store port into its own L1 data cache. The L1s share
``num_banks`` L2 banks through a crossbar, every pair of banks shares one AXI4
memory port, and an APB4 slave gives software its registers. This page
specifies everything that can be seen at those ports. It is written so that a
testbench and a reference model can be built from it alone.

The programming model is scoped release consistency with workgroup (wg),
agent and system scopes. A workgroup runs on one CU, so wg scope normally
stays inside one L1. The block must also give correct results when software
marks synchronization as wg scope and the data in fact moves between CUs.

Configuration
-------------

The build is set by one parameter, ``Cfg`` of type ``rz_pkg::rz_cfg_t``.

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Supported
     - Meaning
   * - ``num_cu``
     - 16
     - 2 to 16
     - CUs, CU ports and L1 caches
   * - ``num_banks``
     - 8
     - 1, 2, 4, 8
     - L2 banks, 64 KiB each
   * - ``det_entries``
     - 256
     - 64 to 256
     - scope-mismatch detector entries, split evenly over the banks
   * - ``sync_slots``
     - 4
     - 1 to 4
     - acquire-type accesses that one L1 keeps outstanding
   * - ``xbar_depth``
     - 1
     - 1 to 4
     - normal-lane crossbar buffer depth per CU and bank
   * - ``wbq_depth``
     - 16
     - 8 to 32
     - write-back data entries per memory port
   * - ``addr_w``
     - 40
     - 40
     - physical address bits

The block has ``max(1, num_banks / 2)`` memory ports. Fixed sizes: L1 16 KiB,
4-way, 64-byte lines, a 16-line write-combining buffer (WCB) and 32 miss
entries. L2 bank 64 KiB, 16-way, 64 MSHRs.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - the only clock (400 MHz target)
   * - ``rst_ni``
     - in
     - logic
     - active-low asynchronous reset
   * - ``cu_req_valid_i[num_cu]``
     - in
     - logic
     - request valid, one per CU
   * - ``cu_req_ready_o[num_cu]``
     - out
     - logic
     - request ready
   * - ``cu_req_i[num_cu]``
     - in
     - ``rz_cu_req_t``
     - request
   * - ``cu_rsp_valid_o[num_cu]``
     - out
     - logic
     - response valid, no ready
   * - ``cu_rsp_o[num_cu]``
     - out
     - ``rz_cu_rsp_t``
     - response
   * - ``axi_req_o[ports]``
     - out
     - ``rz_axi_req_t``
     - AXI4 master requests (AW, W, AR, B and R ready)
   * - ``axi_rsp_i[ports]``
     - in
     - ``rz_axi_rsp_t``
     - AXI4 master responses (B, R and the ready signals)
   * - ``apb_req_i``
     - in
     - ``rz_apb_req_t``
     - APB4 slave request
   * - ``apb_rsp_o``
     - out
     - ``rz_apb_rsp_t``
     - APB4 slave response
   * - ``irq_o``
     - out
     - logic
     - level interrupt, see ``IRQ_ENABLE``

Request and response types are type parameters of ``rz_scc`` with the
``rz_pkg`` structs as defaults.

CU request
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 2
     - ``LOAD`` (0), ``STORE`` (1), ``ATOMIC`` (2), ``FENCE`` (3)
   * - ``addr``
     - 40
     - byte address. Loads and stores use the line ``addr[39:6]`` and ignore
       ``addr[5:0]``. Atomics use the whole address.
   * - ``mask``
     - 64
     - byte mask within the line for loads and stores. Bit ``i`` selects byte
       ``i`` of the line.
   * - ``data``
     - 512
     - store data, byte ``i`` in ``data[8i+7:8i]``
   * - ``amo``
     - 4
     - atomic opcode, see below
   * - ``size64``
     - 1
     - atomic size, 0 for 4 bytes and 1 for 8 bytes
   * - ``operand``
     - 64
     - atomic operand (low 32 bits for a 4-byte atomic)
   * - ``compare``
     - 64
     - compare value of a compare-and-swap
   * - ``order``
     - 2
     - ``RELAXED`` (0), ``ACQUIRE`` (1), ``RELEASE`` (2), ``ACQ_REL`` (3)
   * - ``scope``
     - 2
     - ``WG`` (0), ``AGENT`` (1), ``SYSTEM`` (2). The value 3 is reserved and
       is handled as ``SYSTEM``.
   * - ``tag``
     - 8
     - returned unchanged in the response. The block does not interpret it,
       so the CU may reuse a tag only when it can tell the responses apart.

A load or store with an all-zero mask is legal and gets a normal response.
``order`` and ``scope`` are ignored for plain loads and stores.

Atomic opcodes
~~~~~~~~~~~~~~

Every atomic acts on one naturally aligned 4- or 8-byte little-endian word
``M`` at ``addr`` and returns the old value of ``M``, zero-extended to 64
bits for a 4-byte atomic.

.. list-table::
   :header-rows: 1

   * - ``amo``
     - Name
     - New value of M
   * - 0
     - ``LOAD``
     - unchanged
   * - 1
     - ``STORE``
     - operand
   * - 2
     - ``ADD``
     - M + operand, wrapping at the word size
   * - 3
     - ``SMIN``
     - signed minimum of M and operand
   * - 4
     - ``SMAX``
     - signed maximum
   * - 5
     - ``UMIN``
     - unsigned minimum
   * - 6
     - ``UMAX``
     - unsigned maximum
   * - 7
     - ``XCHG``
     - operand
   * - 8
     - ``CAS``
     - operand if M equals compare, else unchanged

An opcode above 8, or an address that is not a multiple of the size, is an
error. The response carries ``err`` set and data zero, memory is unchanged,
and ``ERR_STATUS`` records an atomic error.

CU response
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 8
     - the request's tag
   * - ``data``
     - 512
     - loads: the line, of which the masked bytes are defined. Atomics: the
       old value in ``data[63:0]``. Stores and fences: zero.
   * - ``err``
     - 1
     - the access failed, see Errors

Every request gets exactly one response. Responses come back in any order.
The response port has no ready, so the CU must take a response in the cycle
it is valid. There is at most one response per cycle on each port.

The CU contract
---------------

The L1 relies on rules that the CU's wait counters already give. A CU runs
any number of wavefronts, and each wavefront is a thread of requests.

* A wavefront issues a release (a release or acq_rel atomic, or a release or
  acq_rel fence) only after every earlier request of that wavefront has its
  response.
* A wavefront issues nothing after an acquire (an acquire or acq_rel atomic,
  or an acquire or acq_rel fence) until the acquire has its response.
* Synchronization variables are accessed only with atomics. A plain access
  and an atomic to the same bytes without ordering between them race, and
  the outcome is free.
* Once ``cu_req_valid_i`` is high it stays high, with the fields held, until
  the request is taken.

``cu_req_ready_o`` comes from a flop, so it never depends on
``cu_req_valid_i`` or ``cu_req_i`` in the same cycle. A request is taken at
every edge at which both are high. The ready can be low in a cycle in which
the L1 has room, so a CU must not rely on a request being taken in the cycle
it is first offered.

Between those points a wavefront may have many loads, stores and atomics
outstanding, and the block may complete them in any order.

What each access does
---------------------

A plain load returns the line from the L1 or, on a miss, from the L2. A plain
store is answered once it is in the L1 and the WCB, where every wavefront of
the CU sees it. Stores are written through to the L2 when the WCB drains. An
atomic is performed at the L2 and answered after its ordering work is done.

.. list-table::
   :header-rows: 1

   * - Access
     - wg
     - agent
     - system
   * - release atomic
     - sent at once, and the L2 records a pending wg release
     - the L1 drains its WCB and waits for every write acknowledgment, then
       sends the access
     - as agent, then every bank writes back its dirty lines and the memory
       ports drain before the access, which is then written through
   * - acquire atomic
     - performed at the L2, which decides on promotion. The L1 invalidates
       when the response says so
     - as wg, and the L1 always invalidates
     - as agent, but the access reads its line from memory, and afterwards
       every bank writes back and invalidates all lines
   * - relaxed atomic
     - performed at the L2 with no ordering work
     - as wg
     - the L2 writes back any dirty copy of the line, reads the line from
       memory, performs the access and writes its result through before it
       answers. No other bank is walked
   * - release fence
     - as agent
     - drain the WCB and wait for the acknowledgments
     - as agent, plus the all-bank write-back and drain
   * - acquire fence
     - sent to every bank. Each bank answers once every other CU with a
       pending wg release there has drained. Then the L1 invalidates
     - as wg
     - as agent, plus the all-bank write-back and invalidate

An acq_rel atomic or fence does both halves, and a relaxed fence is answered
with no effect. Every system-scope atomic reads its line from memory and
writes its result through, so another master polling memory sees a relaxed
system-scope flag store, and a relaxed system-scope poll sees the other
master's write. System-scope atomics are atomic at the L2 and not against
other masters on the AXI side, because AXI4 has no atomic transaction. The L2 is the point of
coherence for agent scope and memory is the point of coherence for system
scope.

Promotion
~~~~~~~~~

When an acquire from CU X reads a value released at wg scope by CU Y, the L2
promotes the synchronization: Y's WCB is drained, X's L1 is invalidated, and
only then does X's acquire complete. The same holds for an acquire fence that
follows a relaxed atomic read of such a value. Software sees only the result:
a cross-CU wg release and acquire synchronize as if both had agent scope.

Latency
~~~~~~~

With no other traffic the block keeps these bounds, counted from the
request's handshake to its response.

.. list-table::
   :header-rows: 1

   * - Access
     - Bound
   * - load that misses the L1 and hits the L2
     - 20 cycles
   * - acquire atomic or fence that is promoted
     - 48 cycles plus 4 for each dirty line in the releaser's WCB
   * - acquire atomic that needs no promotion
     - no more than a relaxed atomic to the same bank

In the default build, uniform random L2 hits from all 16 CUs reach at least
85% of eight line accesses per cycle.

Memory model
------------

The reference model decides correctness with a happens-before relation.

* Program order: a request is issued at the edge at which it is taken.
  Within one wavefront, a request issued after another request's response is
  ordered after it.
* Synchronization: a release (a release or acq_rel atomic) synchronizes with
  an acquire (an acquire or acq_rel atomic) that reads its value or a later
  value in its release sequence. The release sequence of a write is the
  write and every later read-modify-write of the same word in the word's
  total order. An atomic ``STORE`` is not a read-modify-write, so it ends the
  sequence. Every scope synchronizes, whether the two CUs are the same or
  not.
* Fences: a release fence followed in the same wavefront by a relaxed atomic
  write acts as a release of everything ordered before the fence. Requests
  between the fence and the write gain nothing from it. A relaxed atomic read
  followed in the same wavefront by an acquire fence acts as an acquire at the
  fence.
* Same-CU visibility: a load or atomic from any wavefront of CU C that is
  issued after a store or atomic from CU C has its response is ordered after
  that write, because the write is in the L1 and the WCB or already performed
  at the L2. This orders the write itself and not what happened before it.
* Happens-before is the transitive closure of these.

The three rules that every run must keep:

1. No load returns a value older than a write that happens before it. For
   each byte, a load may return the value of any write to that byte (or the
   initial memory contents) that was issued before the load's response,
   unless another write to that byte is ordered between that write and the
   load by happens-before.
2. Atomics to one word are totally ordered and none is lost. Each atomic
   returns the value left by the atomic just before it in that order.
3. Every request gets exactly one response.

While the age drain is enabled, a plain store is also visible to other CUs
in the end without any synchronization. A WCB line older than the age limit
(``WCB_CTRL``) is drained, so an atomic spin on a flag written with a plain
store finishes.

Ordering where requests meet
----------------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - loads and stores of one CU to one line, issued after each other's
       responses
     - in issue order
   * - loads and stores of one CU to one line, both outstanding at once
     - free. The CU must wait for a response to get an order.
   * - store and then atomic from one CU to one word (store answered first)
     - the atomic sees the store
   * - atomic and then load from one CU to one word (atomic answered first)
     - the load sees the atomic's result or a newer value
   * - plain stores from two CUs to one byte without synchronization
     - free. One of the values remains.
   * - plain store and atomic to one byte without synchronization
     - free
   * - atomics to one word from any CUs
     - one total order, see rule 2
   * - responses of one CU
     - any order, matched by tag
   * - reads and write-backs of one line on an AXI port
     - a read is not issued while a write-back of that line is waiting for
       its B response

Waits for the walk engine
~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank has one walk engine. It serves the system-scope fences and
atomics that reach the bank, and while it walks, traffic keeps flowing
through the bank. A request that needs the engine while it is busy waits, and
so does a walk that reaches a line with a fill in flight. Both waits are
bounded, whatever the other CUs keep sending.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Wait
     - Bound
     - Default build
   * - a walk on one way of the set it is visiting
     - the MSHR that holds the way when the walk reaches the set, which is one
       fill and its at most four targets. No new MSHR takes the way before
       the walk has visited it.
     - one fill, and at most 1,536 cycles while every fill ends within 1,024
       cycles of its MSHR allocation
   * - a system-scope fence or atomic at one bank, from its first retry until
       its walk starts
     - at most ``num_cu - 1`` walks of other CUs start first, after the walk
       that was running. A system atomic then waits for at most one MSHR of
       its line.
     - 15 walks

A system-scope atomic with release or acq_rel order also sends a fence to
every bank before it, and one with acquire or acq_rel order sends a fence to
every bank after it. Each of these fences and the atomic itself waits for its
own turn. An acq_rel fence is one walk with one turn. For example, a
system-scope acq_rel atomic takes three turns at its own bank and two at
every other bank.

Every walk ahead of a request is bounded by the first row on each set it
visits. When only system atomics compete for a bank, every walk ahead is one
fill of an atomic's line and one memory drain, so an atomic waits for at most
``num_cu`` fills and drains (16 of each in the default build).

A maintenance command adds one full walk to these bounds. While a bank has a
maintenance walk queued or running, system-scope fences and atomics at that
bank are retried, and they take their turns once it has finished.

Errors
------

.. list-table::
   :header-rows: 1

   * - Cause
     - Response
     - Status
   * - misaligned atomic or unknown opcode
     - ``err`` set, no change to memory
     - ``ERR_STATUS.ATOMIC``, with CU, bank and address
   * - AXI read with SLVERR or DECERR
     - loads and atomics that need the line get ``err`` set. Writes that were
       waiting for the line are still performed and acknowledged
     - ``ERR_STATUS.AXI_RD``, with port and address. An error on either or
       both beats of one read counts as one error
   * - AXI write with SLVERR or DECERR
     - none, because the write was already acknowledged
     - ``ERR_STATUS.AXI_WR``, with port and address

A line whose fill failed is not installed, so a later access retries the
memory read. A partial line whose fill failed keeps its dirty bytes and stays
partial.

AXI4 memory ports
-----------------

Port ``p`` serves banks ``2p`` and ``2p+1`` (bank 0 alone with one bank). The
bank of a line is ``addr[6 +: log2(num_banks)]``. Every transfer is a full
line as an INCR burst of two 256-bit beats (``AxLEN`` 1, ``AxSIZE`` 5) at the
line address. The first beat carries bytes 0 to 31. ``ARID`` is
``{bank within port, MSHR}`` (7 bits), so reads may complete out of order and
their beats may interleave by ID. Write-backs use ``AWID`` ``{bank within
port, 6'd0}`` and carry the line's dirty-byte mask in ``WSTRB``, which may be
partial or zero in either beat. ``AxLOCK``, ``AxQOS`` and ``AxPROT`` are zero
and ``AxCACHE`` is ``4'b0011``. The port accepts ``BRESP`` and ``RRESP``
codes of OKAY, SLVERR and DECERR and never sends exclusive accesses.

APB4 control port
-----------------

The APB4 slave has a 12-bit address and 32-bit data, and it answers every
transfer with no wait states, except one that started before the end of a
reset (see Reset). It decodes a transfer in its setup phase, so a read
returns the register as it was in the setup phase, and a write takes effect
at the edge that ends the access phase. ``PSTRB`` selects the bytes a write
changes. A write with ``PPROT[0]`` low
(unprivileged) is refused with ``PSLVERR`` and changes nothing, and a read is
allowed at any ``PPROT``. An unmapped or misaligned offset answers
``PSLVERR``, reads zero and changes nothing. A write to a read-only register
is ignored and answered without an error. Bits that a register does not
name read zero and ignore writes. The C header ``sw/rz_scc_regs.h`` gives the
same map.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x525A5343
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - [31:16] major, [15:0] minor
   * - 0x008
     - ``BUILD0``
     - RO
     - from ``Cfg``
     - [7:0] num_cu, [15:8] num_banks, [23:16] sync_slots, [31:24] xbar_depth
   * - 0x00C
     - ``BUILD1``
     - RO
     - from ``Cfg``
     - [15:0] det_entries, [23:16] wbq_depth, [31:24] addr_w
   * - 0x010
     - ``WCB_CTRL``
     - RW
     - 0x0400000C
     - [4:0] high-water mark in lines. The WCB drains while it holds more
       lines than this. Values above 16 act as 16. [31:16] age limit in
       cycles. A line older than this drains. Its age counts from the store
       that opened it, so later stores to the line do not hold it back. Zero
       disables the age drain.
       Whatever the settings, a store that finds all 16 lines in use drains
       the oldest line.
   * - 0x014
     - ``MAINT_CMD``
     - WO, RO
     - 0
     - [0] ``FLUSH`` and [1] ``INVALIDATE`` start a command and read zero.
       [8] ``BUSY`` (read-only) is set while a command runs
   * - 0x018
     - ``ERR_PORT``
     - RW1C
     - 0
     - [7:0] AXI read error seen on port p (bit p), [15:8] AXI write error
       seen on port p (bit 8 + p)
   * - 0x01C
     - ``ERR_CU``
     - RW1C
     - 0
     - [15:0] misaligned atomic or unknown opcode from CU c (bit c)
   * - 0x020
     - ``ERR_STATUS``
     - RW1C, RO
     - 0
     - [0] ``AXI_RD``, [1] ``AXI_WR``, [2] ``ATOMIC``, [3] ``MULTI`` (a
       further error after the first), all write-one-to-clear. Read-only
       capture of the first error: [10:8] port, [18:16] bank, [27:24] CU.
       A field that the captured kind does not name reads zero (the port of
       an atomic error, the bank and CU of an AXI error)
   * - 0x024
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - address of the first error, bits [31:0]. It is the byte address of
       an atomic error and the line address of an AXI error
   * - 0x028
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - [7:0] address of the first error, bits [39:32]
   * - 0x02C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [0] ``AXI_RD``, [1] ``AXI_WR``, [2] ``ATOMIC``
   * - 0x030
     - ``EVT_PROMOTIONS``
     - RW
     - 0
     - acquires whose response waited on a drain. An acquire counts once at
       each bank at which it waited, so an acquire fence that waited at three
       banks counts three
   * - 0x034
     - ``EVT_DRAIN_CMDS``
     - RW
     - 0
     - drain commands sent to the L1s. An acquire that needs a CU drained
       and finds a drain command to that CU already out at the bank waits for
       it instead of sending another, unless that CU made a wg release at the
       bank after the command was sent. Then one more command is sent once
       the first is done
   * - 0x038
     - ``EVT_DET_EVICTIONS``
     - RW
     - 0
     - detector entries with pending CUs that were evicted
   * - 0x03C
     - ``EVT_CLEAR``
     - WO
     - 0
     - [0] clears ``EVT_PROMOTIONS``, [1] ``EVT_DRAIN_CMDS``, [2]
       ``EVT_DET_EVICTIONS``. Reads zero

The first error is captured when ``ERR_STATUS[2:0]`` is zero. Later errors
set their own bit and ``MULTI`` and leave the capture alone. The capture
fields and ``ERR_ADDR`` read zero while ``ERR_STATUS[2:0]`` is zero. An error
that arrives in the same cycle as a write-one-to-clear of its bit leaves the
bit set. Such an error is judged against the status as the write leaves it,
so it is captured as the first error when the write clears every set bit of
[2:0]. When several errors arrive in one cycle, AXI read errors win over AXI
write errors, which win over atomic errors, and a lower port or bank index
wins within a kind.
``irq_o`` is high while ``ERR_STATUS[2:0] & IRQ_ENABLE[2:0]`` is not zero.

``ERR_PORT`` and ``ERR_CU`` keep one sticky bit per source beside the
summary in ``ERR_STATUS`` and are cleared on their own, byte by byte under
``PSTRB``. As in ``ERR_STATUS``, an error that arrives with the clear of its
bit leaves the bit set. A write to ``ERR_STATUS`` does not clear them.

Maintenance command
~~~~~~~~~~~~~~~~~~~

Software writes ``MAINT_CMD`` with ``FLUSH`` or ``INVALIDATE`` set (and
``PSTRB[0]`` high) to start a command, then polls ``BUSY`` until it reads
zero. A flush proceeds in three steps:

1. Every L1 drains its WCB. The next step waits until every L1 has reported
   its drain done.
2. Every bank walks all of its sets and writes back every dirty line, which
   stays valid and clean (a partial line is written back and dropped).
3. Each bank's walk ends on the drain of its memory port, so the write-backs
   have their B responses. ``BUSY`` clears when every bank is done.

Invalidate-all does the same, but its walk drops every L2 line after writing
back the dirty ones, and every L1 is flash invalidated in the last cycle of
the command. The scope-mismatch detector is left alone, because clearing it
would lose the pending release of a CU that stores and releases during the
command, and a later acquire would not be promoted.

Both commands run alongside traffic. Every store and atomic that was
answered before the write to ``MAINT_CMD`` is in memory when ``BUSY``
clears. Writes that arrive while the command runs may or may not be covered.
With both bits written the command is invalidate-all. A write of
``MAINT_CMD`` while ``BUSY`` is set is ignored and answered without an
error, and so is a write with neither bit set.

A bank that is already running a walk for a system-scope fence or atomic
when the command reaches it finishes that walk first. The command's walk
waits behind it (a bank queues one maintenance walk) and then starts at
set 0, so it is always a full walk. While the maintenance walk is queued or
running, system-scope fences and atomics at that bank are retried at their
crosspoint head as they are behind any other walk. A reset abandons the
command and clears ``BUSY``.

Event counters
~~~~~~~~~~~~~~

The three ``EVT_`` registers count events of the detector slices summed over
the banks. They are 32 bits wide and wrap to zero, so a counter at
0xFFFFFFFF that sees two events reads 0x00000001. A write presets the bytes
selected by ``PSTRB`` and leaves the others, which lets software start a
counter near the wrap. Writing a one to a bit of ``EVT_CLEAR`` (with
``PSTRB[0]`` high) sets that counter to zero.

An event reaches its counter two cycles after it happens. Events that reach
the counter at the edge that ends the access phase of a write or a clear
(those of the setup phase) are added to the written value or to zero, and
events of the access phase are counted at the next edge. No event is lost to
a write. For example, a write of 0xFFFFFFFE while three events happen in its
setup phase leaves 0x00000001.

Reset
-----

``rst_ni`` resets the whole block, which is one clock domain. Its assertion
resets the L1s, the crossbar, the banks and the memory ports at once, with or
without a clock, and its release reaches them through a two-stage
synchronizer. Counting the first rising edge of ``clk_i`` at which ``rst_ni``
is high as edge 1, that reset releases at edge 2 and every CU and AXI port
may raise its ready after edge 3. The first transfer on a CU request port or
an AXI response channel can complete at edge 4. AXI request channels start
only when traffic needs them. From the assertion of ``rst_ni`` through edge
3, every valid and ready output of these ports is low, so none of them
accepts or starts a transfer.

The control block, which holds the APB port and the registers, takes its
reset from two more flops that sample the synchronized reset. It therefore
enters and leaves reset just after rising edges of ``clk_i``, and
``PREADY``, ``PRDATA`` and ``PSLVERR`` change only just after rising edges,
whatever the timing of ``rst_ni``. We call the rising edges after ``rst_ni``
falls E1, E2 and E3.

.. list-table::
   :header-rows: 1

   * - Event
     - CU and AXI ports
     - APB port
   * - Logic behind the port enters reset
     - when ``rst_ni`` falls
     - just after E2, or just after E3 when ``rst_ni`` falls within a setup
       time of E1
   * - Logic behind the port leaves reset
     - just after edge 2
     - just after edge 4
   * - First transfer can complete
     - edge 4
     - edge 6

The APB master need not be reset with the block. An access phase that ends
at E1 or E2 completes normally, against the registers as they were before
the reset. A read returns their values, and a write takes effect and is then
lost to the reset. An access phase that ends at E3 completes in the same way
if the control block enters reset only after E3, and waits otherwise. Every
other transfer that is under way at the reset, or whose setup phase is
sampled while the control block is in reset or at edges 1 to 4, is not lost.
``PREADY`` stays low, and the transfer completes at edge 6 against the
registers as they are after the reset.

For example, software has written 0x00000010 to ``WCB_CTRL``, and
``rst_ni`` is held low for several cycles. A read of ``WCB_CTRL`` whose
access phase ends at E2 returns 0x00000010. A read whose setup phase is
sampled at edge 2 waits with ``PREADY`` low at edges 3, 4 and 5, and ends at
edge 6 with the reset value 0x0400000C.

``irq_o`` falls with ``rst_ni``, without a clock, and stays low after the
reset until ``ERR_STATUS[2:0] & IRQ_ENABLE[2:0]`` is not zero again.

Unlike the rest of the block, the control block needs a running clock to
enter reset. At power-up its flops start undefined, and so do ``PREADY``,
``PRDATA`` and ``PSLVERR``. They are defined once ``clk_i`` has made three
rising edges with ``rst_ni`` low, or two if the clock starts only after
``rst_ni`` rises, and the APB master must keep ``PSEL`` low until then.

A write of ``MAINT_CMD`` that completes between the assertion of ``rst_ni``
and the control block's reset starts a command for units that are already in
reset. The command is lost, and the control block forgets it when it
resets, so ``BUSY`` reads zero after the reset.

A reset in mid-traffic abandons every outstanding request without a
response, loses the contents of the L1s, the WCBs and dirty L2 lines, and
abandons outstanding AXI transactions. The CUs and the memory system behind
the AXI ports must be reset with the block. Register values return to their
reset values.
