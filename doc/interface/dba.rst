Allocator (gep_dba)
===================

The allocator walks a polling list of registered LLIDs and grants each link one
upstream window per visit. The list is a circular linked list held in the
service table, so a link joins and leaves it without a search. A visit reads the
link's service, report and allowance entries, refills its tokens for the time
since its last visit, sizes the grant and writes the service entry back. One
visit engine serves all links, and it also applies the window-closed,
registration and deregistration messages to the service table, so that table has
exactly one writer.

Grants
------

A visit to a link whose window is still outstanding passes it by. Every other
visit grants a window. The granted length is the data part plus the REPORT
allowance (``REPORT_TQ``), which is never charged against the report or the
tokens, so a link with nothing reported still reports once per cycle.

The data part is computed as follows, all in TQ.

#. The elapsed time is ``now - last visit``, clamped to 65,535 TQ (and treated
   as 65,535 when the modular difference is negative). ``now`` is taken once,
   when the visit reads the entry, and the same time is written back as the
   last visit, so successive refills cover the time between the stamps
   exactly.
#. Guaranteed tokens grow by ``committed rate x elapsed`` and saturate at the
   guaranteed bucket. Peak tokens grow by ``peak rate x elapsed`` and saturate
   at the peak bucket. Rates are fractions of the line rate in 0.16 fixed point
   and tokens are kept in 16.16 fixed point.
#. The allowance is ``min(maximum grant, G + min(P, excess))``, where G and P
   are the whole TQ of guaranteed and peak tokens and excess is what is left of
   the current cycle's excess budget.
#. The data part is the largest reported queue-set total that does not exceed
   the allowance. A report whose generation differs from the service entry's
   counts as empty.
#. When no total fits but some total is non-zero, and the allowance is at least
   ``MAX_FRAME_TQ``, the data part is the allowance itself. Without this rule a
   link whose smallest queue set exceeds its allowance would get only its REPORT
   slot forever.
#. The data part is charged in whole TQ, to the whole TQ of G first, keeping
   G's fraction, and the rest to P and the excess budget.

The excess budget is reloaded with ``EXCESS_TQ`` every ``CYCLE_TQ``. A load of
local time (``now_loaded``), back or forward, also reloads the budget and
starts a new cycle at the loaded time, so the next reload comes ``CYCLE_TQ``
after the load. No data part ever exceeds the largest reported total or the
allowance, and this is asserted in the RTL and proved by the formal harness.

REPORT allowance
~~~~~~~~~~~~~~~~

The reset value of ``REPORT_TQ`` is the time the ONU build needs to send its
REPORT, as the ONU's packer (gep_orpt) charges it at its reset settings. The
REPORT carries four queue sets of eight queues, so it is 89 bytes from the DA
to the end of the payload (20 bytes of header, the set count, and four sets of
a bitmap and eight 2-byte reports), which is ``ORPT_MPCP_BYTES``. The sum is
built as follows.

.. list-table::
   :header-rows: 1

   * - Part
     - Amount
   * - REPORT frame, FCS, preamble and minimum gap (89 + 4 + 8 + 12 bytes)
     - 113 bytes
   * - With the FEC stretch, as the ONU rounds it
       (ceil(113 x 3,748 / 65,536))
     - 7 TQ
   * - ``ORPT_TAIL`` kept free at the end of the grant
     - 2 TQ
   * - Local time rounded up to whole TQ before the ONU decides
     - 1 TQ
   * - ``REPORT_TQ``
     - 10 TQ

If you change the ONU's stretch, tail or MPCPDU charge, you must raise
``REPORT_TQ`` to match, or the ONU never starts its REPORT or REGISTER_ACK
inside the grant. A REGISTER_ACK is shorter and fits in the same allowance.

Pacing
------

