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

Every unit runs on ``clk_i`` and the synchronized reset from ``rz_reset_sync``.
The top holds every ready on its boundary low until one cycle after that
reset releases.

Address map
-----------

A byte address has ``AddrW`` (40) bits. The line address is ``addr[39:6]``.
The bank of a line is ``addr[6 +: log2(num_banks)]`` (no bits with one bank).
Inside a bank the set is the next six line-address bits and the tag is the
rest, so every bank sees 64 sets of 16 ways. The L1 uses ``addr[11:6]`` as its
set index.

L1 to crossbar
--------------

The L1 sends at most one request flit (``rz_xreq_t``) per cycle with
``xreq_valid_o``, the bank index ``xreq_bank_o`` and the lane
``xreq_lane_o``. It may only send when the credit bit for that bank and lane
(``xreq_credit_normal_i[bank]`` or ``xreq_credit_reserved_i[bank]``) is set.
There is no ready, because a flit sent with a credit is always taken. The
credit bits come straight from flops in the crossbar, so the L1 may use them
combinationally to pick a bank. The crossbar fills in the ``cu`` field.

The reserved lane carries only drain lines (``RZ_XREQ_WRITE`` with
``drain`` set) and ``RZ_XREQ_DRAIN_DONE``. Every other flit uses the normal
lane, and so may a drain line when the normal lane to its bank holds nothing
but drain traffic.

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
that is already in the bank pipeline. ``bank_req_ready_i`` takes the offered
flit into the pipeline and must not depend on ``bank_req_valid_o``.

The flit stays at the head of its crosspoint buffer until the bank reports
its fate with ``bank_done_valid_i`` for that CU and lane. With
``bank_done_retry_i`` low the request has committed, so the crossbar pops it
and returns its credit to the CU. With the retry bit set the head stays and
is offered again. A bank reports at most one outcome per cycle, exactly one
per accepted flit.

Bank to crossbar
----------------

A bank sends at most one response flit per cycle, with the destination CU and
the lane. It may only send when the crossbar's credit bit for that CU and lane
is set, and a flit sent with a credit is always taken. A credit comes back
when the L1 takes the flit from its crosspoint buffer. Drain commands use the
reserved lane and every other response uses the normal lane.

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
       ``drain_req`` has its B response. A bank has one drain outstanding at a
       time.

The memory port gives every MSHR its own read ID, ``{bank within port, mshr}``,
and writes back on one ID per bank, ``{bank within port, 6'd0}``. A read of a
line is not sent while a write-back of the same line is queued or waiting for
its B response.
