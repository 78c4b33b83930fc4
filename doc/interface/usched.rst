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
time it is pulled up to it, so the stored time never ages. A load of local time
(``now_loaded``) sets ``next_free`` to the loaded time, back or forward, so the
allocator's pacing goes on at once in the new time base. When ``next_free`` is
more than 2^24 TQ ahead, which only a load that meets a placement can leave, it
is pulled back to local time as well. All comparisons are modular, so placement is unaffected by the wrap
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
with the FEC stretch), the largest frame that the block sends, four cycles of
phase alignment, eight cycles of pipeline, the transmit path from gep_dss to
the XGMII pins and the ONU processing allowance with one GATE time. gep_dss
judges a GATE against the time its DA leaves the pins, 3 TQ after the clock
in which it is offered (gep_dss page), so the transmit path counts 15 cycles.

The largest frame is a data or host frame of 2,000 bytes from the DA to the end
of the payload, so B is 2,004 bytes with the FCS. With the gap rule of gep_mac
at IPG_NUM 32 and IPG_DEN 223, and the accumulator left at its largest
remainder of 891 by the frames before, it takes 579 cycles from its Start word
to the next Start word.

.. list-table::
   :header-rows: 1

   * - Part
     - Cycles
   * - Preamble
     - 2
   * - 2,004 bytes and the Terminate, ceil(2,005 / 4)
     - 502
   * - Minimum gap
     - 3
   * - Stretch, floor((891 + 2,004 x 32) / (4 x 223))
     - 72
   * - Total
     - 579

A 64-byte GATE takes 2 + 17 + 3 + floor((891 + 64 x 32) / 892) = 25 cycles
by the same rule. The reset values are:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Reset value
   * - Queueing, alignment and transmit path, 125 + 579 + 4 + 8 + 15 cycles
     - 147 TQ
   * - ``ONU_PROC_TQ``
     - 64 TQ
   * - ``GATE_TQ``
     - 5 TQ
   * - ``LEAD_TQ``
     - 216 TQ

When a GATE request is first presented, ``deadline - now`` is at least
``LEAD_TQ - ONU_PROC_TQ - GATE_TQ`` (147 TQ at reset). This is asserted in the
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
window placed against the old time, and windows placed before a load keep
their old times. You should load local time with the allocator idle.

Burst-start strobe
------------------

``burst_start`` pulses for one cycle ``BURST_LEAD_CYC`` clock cycles before the
start A of every window, discovery windows included. A is a TQ boundary, so the
strobe fires at the cycle at which ``5 x (A - now.tq) - now.phase`` equals
``BURST_LEAD_CYC``. A window placed with less than that margin (possible only
when ``LEAD_TQ`` is programmed below the strobe lead) strobes late, within the
bound given below.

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
     - 216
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
     - 36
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

Dual-rate upstream
------------------

Every window has a rate. A normal window takes the rate of its link from bit
48 of the link-timing entry, which ``ltim.rate`` writes at registration, and a
discovery window takes ``grant.rate``. The rate chooses the sync time and the
strobe lead, and it is written into the window ring entry (``rate``) and sent
with the GATE request (``gate_req.rate``). A, the GATE start, the deadline and
every time in the ring stay in fiber time at the receiver for both rates.

=============== ============== =======================
Quantity        10 Gb/s        1 Gb/s
=============== ============== =======================
sync time       SYNC_TQ        SYNC_1G_TQ
strobe lead     BURST_LEAD_CYC BURST_LEAD_1G_CYC
receive delay   RX_DELAY_10G   RX_DELAY_1G
=============== ============== =======================

The sync time of the window's rate takes the place of SYNC_TQ in the window's
length, its ring arrival and its next free time, for normal and discovery
windows alike.

Receive delay
~~~~~~~~~~~~~

gep_usched holds the receive delay D of both rates in clocks. It splits each
into whole TQ and the remaining clocks by a multiply by a constant, which is
exact below 16,384 and takes three clocks after a write, and it sends both
forms to gep_mpcp and gep_usmon on ``rx_delay``. The split is reset to zero
with the unit and carries the reset values of D from the third clock after
reset, long before ``core_ready``. The gaps below follow one clock after the
split. Change D only while the ring is empty and both enables of gep_dba are
clear, because windows placed before the change keep the old values in their
gap and their receive-select time.

Rate-change gap
~~~~~~~~~~~~~~~

A window's last byte reaches gep_rs at its end plus the D of its rate. Where a
window follows one of another rate with a larger D, gep_usched places it at
least the difference later, or its first words would reach gep_rs while the
tail of the previous window is still draining. For a new window of rate n
after a window of rate p, the arrival time becomes

``A = max(next_free + G, now + LEAD_TQ + RTT)``

