Upstream timeline (gep_usched)
==============================

The timeline places every grant from the allocator in OLT time at the receiver.
For a grant of length L to a link with round-trip time RTT, laser-on time ON and
laser-off time OFF, the window starts at

``A = max(next_free, now + LEAD_TQ + RTT)``

and occupies ``ON + SYNC_TQ + L + OFF`` TQ from A. Here ``now`` is the local
time two cycles after the grant is accepted, plus one TQ that covers the
placement pipeline. ``next_free`` then moves to the end of the window, so two
windows never overlap, guards included. When ``next_free`` falls behind local
time it is pulled up to it, so the stored time never ages. When it is more than
2^24 TQ ahead, which only a load of local time can cause, it is pulled back to
local time. All comparisons are modular, so placement is unaffected by the wrap
of local time at 2^32 TQ.

For each placed window the timeline writes one window ring entry and presents
one GATE request to gep_mpcp, in the same cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Normal window
     - Discovery window
   * - GATE start (ONU time)
     - ``A - RTT``
     - ``A``
   * - GATE length
     - ``ON + SYNC_TQ + L + OFF``
     - ``DISC_ON + SYNC_TQ + L + DISC_OFF``
   * - GATE deadline (OLT time)
     - ``start - ONU_PROC_TQ - GATE_TQ``
     - same
   * - Ring arrival
     - ``A + ON + SYNC_TQ``
     - ``A + DISC_ON + SYNC_TQ``
   * - Ring length
     - ``L``
     - ``L + MAX_RTT_TQ``
   * - Next free
     - ``A + ON + SYNC_TQ + L + OFF``
     - ``A + DISC_ON + SYNC_TQ + L + MAX_RTT_TQ + DISC_OFF``

The ring arrival is the time at which the first frame of the burst must reach
the receiver, because the ONU sends idle through laser-on and sync time. A
discovery window is placed with an RTT of zero and stretched by the largest
supported RTT, so any ONU up to that distance lands inside it.

Lead and deadline
-----------------

The lead must cover the wait of a GATE request behind a full MPCP FIFO and the
request held in the timeline's own output register (five GATEs of 25 cycles
with the FEC stretch), one maximum data frame (442 cycles), four cycles of
phase alignment, eight cycles of pipeline and the ONU processing allowance with
one GATE time. The reset values are:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Reset value
   * - Queueing and alignment, 125 + 442 + 4 + 8 cycles
     - 116 TQ
   * - ``ONU_PROC_TQ``
     - 64 TQ
   * - ``GATE_TQ``
     - 5 TQ
   * - ``LEAD_TQ``
     - 185 TQ

When a GATE request is first presented, ``deadline - now`` is at least
``LEAD_TQ - ONU_PROC_TQ - GATE_TQ`` (116 TQ at reset). This is asserted in the
RTL and proved by the formal harness.

Flow control
------------

One grant is placed at a time. The GATE request is presented 7 cycles after
the grant is accepted, and the next grant can be accepted in the cycle after
the GATE request is taken, so a grant every 8 cycles (25.6 ns) is sustained.

Every window takes at least its REPORT allowance on the fiber, 10 TQ or 50
cycles at reset even with no guard bands, and 106 TQ (530 cycles) with the
reset guard bands. The upstream can therefore never use windows faster than
one per 50 cycles, which is more than six times the placement time. With 32
links in a 250 us cycle a grant is needed only every 7.8 us (24,400 cycles).
With 512 links and the shortest windows, one cycle of polling lasts at least
512 x 106 TQ (868 us), while placing its 512 grants takes 4,096 cycles (13 us).

``grant_ready`` is low during a placement, while a GATE request waits for ``gate_req_ready``,
while the ring holds 255 windows, and before ``core_ready``. The GATE request is
held stable until ``gate_req_ready``.

Window ring
-----------

The ring has 256 entries of ``gep_window_t``. ``ring_tail`` is the next slot to
be written and ``ring_head`` (from gep_usmon) is the oldest slot still in use, so
the ring holds ``ring_tail - ring_head`` windows (modulo 256) and at most 255.
The GATE request carries the window's slot.

The read port returns ``ring_rd_data`` exactly two cycles after ``ring_rd_en``
with ``ring_rd_slot``. A slot is readable from the cycle after ``ring_tail``
has moved past it.

Note that a load of local time while a grant is being placed leaves that one
window placed against the old time. You should load local time with the
allocator idle.

Burst-start strobe
------------------