The engine starts no visit and no discovery grant while ``timeline_end``, the
end of the last placed window, is more than ``AHEAD_LIMIT_TQ`` ahead of local
time. The lead is ``timeline_end - now`` modulo 2^32, and it stops the engine
only from ``AHEAD_LIMIT_TQ + 1`` up to 2^31 - 1 TQ, so a ``timeline_end`` that
has fallen behind local time never does. The stop takes effect in the cycle
after the one in which the lead is seen. The reset value is the lead (216 TQ)
plus the largest RTT (12,500 TQ) plus one maximum window (619 TQ with the reset
guard bands). A granting visit sets the link's outstanding flag, and the
window-closed message from gep_usmon with the same generation clears it. A
message with an older generation is ignored.

A discovery grant (kind ``WIN_DISCOVERY``, LLID 0x7FFF, generation 0, length
``DISC_LEN_TQ``) is issued at the first visit boundary after ``DISC_PERIOD_TQ``
has elapsed since the previous one. While discovery is disabled the period
timer is held at the current time, so the first discovery window follows the
enable at once. Discovery is disabled after reset, so that you can program the
timeline, the allocator and gep_mpcp before the first discovery GATE leaves.
Set DISC_EN once they are programmed. Both periods are measured modulo 2^32, so a ``CYCLE_TQ`` or
``DISC_PERIOD_TQ`` of 2^31 or more never elapses.

A load of local time while discovery is enabled restarts the discovery period
at the loaded time, so the next discovery grant comes ``DISC_PERIOD_TQ`` after
the load, whichever way the time moved. No discovery grant is issued in the
first cycle of the loaded time, and a discovery that was due but not yet
issued at the load waits for the new period. The first discovery after DISC_EN
is set waits for no period, whether or not a load comes between.

DISC_PERIOD_TQ must be longer than the span of the discovery windows of one
period on the timeline (for each enabled rate its GATE length plus
MAX_RTT_TQ, and the rate-change gap between them). With a shorter period
registered links can get no window.

Registration and retirement
---------------------------

A registration message links the LLID behind the link visited last, clears its
tokens and outstanding flag, stamps its last visit with the local time and
stores the generation. A deregistration message marks the link as leaving.
When its turn comes and its outstanding window has closed, the link is unlinked
and ``retired`` pulses for one cycle with its LLID. A deregistration for an LLID
that is not in the list is retired at once. While POLL_EN is clear no link is
visited, so a deregistered link retires, and its LLID returns, only once
polling is enabled again.

Messages are queued in four-entry FIFOs and applied between visits. The
window-closed message has priority over registration messages, and both have
priority over visits. A REPORT is written into the report table as it arrives,
through the allocator's own write port. When a REPORT and a visit meet on one
LLID in the same cycle, the visit reads the previous report.

Timing
------

A granting visit takes 14 cycles plus the time ``grant_ready`` is held low. A
visit that passes a link by takes 4 cycles, so a full walk of 512 links with
every window outstanding takes about 6.6 us.

Visits are made one at a time, which suffices because every window is longer
on the fiber than a visit. The shortest window is the REPORT allowance alone,
10 TQ (50 cycles) at reset, and 106 TQ with the reset guard bands of gep_usched.
A walk that grants all 512 links takes 7,168 cycles (23 us), against at least
868 us for their windows. With 32 links in a 250 us cycle, the visits take
448 cycles (1.4 us) of the cycle. The allocator therefore runs ahead of the
fiber and is held back only by ``AHEAD_LIMIT_TQ``. A message takes 4 cycles, and a
registration into a non-empty list or an unlink takes 3 more. You must keep
registration and window-closed messages at least 8 cycles apart on average.
Each FIFO absorbs a burst of four, and an overflow is asserted.

Registers
---------