with ``G = ceil((D_p - D_n) / 5)`` TQ when D_p is larger than D_n and
``G = 0`` otherwise. p is the rate of the last placed window, 10 Gb/s after
reset, and next_free is taken after its pull-up to local time. The gap counts
as guard time. It is neither granted nor part of the GATE length, and
next_free moves past the window alone. With the reset values a 10 Gb/s window
after a 1 Gb/s one has a gap of ceil(653 / 5) = 131 TQ, and a 1 Gb/s window
after a 10 Gb/s one has none.

Two invariants hold for every pair of consecutive windows, with every mix of
rates and guards included, and the RTL must assert both.

* The later window starts no earlier than the end of the earlier one, in
  fiber time.
* The later window's start plus its D is no earlier than the earlier window's
  end plus its D, in clocks.

The second makes the receive-select times and the window closes of gep_usmon
come in ring order. The gap is taken off the candidate ``now + LEAD_TQ + RTT``
in the stage before the comparison with next_free, so placement keeps its
timing and its rate of one grant every 8 cycles.

Receive select
~~~~~~~~~~~~~~

gep_usched sends one ``rx_sel`` pulse with the rate for every placed window,
withdrawn windows included, in ring order. The pulse comes in the clock at
which ``5 x now.tq + now.phase`` equals ``5 x A + D`` of the window's rate,
modulo ``5 x 2^32``, where A is the window's start before laser-on. By the
second invariant no two pulses fall in one clock. A is at least LEAD_TQ
ahead of local time when the window is placed, so the pulse is never late.
The pulse does not depend on ``ring_head``, so a window whose slot the monitor
has already freed still gets its pulse.

The receive select and the strobe each follow the ring with a read pointer of
their own. They share a table of window starts, written with the ring, whose
read port they take in turns. Each keeps the next two windows counted down in
parallel. The table holds A modulo 2^31 beside the rate, so after a load of
local time by 2^30 TQ or more the pulses of windows placed before the load
come at no defined time, which adds to the note on loads above.

The switch is safe while every window keeps these bounds. The margins count
the 0 to 3.5 clocks of the 1 Gb/s path and its Terminate word.

================================================ ============================ ===================
Word                                             Bound                        Margin at reset
================================================ ============================ ===================
first frame of the new window, after the switch  ``5 x (ON + SYNC) - 2``      303 clocks (1 Gb/s),
                                                 clocks, at least 1           198 (10 Gb/s)
last word of the previous window, before it      ``5 x OFF - 4`` clocks, at   36 clocks
                                                 least 1
================================================ ============================ ===================

Laser-on plus sync time and laser-off must therefore each be at least 1 TQ
in every window. A frame that still runs at the switch, because its ONU sent
past its window, is cut by gep_rs and counted (CNT_RS_RX_CUT).

Burst-start strobe and burst rate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``burst_start`` pulses BURST_LEAD_CYC clocks before A for a 10 Gb/s window and
BURST_LEAD_1G_CYC clocks before A for a 1 Gb/s window. This clock is the
window's strobe time. ``burst_rate`` takes the window's rate in the cycle of
the pulse and keeps it until the next one. Strobes come in window order, at
least one cycle apart, and never before their strobe time.

A strobe is forced when it cannot fire at its strobe time, because that time
falls at or before the previous strobe (the two leads differ by more than the
windows are apart) or because its window was placed too late. A forced strobe
fires no later than 3 cycles after the previous strobe, or 8 cycles after the
clock in which its window was placed if that is later. The bound holds for a
run of forced strobes of any length, because the strobe reads window starts
ahead into a queue of four and counts two windows at a time.

The strobe is not held back by the previous burst. A strobe whose lead reaches
back past the last data of the previous window resets the receiver and
switches ``burst_rate`` while that burst is still arriving, so the receiver
loses the rest of it. A forced strobe can even fire before the previous
window begins. To avoid both, keep every rate's strobe lead at most
``5 x OFF - 4`` clocks for the laser-off time OFF of every window
(``5 x DISC_OFF - 4`` for discovery windows). The last word of a window can
reach the receiver up to 4 clocks after its laser-off begins, as the table
above counts, because the RTT is rounded to the nearest TQ and the 1 Gb/s
path varies. Because every window is longer than its laser-off, no strobe is
then forced by the leads. Keep also 5 x ``LEAD_TQ`` at least the strobe
lead of either rate plus 12 cycles, so that no window is placed inside its
lead. A strobe that still comes late reaches the receiver before the first
data as long as it fires before A + laser-on + sync time, which the guard
times ahead of the window must cover. Both leads reset to 36 clocks, which
keeps the first rule at the reset laser-off of 8 TQ (LASER of gep_mpcp). If
you raise a lead above 36 clocks, raise the laser-off of every window to at
least ``(lead + 4) / 5`` TQ, rounded up.

