Burst monitor (gep_usmon)
=========================

The burst monitor follows the window ring from its head and compares the first
frame of each burst (``burst_evt`` with ``burst_first=1``) with the current
window. A window's end is its ring arrival plus its length, and a window stays
current until its end plus ``TOL_TQ``. A burst whose LLID is not the current
window's but is the next window's is judged against the next window. Frames
other than the first of a burst are ignored.

.. list-table::
   :header-rows: 1

   * - Burst
     - Outcome
   * - Same LLID, ``|arrival - window arrival| <= TOL_TQ``
     - Good, clears the link's miss count
   * - Same LLID, before ``window arrival - TOL_TQ``
     - Early, counts ``CNT_USMON_EARLY``
   * - Same LLID, after ``window arrival + TOL_TQ``
     - Late, counts ``CNT_USMON_LATE``
   * - Another LLID, or no window in the ring
     - Foreign, counts ``CNT_USMON_FOREIGN`` against the burst's LLID
   * - LLID 0x7FFF in a discovery window
     - Accepted, any number of bursts
   * - Second first frame for one normal window
     - Ignored

Times are compared in whole TQ of the burst's arrival, modulo 2^32. An early,
late or good burst marks the window as served.

Window close
------------

A window closes at its end plus the larger of ``CLOSE_MARGIN_TQ`` and
``TOL_TQ``, which leaves time for its REPORT to reach the allocator's report
table. On close the monitor sends
``wclose`` with the window's LLID and generation (normal windows only) and
frees the slot by moving ``ring_head``. A normal window that closes unserved is
missing. It counts ``CNT_USMON_MISSING`` and increments the link's miss count.
When the count reaches ``MISS_LIMIT``, ``dereg`` pulses with the LLID for
gep_mpcp, ``IRQ_BURST_MISS`` pulses and the count restarts from zero. A limit of
zero disables deregistration. While ``dereg_ready`` is low the miss is counted,
but neither pulse is sent and the link's count is left as it was, so the next
miss of the link tries again.

If a window must move to the closing stage while the previous one is still in
its margin, the previous one closes at once. You should keep
``CLOSE_MARGIN_TQ`` below the shortest window plus its guard bands.

Generations and withdrawn windows
---------------------------------

The miss table holds, for every LLID, the registered flag, the generation and
the miss count. A registration message writes the new generation and clears
the count, a deregistration message clears the registered flag. Early, late,
good and missing outcomes count only when the link is registered with the
window's generation. Foreign bursts are always counted.

``gate_late`` from gep_dss withdraws the window in its slot. A withdrawn window
accepts no burst, so a burst in it is foreign, and it closes without counting.
Its ``wclose`` is still sent so the allocator can grant the link again.

Outcomes that touch the miss table pass through a four-entry queue to one
read-modify-write engine, which takes 4 cycles per outcome. Counter events are
merged through a four-entry FIFO.

After reset the monitor initializes its tables for 256 cycles or one cycle per
LLID, whichever is longer.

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
     - TOL_TQ
     - 15:0
     - 8
     - Arrival tolerance
   * - 0x04
     - CLOSE_MARGIN_TQ
     - 15:0
     - 16
     - Delay from window end to close
   * - 0x08
     - MISS_LIMIT
     - 7:0
     - 8
     - Consecutive misses that deregister a link
   * - 0x0C
     - STATUS
     - 7:0 head, 31 init done
     - read only
     - Ring head

Tables
------

A table access is acknowledged within 12 cycles. The table is read only.

.. list-table::
   :header-rows: 1

   * - Table id
     - Name
     - Entry bits
     - Reset
   * - 0
     - Miss
     - 7:0 miss count, 11:8 generation, 12 registered
     - 0

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``ring_rd_en``, ``ring_rd_slot``, ``ring_rd_data``
     - out, out, in
     - Window ring read, data two cycles after the request
   * - ``ring_tail``, ``ring_head``
     - in, out
     - Next slot written, oldest slot in use
   * - ``wclose``
     - out
     - One-cycle window-closed message to gep_dba
   * - ``dereg``, ``dereg_ready``
     - out, in
     - One-cycle deregistration request to gep_mpcp, sent only in the cycle
       after ``dereg_ready`` was high
   * - ``gate_late``
     - in
     - One-cycle withdrawal of a window slot
   * - ``rx_delay``
     - in
     - Receive delay D of each rate from gep_usched, as whole TQ and
       remaining clocks

Dual-rate upstream
------------------

Every ring entry carries the rate of its window, and ``rx_delay`` from
gep_usched gives the D of both rates. Window times are in fiber time at the
receiver, while a burst's arrival is the time at which its DA reached gep_rs,
which is D later. The monitor therefore moves each burst's arrival back by the
D of the window it is compared with, taking whole TQ and remaining clocks with
a borrow, and compares the whole TQ of the result as above. It moves local
time back by the window's D in the same way before it decides that the window
is no longer current or that it closes. With D at 0 every rule is that of
release 1.1.