Register offsets are byte offsets in the unit's window (word index times 4).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Reset
     - Description
   * - 0x00
     - CTRL
     - 0 POLL_EN, 1 DISC_EN
     - 0x1
     - Polling and discovery enables
   * - 0x04
     - DISC_PERIOD_TQ
     - 31:0
     - 62,500
     - Discovery period (1 ms)
   * - 0x08
     - DISC_LEN_TQ
     - 15:0
     - 1,024
     - Discovery window length as the ONU sees it
   * - 0x0C
     - REPORT_TQ
     - 15:0
     - 10
     - REPORT allowance added to every grant
   * - 0x10
     - MAX_FRAME_TQ
     - 15:0
     - 88
     - Maximum frame, 1,538 bytes with the FEC stretch
   * - 0x14
     - AHEAD_LIMIT_TQ
     - 31:0
     - 13,335
     - Largest lead of ``timeline_end`` over local time
   * - 0x18
     - CYCLE_TQ
     - 31:0
     - 15,625
     - Excess budget period (250 us)
   * - 0x1C
     - EXCESS_TQ
     - 31:0
     - 15,625
     - Excess budget per period
   * - 0x20
     - STATUS
     - 9:0 list length, 31 init done
     - read only
     - Polling list state

Tables
------

Tables are reached with ``is_table=1``. A table access is acknowledged within
16 cycles. Writes to read-only tables and unknown table ids are acknowledged
with ``err=1``.

.. list-table::
   :header-rows: 1

   * - Table id
     - Name
     - Access
     - Entry bits
     - Reset
   * - 0
     - Allowance
     - read and write
     - 15:0 committed rate, 31:16 peak rate, 47:32 guaranteed bucket (TQ),
       63:48 peak bucket (TQ), 79:64 maximum grant (TQ)
     - 0x0400, 0x0C00, 2,048, 2,048, 512
   * - 1
     - Service
     - read only
     - 31:0 guaranteed tokens, 63:32 peak tokens (16.16 TQ), 95:64 last visit,
       96 outstanding, 100:97 generation, 109:101 next LLID, 110 linked,
       111 leaving, 112 rate
     - 0
   * - 2
     - Report
     - read only
     - 15:0, 31:16, 47:32, 63:48 queue-set totals 0 to 3 (TQ), 66:64 sets,
       70:67 generation
     - 0

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``report``
     - in
     - One-cycle REPORT contents from gep_mpcp, written into the report table
   * - ``reg_msg``
     - in
     - One-cycle registration (``registered=1``) or deregistration message
   * - ``wclose``
     - in
     - One-cycle window-closed message from gep_usmon
   * - ``retired``
     - out
     - One-cycle pulse when a deregistered LLID has left the polling list
   * - ``grant``, ``grant_valid``, ``grant_ready``
     - out, out, in
     - Grant to gep_usched. The grant is held stable until accepted.
   * - ``timeline_end``
     - in
     - End of the last placed window, OLT time at the receiver
   * - ``now_loaded``
     - in
     - One cycle, the first in which ``now`` holds a loaded value

Dual-rate upstream
------------------

Each service entry holds the rate of its link (0 for 10 Gb/s, 1 for 1 Gb/s),
written by the registration message from ``reg_msg.rate`` and 0 after reset.
A registration of a linked LLID replaces its rate, and the rate that a
deregistration message carries is ignored. Tokens, reports, grants and the
pacing are in TQ at both rates, so a visit works as above. The rate selects
only two values.

* The granted length is the data part plus REPORT_TQ at 10 Gb/s, or plus
  REPORT_1G_TQ at 1 Gb/s.
* The rule for a backlog that fits no reported total compares the allowance
  with MAX_FRAME_TQ at 10 Gb/s, or with MAX_FRAME_1G_TQ at 1 Gb/s.

Every grant carries the rate on ``grant.rate``. The visit reads the rate with
the service entry and selects both values as the grant sizing starts, so a
write to REPORT_TQ, REPORT_1G_TQ, MAX_FRAME_TQ or MAX_FRAME_1G_TQ during a
visit applies from the next visit. The reset values of the two
1 Gb/s registers assume the testbench's 1 Gb/s ONUs, which send a REPORT of
64 bytes with its FCS, and FEC parity of 16 bytes for each started 239 bytes
of a frame counted with its 8-byte preamble.