Tables, ports and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The link-timing entry gains bit 48, ``rate``, with a reset value of 0. The
ring entry gains ``rate``, read through the ring port with the other fields.

.. list-table::
   :header-rows: 1

   * - Port or field
     - Direction
     - Description
   * - ``grant.rate``
     - in
     - Rate of a discovery grant. A normal grant carries its link's rate,
       which gep_usched does not use.
   * - ``ltim.rate``
     - in
     - Rate of the link, written into the link-timing entry
   * - ``gate_req.rate``, ``ring_rd_data.rate``
     - out
     - Rate of the window
   * - ``rx_sel``
     - out
     - Receive-select pulse with the rate, to gep_rs
   * - ``rx_delay``
     - out
     - D of both rates, whole TQ and remaining clocks, to gep_mpcp and
       gep_usmon
   * - ``burst_rate``
     - out
     - Rate of the strobe's window

SYNC_1G_TQ (0x24), BURST_LEAD_1G_CYC (0x28), RX_DELAY_10G (0x2C) and
RX_DELAY_1G (0x30) are given on the host page with the other per-rate
registers.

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
       GATE taken before its deadline after waits up to 691 cycles
   * - ``test_usched.test_ring_full``
     - Back-pressure at 255 windows
   * - ``test_usched.test_discovery_and_strobe``
     - Discovery windows and the burst-start strobe of every window
   * - ``test_usched.test_ltim_table_and_forwarding``
     - ``ltim_ack``, software table access, and a write that meets a
       placement
   * - ``test_usched.test_reset_values``, ``test_usched.test_reset_mid_traffic``
     - Reset values, and a reset during placements
   * - ``test_usched.test_read_only_writes``
     - Writes to read-only registers and outside the register map
   * - ``test_usched.test_dual_rate_registers``
     - Reset values and read-back of SYNC_1G_TQ, BURST_LEAD_1G_CYC and both
       receive delays, bit 48 of the link timing from reset, ``ltim.rate``
       and software, ``burst_rate`` and ``rx_delay`` after reset
   * - ``test_usched.test_rx_delay_split``
     - Whole TQ and remaining clocks of D for a sweep that includes 0, 4, 5,
       653 and 16,383, the update after a write, and the receive selects
       of windows of both rates with D of 1,203 and 657 clocks against the
       placement model
   * - ``test_usched.test_rate_change_gap``
     - Per-rate sync time in the GATE length, ring arrival and next free
       time, ring rate, 131 TQ after a 1 Gb/s window at reset, and the gap
       moved to the other change when the 10 Gb/s D is the larger
   * - ``test_usched.test_dual_rate_mix``
     - 160 windows of both rates with random guards, discovery windows of
       both rates, both invariants, and every receive select and strobe with
       its rate, in ring order, with the ring slots freed ahead of them
   * - ``test_usched.test_dual_rate_invariants``
     - The same with a 10 Gb/s D of 1,203 clocks against 17
   * - ``test_usched.test_dual_rate_wrap``
     - Windows of both rates, receive selects and strobes across the 2^32 TQ
       wrap
   * - ``test_usched.test_strobe_order_two_leads``
     - ``burst_rate``, and strobes forced one cycle behind the previous one
       by a 1 Gb/s lead 380 cycles longer
   * - ``test_usched.test_time_load_moves_timeline``
     - ``next_free`` takes the loaded time after loads 7,974 TQ back, 7,974 TQ
       forward and 2^23 TQ back with the timeline over 20,000 TQ ahead, and
       the next window is placed against the new time
   * - ``test_usched.test_reset_leads_keep_previous_burst``
     - Every register at its reset value and a laser-off of 8 TQ, with
       windows of both rates back to back: each strobe after the last data
       of the previous window and before its own first data
   * - ``test_usched.test_strobe_chain_bound``
     - A run of 54 strobes forced behind forced ones by a 1 Gb/s lead of
       1,500 clocks against 20, and 1 Gb/s windows placed inside their lead,
       each within the bound of the forced strobe and never early

Non-overlap, the second invariant of the dual-rate upstream, the deadline room
and the guard offset of the first data TQ are checked on the placement stage
by a bounded proof (``formal/usched/place.sby``) of 10 cycles from reset, from
any start time, so windows that straddle the wrap are included. Its second
task leaves the rate of every window, both receive delays and every guard
free, with any gap that covers the difference of the delays, and is bounded at
8 cycles. A second proof
(``formal/usched/delay.sby``) shows that the split of D is exact. That the
unit's gap is the least one that covers the difference is a concurrent
assertion. An induction proof of the placement has not
closed, so the result is bounded, and the formal proofs page gives the reason
for the depth. The same properties are concurrent assertions in the RTL, and
so is the bound of the forced strobe, checked against each window's strobe
time and placement clock while local time runs.