A window's REPORT then reaches the allocator's report table within about 8 TQ
of the window's end plus its D, at both rates, inside the reset
CLOSE_MARGIN_TQ of 16 TQ. gep_usched keeps each window's start plus its D no
earlier than the previous window's end plus its D, so windows of mixed rates
become current and close in ring order.

The monitor takes a window's D from ``rx_delay`` when it fetches the window
from the ring and keeps it until the window closes. A change of
RX_DELAY_10G or RX_DELAY_1G therefore applies to the windows fetched after
it, and you should change either only while no window is outstanding.

Counted in clocks of local time, a window stays current until local time
reaches 5 x (end + ``TOL_TQ``) + D clocks, and it closes when local time
reaches 5 x (end + the larger of ``CLOSE_MARGIN_TQ`` and ``TOL_TQ``) + D
clocks. ``wclose`` follows one cycle later. A burst whose DA reached gep_rs
at clock c is judged by the whole TQ of c - D, so at D = 653 a burst at
5 x (A - ``TOL_TQ``) + 653 is good and one a clock earlier is early.

Outcomes with both rates
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Burst
     - Outcome
   * - 1 Gb/s burst in its 1 Gb/s window
     - Judged as a 10 Gb/s burst, against the window moved by the 1 Gb/s D
   * - 1 Gb/s burst outside its window
     - Early, late or foreign as above. While the 10 Gb/s path is selected
       it is not seen at all, and its own window closes missing.
   * - 1 Gb/s burst that runs past its window into the next window, of
       10 Gb/s
     - Its first frame is judged as usual. The frame still running at the
       switch is cut by gep_rs (CNT_RS_RX_CUT) and counted as errored by
       gep_mac, and the rest of the burst is routed to the 10 Gb/s PCS and
       lost. The next burst is good when the overrun ends before its first
       frame, and its first frames are garbled otherwise, so its first
       surviving frame is judged late or the window closes missing.
   * - Burst at the wrong rate (a 10 Gb/s burst in a 1 Gb/s window or the
       reverse)
     - Seen nowhere, because the receiver routes it to the PCS of the
       window's rate, which cannot lock to it. The window closes missing,
       counts CNT_USMON_MISSING and adds one to the link's miss count.
   * - LLID 0x7FFF in a 1 Gb/s discovery window
     - Accepted, any number of bursts
   * - 1 Gb/s link drifting past DRIFT_GUARD during traffic
     - Its bursts are judged early or late by the drift until gep_mpcp finds
       the drift on a REPORT and deregisters the link, as at 10 Gb/s

Every comparison stays modular, so windows of either rate placed across the
2^32 TQ wrap are judged and closed as any other.

Verification
------------

The unit tests drive a window ring model with the two-cycle read latency and
compare every counter event, window-closed message and deregistration with an
independent Python model. The LLID count is 512.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_usmon.test_outcomes``
     - Good, early, late, foreign and missing bursts, and the close time
   * - ``test_usmon.test_discovery_windows``
     - Any number of bursts from 0x7FFF in a discovery window
   * - ``test_usmon.test_deregister_at_limit``
     - Deregistration and ``IRQ_BURST_MISS`` at the limit
   * - ``test_usmon.test_dereg_held_back``
     - A deregistration held back by ``dereg_ready`` is sent at the next miss
   * - ``test_usmon.test_next_window_during_discovery``
     - An early burst of the next window's LLID during a discovery window is
       judged against the next window, which is served
   * - ``test_usmon.test_generation_filter``
     - Windows of another generation are not counted
   * - ``test_usmon.test_withdrawn_windows``
     - Windows withdrawn by ``gate_late`` before and after they are fetched
   * - ``test_usmon.test_random_traffic``
     - 60 random windows over 24 links
   * - ``test_usmon.test_reset_values``, ``test_usmon.test_reset_mid_traffic``
     - Reset values, and a reset with windows open
   * - ``test_usmon.test_rate_outcomes``
     - Every row of the outcome table with both rates that the monitor can
       see, at D of 0 and 653 clocks, with both tolerance edges to the clock
   * - ``test_usmon.test_mixed_rate_close_order``
     - 40 windows of random rates, packed with the rate-change gap, close
       in ring order at their due clock
   * - ``test_usmon.test_rate_delays_with_borrow``
     - Tolerance edges of both rates at five pairs of D whose remaining
       clocks take a borrow
   * - ``test_usmon.test_rate_time_wrap``
     - Windows of both rates across the 2\ :sup:`32` TQ wrap
   * - ``test_usmon.test_rate_random_traffic``
     - 60 random windows of both rates, random D and arrival phases, over
       24 links