.. list-table::
   :header-rows: 1

   * - Part
     - REPORT_1G_TQ
     - MAX_FRAME_1G_TQ
   * - Frame with FCS, preamble and minimum gap
     - 64 + 8 + 12 = 84 bytes
     - 1,518 + 8 + 12 = 1,538 bytes
   * - FEC parity
     - 16 bytes (one codeword)
     - 112 bytes (seven codewords)
   * - Line time at 2 bytes a TQ
     - 50 TQ
     - 825 TQ
   * - Start and end of the ONU's REPORT on whole TQ
     - 2 TQ
     -
   * - Reset value
     - 52 TQ
     - 825 TQ

An ONU that sends longer REPORTs needs more. The 89-byte REPORT of the ONU
build would need 67 TQ at 1 Gb/s.

Note that a maximum frame takes 825 TQ at 1 Gb/s, against 88 TQ at 10 Gb/s.
You must program the maximum grant of every 1 Gb/s link in the allowance
table to at least MAX_FRAME_1G_TQ, because the reset value of 512 TQ cannot
carry a 1,518-byte frame at 1 Gb/s and the backlog rule never applies below
it. Rates in the allowance table stay fractions of the line time, so a 1 Gb/s
link with a committed rate of 0x0400 (1/64) gets a tenth of the bytes a
10 Gb/s link gets at that rate.

Discovery
~~~~~~~~~

DISC_RATES selects the rates that get a discovery window. At the first visit
boundary after DISC_PERIOD_TQ has elapsed, gep_dba issues one discovery grant
for each rate whose bit is set, the 10 Gb/s grant first (length DISC_LEN_TQ)
and the 1 Gb/s grant next (length DISC_LEN_1G_TQ), with no visit and no
message between them. Both carry LLID 0x7FFF, generation 0 and their rate.
The run-ahead limit is checked before the first grant only, so the two
windows stay back to back on the timeline. The 10 Gb/s window goes first
because its D is the smaller one, so no rate-change gap falls between the two
windows at the reset values.

The 1 Gb/s grant is offered in the cycle after ``grant_ready`` takes the
10 Gb/s one, and it waits only for ``grant_ready``. Messages that arrive
meanwhile stay in their FIFOs until both grants are taken.

DISC_EN in CTRL still enables discovery as a whole. With DISC_RATES at 0 no
discovery grant is issued, and the period timer is held as when DISC_EN is
clear, so the first discovery grant follows at once when a rate is set again.
A write to DISC_RATES takes effect at the next discovery and does not move
the period timer. The mask is sampled when the 10 Gb/s grant is issued, so a
write to DISC_RATES or CTRL while that grant waits for ``grant_ready`` leaves
its 1 Gb/s grant in place. The reset value of 0x1 opens 10 Gb/s windows only, as release 1.1
did.

The window that is largest with the reset values is now a 1 Gb/s one. A 1 Gb/s
window of 825 TQ with its REPORT slot and guards, and the rate-change gap of
gep_usched, spans about 1,080 TQ. AHEAD_LIMIT_TQ keeps its reset value, which
only makes the allocator stop somewhat earlier when such a window was placed
last.

Registers
~~~~~~~~~

DISC_RATES (0x24), DISC_LEN_1G_TQ (0x28), REPORT_1G_TQ (0x2C) and
MAX_FRAME_1G_TQ (0x30) are given on the host page with the other per-rate
registers.

Verification
------------