``burst_start`` pulses for one cycle ``BURST_LEAD_CYC`` clock cycles before the
start A of every window, discovery windows included. A is a TQ boundary, so the
strobe fires at the cycle at which ``5 x (A - now.tq) - now.phase`` equals
``BURST_LEAD_CYC``. A window placed with less than that margin (possible only
when ``LEAD_TQ`` is programmed below the strobe lead) strobes at once.

Link timing
-----------

The link-timing table holds RTT, laser-on and laser-off for every LLID, in TQ.
gep_mpcp writes it with ``ltim``, a one-cycle request. The entry is written in
the cycle ``ltim.valid`` is seen and ``ltim_ack`` pulses in the next cycle. A
write that meets a placement reading the same LLID is forwarded to the
placement. Software writes through the configuration bus take the write port in
cycles without ``ltim``.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Reset
     - Description
   * - 0x00
     - LEAD_TQ
     - 15:0
     - 185
     - Lead of a window over local time plus RTT
   * - 0x04
     - SYNC_TQ
     - 15:0
     - 32
     - Receiver sync time
   * - 0x08
     - MAX_RTT_TQ
     - 15:0
     - 12,500
     - Largest supported RTT (20 km)
   * - 0x0C
     - ONU_PROC_TQ
     - 15:0
     - 64
     - ONU processing allowance
   * - 0x10
     - GATE_TQ
     - 15:0
     - 5
     - One GATE with the FEC stretch
   * - 0x14
     - BURST_LEAD_CYC
     - 15:0
     - 64
     - Strobe lead in clock cycles
   * - 0x18
     - DISC_LASER
     - 15:0 on, 31:16 off
     - 32, 32
     - Laser times for discovery windows
   * - 0x1C
     - NEXT_FREE
     - 31:0
     - read only
     - End of the last placed window
   * - 0x20
     - RING
     - 7:0 tail, 15:8 head
     - read only
     - Window ring pointers

Tables
------

A table access is acknowledged within 4 cycles.

.. list-table::
   :header-rows: 1

   * - Table id
     - Name
     - Access
     - Entry bits
     - Reset
   * - 0
     - Link timing
     - read and write
     - 15:0 RTT, 31:16 laser-on, 47:32 laser-off (TQ)
     - 0, 32, 32

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``grant``, ``grant_valid``, ``grant_ready``
     - in, in, out
     - Grant from gep_dba
   * - ``timeline_end``
     - out
     - ``next_free``, the end of the last placed window
   * - ``gate_req``, ``gate_req_valid``, ``gate_req_ready``
     - out, out, in
     - GATE request to gep_mpcp, held stable until taken
   * - ``ltim``, ``ltim_ack``
     - in, out
     - Link-timing write and its one-cycle acknowledge
   * - ``ring_rd_en``, ``ring_rd_slot``, ``ring_rd_data``
     - in, in, out
     - Window ring read, data two cycles after the request
   * - ``ring_tail``, ``ring_head``
     - out, in
     - Next slot written, oldest slot in use
   * - ``burst_start``
     - out
     - One-cycle strobe to the burst-mode receiver

Verification
------------

The unit tests run the timeline with 512 LLIDs and RTTs up to 20 km
(12,500 TQ) against an independent Python model. Every GATE request and ring
entry is compared exactly with the model.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_usched.test_case4_gate_length_and_rtt``
     - Second review case 4 and ``A - RTT`` for RTTs from 0 to 20 km, the
       deadline, and the ring contents read through the ring port
   * - ``test_usched.test_wrap_no_overlap``
     - 120 windows placed across the 2^32 wrap with no overlap
   * - ``test_usched.test_r7_pull_up``
     - Design review R7: ``next_free`` follows local time after it jumps ahead
       or back
   * - ``test_usched.test_r9_deadline_lead``
     - Design review R9: deadline room at every first presentation, and every
       GATE taken before its deadline after waits up to 554 cycles
   * - ``test_usched.test_ring_full``
     - Back-pressure at 255 windows
   * - ``test_usched.test_discovery_and_strobe``
     - Discovery windows and the burst-start strobe of every window
   * - ``test_usched.test_ltim_table_and_forwarding``
     - ``ltim_ack``, software table access, and a write that meets a
       placement
   * - ``test_usched.test_reset_values``, ``test_usched.test_reset_mid_traffic``
     - Reset values, and a reset during placements

Non-overlap, the deadline room and the guard offset of the first data TQ are
checked on the placement stage by a bounded proof (``formal/usched/place.sby``)
of 10 cycles from reset, from any start time, so windows that straddle the
wrap are included. An induction proof has not closed, so the result is
bounded, and ``doc/formal.rst`` gives the reason for the depth. The same
properties are concurrent assertions in the RTL.