The unit tests run the allocator with 512 LLIDs against an independent Python
model of the rules above. Local time is held still during each pass, so every
visit sees a known time and every grant is compared exactly.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_dba.test_grant_limits``
     - 512 links over four passes with random reports, allowances and stale
       generations: every grant equals the model's, stays within the report
       and the allowance, and no link gets a second window before its
       window-closed message
   * - ``test_dba.test_case2_backlog_gets_allowance``
     - Second review case 2, against a hand computation of the tokens
   * - ``test_dba.test_discovery_period``
     - Discovery grants at the programmed period
   * - ``test_dba.test_r2_run_ahead_and_one_window``
     - Design review R2: no visit or discovery while ``timeline_end`` is past
       the limit, and one window per link
   * - ``test_dba.test_timers_across_wrap``
     - The run-ahead limit at leads of the limit, one more, 2^31 - 1, 2^31 and
       a ``timeline_end`` behind local time, then the elapsed time and the
       excess cycle against the model and the discovery period, all across
       the 2^32 wrap, with local time counting through it
   * - ``test_dba.test_stale_generation``
     - Reports of another generation count as empty
   * - ``test_dba.test_retire``
     - Retirement waits for the outstanding window and leaves the list whole
   * - ``test_dba.test_reset_values``, ``test_dba.test_reset_mid_traffic``
     - Reset values, and a reset during visits
   * - ``test_dba.test_dual_rate_grants``
     - 512 links of both rates over five passes with random reports,
       allowances and stale generations, and REPORT_TQ, REPORT_1G_TQ,
       MAX_FRAME_TQ and MAX_FRAME_1G_TQ away from their reset values: every
       grant equals the model's with the rate of its link, and an allowance
       between the two maximum frames with every total above it is granted
       at 10 Gb/s and not at 1 Gb/s
   * - ``test_dba.test_registration_rates``
     - Registrations at each rate set the service entry and the grant rate,
       a second registration changes the rate, a deregistration leaves it,
       and a reset clears it
   * - ``test_dba.test_dual_rate_registers``
     - The four dual-rate registers read back within their fields and leave
       the other registers alone
   * - ``test_dba.test_discovery_rates``
     - Discovery at DISC_RATES 0, 1, 2 and 3 against the model: the order,
       rates and lengths of the grants of each discovery, back to back, at
       the period
   * - ``test_dba.test_discovery_pair_run_ahead``
     - A 1 Gb/s discovery grant follows a held 10 Gb/s one with the timeline
       past the run-ahead limit and messages waiting, and the next discovery
       waits for the limit before its first grant
   * - ``test_dba.test_time_load_with_timeline``
     - With the unit's own timeline and AHEAD_LIMIT_TQ at 2,685, local time
       loaded 7,974 TQ back, 7,974 TQ forward and 2^23 TQ back with the
       allocator idle: the first discovery grant within 5 TQ of the enable and
       both links visited at once
   * - ``test_dba.test_time_load_restarts_periods``
     - Two links with no committed rate and a peak rate of 0x4000, reporting
       far above their allowance, with CYCLE_TQ at 2,000, EXCESS_TQ at 500
       and DISC_PERIOD_TQ at 3,000. Local time is loaded 60,000 TQ back after
       three reloads with CTRL clear, then 70,000 TQ back with a due discovery
       held by the run-ahead limit and 90,000 TQ forward, both with DISC_EN
       set. Every grant equals the model's, every cycle after a load grants
       between EXCESS_TQ less MAX_FRAME_TQ and EXCESS_TQ of data, and the next
       discovery comes DISC_PERIOD_TQ after each load with DISC_EN set
   * - ``test_dba.test_refill_between_stamps``
     - Four links with random allowances and EXCESS_TQ at 2^32 - 1, saturated
       and lightly loaded: after every grant the service entry holds the
       model's refill over the time between its last-visit stamps, less the
       charge of the grant
   * - ``test_dba.test_disc_rates_mid_period``
     - Writes to DISC_RATES in mid-period apply at the next discovery without
       moving the period, a mask cleared and set again opens a window at
       once, and a write to DISC_RATES or CTRL during a held pair applies
       after it

The grant limits are also proved on the grant sizing pipeline
(``formal/dba/grant.sby``, by induction and by a bounded run of 12 cycles),
with the rate and the REPORT allowance and maximum frame of both rates left
free: the data part never exceeds the allowance or the largest reported
total, its charge adds up, a backlog that fits nowhere gets the allowance
once it covers the maximum frame of the rate, and the granted length is the
data part plus the REPORT allowance of the rate. The same properties are
concurrent assertions in the RTL, beside assertions that only a registration
writes the rate of a link and that the discovery grants of one period come
in rate order, back to back, with the length of their rate.
