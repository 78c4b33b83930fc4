Upstream control verification
=============================

The upstream control tests run on the OLT top level (``gep_olt``) with Python
ONU emulators on the far side of a fiber model. The emulators, the fiber, the
burst-mode PCS model and the reference models of MPCP, the allocator and the
timeline are written from the interface specification, and every expected
value in a test comes from them or from the testbench's own count of clocks.

Testbench
---------

The testbench drives both XGMII directions of ``gep_olt`` once per clock and
keeps its own clock count. It samples the transmit pins, rebuilds each frame
with its preamble, checks the SLD, CRC-8 and FCS, and hands every frame to the
fiber, which delivers it to every emulator after that emulator's downstream
delay. Each emulator answers with bursts, which the fiber delays by the
upstream delay and the burst-mode PCS model joins onto the receive pins.
Software access uses the APB port and the indirect table registers of the
host interface.

========================= ===================================================
Part                      Function
========================= ===================================================
MPCP model                MPCPDU encode and decode, RTT rounding, modular time
Allocator model           polling list, tokens in the page's fixed point,
                          excess budget, the starvation rule
Timeline model            window placement, guard bands, overlap check
ONU emulator              loop-timed clock, discovery, REGISTER_ACK, REPORT,
                          bursts of random 64 to 1,518-byte frames
Fiber                     per-ONU delays, downstream broadcast
Burst-mode PCS model      idle and noise between bursts, collisions, lock time
OLT bench                 clocks, APB, pin monitors, scoreboards
========================= ===================================================

Allocator model
~~~~~~~~~~~~~~~

The allocator has one model, ``dv/model/dba.py``, written from the gep_dba
page with the page's arithmetic. Rates are kept in 0.16 and tokens in 16.16
fixed point, the allowance adds whole TQ of tokens, and the elapsed time is
clamped to 65,535 TQ. The unit tests of gep_dba hold local time still and
compare every grant with the model exactly. The model OLT of the loopback
takes its grants from the same model.

At the top level the testbench does not see the local time of a visit, so a
grant cannot be compared exactly. The visit falls after the end of the link's
previous window at the receiver, because that window must close first, and
before the GATE leaves. The end is taken 1 TQ early, because the RTT that the
OLT measured can differ from the fiber's by that much. The first visit after a
registration falls between the arrival of the REGISTER_REQ and the first
GATE. The excess budget lies between EXCESS_TQ and EXCESS_TQ less the data
granted within one CYCLE_TQ. The model carries the link's tokens as ranges
over these times, charges each data part that was granted, and accepts a data
part when the visit rules give it for some allowance within the range. The
report is the last REPORT that reached the OLT before the end of the previous
window, because only an arriving REPORT writes the report table.

The range is narrow for a lone link, whose next visit follows the close of its
window, and it widens whenever a visit must wait. At seed 7 the allowance range
was 19 TQ wide in the median (30 TQ at most) in ``test_r2_one_outstanding``, and
90 TQ (178 TQ at most) in ``test_case2_deep_queue``, where discovery stays on
and its windows hold the visits back. When many links share the line a visit also waits
for its turn in the polling list. In the efficiency case of the loopback (32
links) the range was about 330 TQ in the median, and the check still failed two
grants when the bench was given rates 1/256 of the line rate above those of the
model OLT.

Fiber and RTT
~~~~~~~~~~~~~

Light takes 5 us per km in each direction, so one direction costs
``km x 5000 / 3.2`` clocks, rounded to a whole clock. An ONU can also be given
its down and up delays in clocks, which is how the tests reach every
combination of phases. The fiber RTT of an ONU is the sum of its two delays,
and you compare the measured RTT with that sum divided by five.

Each emulator loads its local clock from every MPCPDU it accepts, with phase 0
at the clock on which the DA arrives, and sends each of its own MPCPDUs so
that the DA leaves at phase 0 of its local time. An emulator therefore runs
exactly the downstream delay behind the OLT, and a REPORT timestamped at
local time T reaches the OLT at OLT time T plus the fiber RTT.

Time reference
~~~~~~~~~~~~~~

The testbench takes the timestamp of the first MPCPDU after configuration
and the clock on which its DA was at the transmit pins as its reference. The
OLT's local time at any later pin clock is the reference plus the clocks
counted since then. Every later MPCPDU must carry exactly that time, with no
clock of error, so the check covers both the TQ value and the phase 0 rule.
A received word belongs to the clock whose closing edge samples it, which is
the clock in which a transmitted word leaves, so a fiber of zero length gives
an RTT of zero.

After a load of the local time (TIME_SET, TIME_LOAD) the reference is taken
again from the next MPCPDU. Its timestamp must show that the load took effect
no more than 300 clocks before the APB write of TIME_LOAD completed.

Bursts
~~~~~~

An emulator answers a grant with start S and length L by turning its laser on
at local time S, sending idle for laser-on plus the sync time, then frames
with a 12-byte gap, and ending its light at least laser-off before S + L. A
REPORT closes every data burst. It carries up to four queue sets for queue 0,
each the total in TQ of the whole frames that fit under one of the emulator's
thresholds, and a last set for the whole queue (saturated at 0xFFFF).
REGISTER_REQs are sent at a random offset in the discovery window after a
random backoff of one to three windows following a lost attempt.

The burst-mode PCS model garbles every clock in which two bursts are lit into
error characters, so both frames fail. After darkness the receiver needs
``5 x SYNC_TQ - 20`` clocks to lock, and bytes in that time are lost and
counted by the model.

Configuration
-------------

Unless a test says otherwise the settings below are programmed after reset.
The allocator allowance table keeps its reset values.

================== ================== =====================================
Setting            Value              Reason
================== ================== =====================================
LASER (MPCP)       8, 8 TQ            the emulators' own laser times
SYNC_TIME, SYNC_TQ 32 TQ              reset value
MAX_RTT_TQ         2,000 TQ           short discovery windows up to 2 km
DISC_PERIOD_TQ     8,000 TQ           short cycles
DISC_LEN_TQ        2,048 TQ           room for eight REGISTER_REQs
AHEAD_LIMIT_TQ     LEAD_TQ + 2,614 TQ lead, MAX_RTT_TQ, one window
BURST_LEAD_CYC     36                 reset value
================== ================== =====================================

The distance test sets MAX_RTT_TQ to 12,500 TQ (20 km).

Checks
------

These checks run in every test.

================================ ==============================================
Check                            Rule
================================ ==============================================
Timestamp                        equals the testbench time at the DA, 0 clocks
Preamble                         SLD, CRC-8, FCS and mode of every frame
MPCPDU LLID and mode             GATE mode 0, discovery GATE and REGISTER 0x7FFF
                                 with mode 1
GATE deadline                    ``start - timestamp >= ONU_PROC_TQ + GATE_TQ``
ONU processing                   the GATE ends at the ONU at least 200 clocks
                                 before its start
Discovery GATE length            ``DISC_ON + SYNC_TQ + DISC_LEN_TQ + DISC_OFF``
Normal GATE length               at least the guards plus REPORT_TQ
Window overlap                   no two windows share a clock at the receiver,
                                 guards included, each placed with the RTT the
                                 OLT should have measured
Collisions                       no two bursts lit at once, unless the test
                                 makes them
LLID ownership                   no LLID is assigned while it is owned
================================ ==============================================

The steady-state check adds the following.

================================ ==============================================
Check                            Rule
================================ ==============================================
One window per LLID              a link's GATE leaves after its previous window
                                 has ended at the receiver
Burst-start strobe               ``burst_start`` is high exactly BURST_LEAD_CYC
                                 clocks before each normal window
Lock time                        no frame byte reaches the receiver while it
                                 locks
Delivery                         every data frame sent upstream leaves the
                                 egress with a good FCS
Link table                       registered state, ONU MAC, RTT within 1 TQ of
                                 the fiber (0.5 TQ in the phase tests)
================================ ==============================================

Tests
-----

Modules live in ``dv/tests/upstream``. Run one with, for example::

  python3 dv/run_cocotb.py --top gep_olt --module test_registration \
      --testdir dv/tests/upstream -f rtl/olt.f -f rtl/macros.f \
      --build build/verify_b/registration --seed 7

The model self-checks run without the simulator::

  python3 -m pytest dv/tests/upstream/test_models.py dv/tests/upstream/test_loopback.py \
      dv/tests/upstream/test_models_dualrate.py

The loopback runs a Python model of the OLT's upstream control against the
emulators through the same checks as the top-level tests, and then injects
three faults (a timestamp one TQ late, overlapping windows, an RTT two TQ
long) that the checks must catch.

Registration, timestamps and RTT (``test_registration``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

========================== ====================================================
Test                       What it shows
========================== ====================================================
test_register_sixteen      sixteen ONUs at 2 km register and are polled, every
                           timestamp is exact, RTT within 1 TQ, no late GATE
test_rtt_distances         ONUs at 0, 0.1, 1, 2, 5, 10, 15 and 20 km register
                           with RTT within 1 TQ
test_rtt_phases            R5, RTT error under 0.5 TQ for sixteen pairs of
                           down and up delay phases
test_rtt_phases_rest       R5, the other nine pairs
test_register_ack_window   R3, the REGISTER_ACK of an ONU at 2 km reaches the
                           receiver inside its window, placed with the RTT
                           measured on the REGISTER_REQ
========================== ====================================================

Four more modules check the same path after a load of local time, after a
REGISTER_ACK that echoes another port, and at the reset strobe leads behind
back-to-back bursts.

============================================ ==================================
Test                                         What it shows
============================================ ==================================
test_time_load_pacing.                       after a load 7,974 TQ back with
test_discovery_right_after_backward_load     AHEAD_LIMIT_TQ 2,685, the first
                                             discovery GATE leaves within 100
                                             TQ of the enable and the new
                                             link's first GATE follows its
                                             REGISTER
test_register_ack_refresh.                   a registered link that sends a
test_register_ack_echoing_other_port         REGISTER_ACK echoing another port
                                             stays registered with ``last``
                                             refreshed, and both links keep
                                             their GATEs
test_load_budget.                            two saturated links at CYCLE_TQ
test_budget_without_load                     2,000 and EXCESS_TQ of 300 to 600
                                             get at least (n - 2) x (EXCESS_TQ
                                             - MAX_FRAME_TQ) and at most
                                             (n + 2) x EXCESS_TQ of data in n
                                             cycles, and discovery GATEs
                                             follow DISC_PERIOD_TQ
test_load_budget.                            the same after a load 60,000 to
test_budget_after_backward_load              120,000 TQ back with CTRL at 0
test_load_budget.                            the same after a forward load with
test_budget_and_discovery_across_loads       CTRL at 0, and after a backward
                                             load with DISC_EN set, where the
                                             next discovery GATE also follows
                                             within the period
test_strobe_reset_leads.                     two to four 10 Gb/s links with
test_strobe_after_previous_burst             laser-off 0 to 8 TQ, every
                                             gep_usched and gep_mpcp register
                                             that sets a lead or laser time at
                                             its reset value, windows back to
                                             back: every strobe after the last
                                             data word of the previous burst
                                             on ``xgmii_rx`` and before its own
                                             first one
test_strobe_reset_leads.                     the same with one or two 1 Gb/s
test_strobe_after_previous_burst_both_rates  links beside two 10 Gb/s ones,
                                             the 1 Gb/s data taken at the GMII
                                             less the receive path's latency
============================================ ==================================

Corner cases (``test_corners``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

========================== ====================================================
Test                       What it shows
========================== ====================================================
test_time_wrap             time loaded 30,000 TQ before 2^32, timestamps and
                           grant starts cross the wrap with every check intact
test_report_after_dereg    a train of 24 REPORTs straddles a software
                           deregistration; of the REPORTs that the PCS model
                           did not garble, each is received by MPCP or
                           rejected by the RS filter, at least one received
                           one is counted in CNT_MPCP_STALE, no GATE follows
test_register_collision    two REGISTER_REQs at one offset collide, both ONUs
                           retry and register
test_register_no_collision two REGISTER_REQs 120 TQ apart in one window both
                           register at the first attempt
test_burst_outside_window  bursts moved by TOL_TQ + 12 TQ each way count once in
                           CNT_USMON_EARLY and once in CNT_USMON_LATE
test_drift                 an ONU clock moved by DRIFT_GUARD + 4 TQ is counted
                           in CNT_MPCP_DRIFT, sets the drift interrupt and is
                           deregistered with a deregistering REGISTER, and the
                           other ONUs are still polled, with no gap between
                           their GATEs above the bound of the pacing rules
test_drift_kept_registered with CTRL bit 0 clear the drift is counted and the
                           link and its stored RTT stay
========================== ====================================================

Design review cases (``test_review``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================ ====================================================
Test                         What it shows
============================ ====================================================
test_r2_one_outstanding      R2, a lone saturated link gets one window at a time,
                             each with a data part that the allocator model gives
                             for the REPORT of its previous window
test_r4_new_owner_clean      R4, after retirement the same ONU registers again
                             and its new LLID starts with an empty report
test_r7_aged_times           R7, after a time load that ages every stored time by
                             2^30 TQ (MPCP timeout off, windows drained first),
                             windows are still placed within the lead and pacing
                             limit of now and every link keeps being polled
test_r9_gate_deadlines       R9, with back-to-back 1,518-byte downstream frames
                             every GATE meets its deadline and CNT_DSS_GATE_LATE
                             stays 0
test_case2_deep_queue        a single queue with a 64 KiB backlog above the
                             maximum grant still gets data grants of at least
                             MAX_FRAME_TQ, each within the allocator model's
                             range
test_case3_dereg_quarantine  a deregistered ONU gets the deregistering REGISTER,
                             and its LLID stays in quarantine for QUARANTINE TQ
                             before it is free
test_case4_lock_time         no frame byte arrives during the receiver lock time,
                             and an ONU that skips the sync time does lose bytes
============================ ====================================================

Efficiency (``test_efficiency``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test_upstream_efficiency`` registers 32 saturated ONUs at 2 km, sets every
allowance to 10/256 of the line rate with a maximum grant of 470 TQ, so that a
polling cycle of 32 windows is about 250 us, turns discovery off and measures
three cycles. Granted time is the GATE length less laser-on, sync and
laser-off. Frames and their gaps are the preamble, frame and 12-byte gap of
every data frame and REPORT sent in those windows. The test prints both
ratios, with and without the guard bands, and the measured cycle, and
requires at least 93 % without the guard bands and a cycle within 10 % of
250 us.

``test_upstream_efficiency_both_rates`` runs the same target on the
dual-rate bench with 24 saturated links at 10 Gb/s and 8 at 1 Gb/s, all at
2 km and registered in one discovery pair. The 10 Gb/s links get a maximum
grant of 300 TQ and the 1 Gb/s links one of 1,000 TQ, which is above
MAX_FRAME_1G_TQ, so that a polling cycle is again about 250 us. The test
measures two cycles after one cycle of settling. Granted time is the GATE
length less laser-on, laser-off and the sync time of the window's rate, and
a rate-change gap is never granted because it lies outside every GATE. A
1 Gb/s frame counts its line time at 2 bytes a TQ, with its FEC parity,
because the parity takes the place of idle between frames. The test also
prints the ratio without the parity and the ratio with the guard bands. It
requires at least 93 %, a cycle within 10 % of 250 us, a window for every
link in the measured cycles, every frame on the egress and no CNT_RS_RX_CUT.

Dual-rate model
---------------

The dual-rate upstream has no RTL yet, so its rules exist only in the
reference model and in the model's own checks. The model follows the
"Dual-rate upstream" sections of the interface pages. Every rate argument
defaults to 10 Gb/s and every new register to its reset value, so the
release 1.1 tests run against the same model as before.

===================== ====================================================
Module                What the model adds
===================== ====================================================
``model/rates.py``    Rate codes, the reset receive delays (0 and 653
                      clocks), the rate-change gap and the 1 Gb/s receive
                      path
``model/mpcp.py``     Discovery information bits, the REGISTER_REQ rate
                      check, the arrival less D with a borrow before the
                      RTT rounding, and ``OltRegistration``, which records
                      each link's rate and sends the sync time of that
                      rate
``model/dba.py``      The rate of each link, the REPORT allowance and
                      maximum frame of that rate, discovery grants by
                      DISC_RATES and the run-ahead limit
``model/timeline.py`` Window rate, sync time and strobe lead of the rate,
                      the gap, the receive-select clock ``5 x A + D``, the
                      strobe order, and ``fiber_faults``, which checks
                      both placement invariants
``model/monitor.py``  The window's D in the arrival comparison and in the
                      current and close times, the burst at the wrong
                      rate, and ``ReceivePath``, which tells whether a
                      burst gets through the receiver's routing and the
                      receive select
===================== ====================================================

``OltRegistration`` applies the checks of a REGISTER_REQ in the order of
the MPCP page (rate, RTT range, free LLID) and counts each one by the first
check it fails. ``ReceivePath`` routes light to the PCS of a window's rate
from the window's start A and selects that rate in gep_rs from ``A + D``. A
burst of one rate gets through only where both name its rate.

1 Gb/s arrival
~~~~~~~~~~~~~~

``rates.arrival_1g`` gives the arrival of a 1 Gb/s frame for a fiber model.
You pass the clock at which the first bit of the DA reached the receiver,
counted from the TQ boundary of the frame's timestamp, and the phase of the
GMII clock. The function adds the PCS latency of 640 clocks, moves to the next
``gmii_rx_clk`` edge, adds the 10 clocks to the FIFO write, takes the first
``clk`` edge after the write and adds 1 clock. A realigned frame has its DA
in lane 3, so the function takes the word's lane 0 three bytes earlier and adds
8 clocks. Times are fractions, so the two phases of the testbench (edges
0.2 ns and 1.4 ns after a ``clk`` edge) stay exact. ``rates.arrival_clocks``
gives the same for both rates, and at 10 Gb/s it is the fiber RTT itself.

Self-checks
~~~~~~~~~~~

Every expected value in ``test_models_dualrate`` is worked from the
interface pages, and the test shows the arithmetic next to it.

========================================== ============================================
Test                                       What it shows
========================================== ============================================
test_receive_delay_reset_values            D of 0 and 653 clocks, 653 split as 130 TQ
                                           and 3 clocks
test_rate_change_gap                       131 TQ after a 1 Gb/s window at reset, none
                                           the other way, rounding up with other D
                                           values
test_mixed_rate_placement                  five windows of both rates and kinds, each
                                           start, end, GATE field, gap, receive select
                                           and strobe worked by hand
test_gap_against_lead_and_reset_rate       the lead hides a gap behind local time, and
                                           the last rate is 10 Gb/s after reset
test_strobe_order_with_unequal_leads       a strobe that would fall before the previous
                                           one fires one cycle after it
test_mixed_rate_sequence_never_overlaps    3,000 random windows across the 2^32 wrap
                                           keep both invariants, and the same grants
                                           placed without the 1 Gb/s D break the drain
                                           rule
test_simple_timeline_rates                 the loopback's timeline places rates alike
test_rtt_in_fiber_time                     the worked example of the top-level page
                                           (fiber RTT 4,999.25 clocks, arrival 5,652,
                                           1,000 TQ) and the borrow
test_rtt_sweep_1g                          fiber RTT 0 to 20 km in steps of 7.36 ns at
                                           both phases, plain and realigned
test_rtt_ten_points_at_three_distances     ten RTTs one clock apart at 0, 10 and 20 km
                                           at both phases, both rates
test_rate_check_table                      the outcome table of the MPCP page and all
                                           16 values of bits 0, 1, 4 and 5 on both
                                           paths
test_register_req_outcomes                 counting order, the 1 Gb/s range check in
                                           fiber time, link rate and sync time in
                                           REGISTER
test_discovery_gates                       0x0023 and 0x0013 with 32 and 53 TQ at
                                           reset, programmed bits kept, the ONU's 10
                                           Gb/s answer
test_discovery_windows_per_mask            grants for masks 0 to 3, 10 Gb/s first, the
                                           period across the wrap, the held timer
test_discovery_pair_placed_back_to_back    the 1 Gb/s discovery window starts at the 10
                                           Gb/s one's end
test_pacing_limit                          the run-ahead limit from AHEAD_LIMIT_TQ + 1
                                           to 2^31 - 1
test_per_rate_report_and_max_frame         52 and 825 TQ from the gep_dba page, and the
                                           backlog rule against 88 and 825 TQ
test_monitor_moves_arrival_by_window_delay early, good and late 1 Gb/s bursts judged
                                           after D, a 10 Gb/s window judged without it
test_monitor_wrong_rate_and_discovery      bursts at the wrong rate give no outcome and
                                           their windows close missing
test_receive_path                          routing and receive select of three windows
========================================== ============================================

Results
~~~~~~~

The figures below come from ``python3 -m pytest -q
dv/tests/upstream/test_models_dualrate.py``, which passes all 20 tests in
about 7 s. ``make test`` runs it with the other model tests.

=========================================== ===================================
Check                                       Figure
=========================================== ===================================
1 Gb/s RTT error over 108,696 sweep points  at most 0.58 TQ, plain and realigned
Arrival less D against the fiber time       -1.90 to +1.40 clocks
Random mixed-rate sequence                  3,000 windows, 751 changes from 1
                                            to 10 Gb/s, no fault
Same grants placed without the 1 Gb/s D     709 drain faults
=========================================== ===================================

Limits of the model
~~~~~~~~~~~~~~~~~~~

The model reads the gep_dba page as follows where it leaves a choice. While
DISC_EN is clear or DISC_RATES is 0 the period timer is held, and the first
discovery grants come at the first visit boundary after both are set, as the
unit test of release 1.1 expects. The rate-change gap is added to
``next_free`` after its pull-up to local time, so the gap also applies to a
window placed on an idle timeline, where the reset lead of 216 TQ hides it.

The model leaves out the pending places of REGISTER_REQ, the strobe of a
window placed with less time than its lead, and a burst that runs past its
window into a window of the other rate.

Dual-rate top level
-------------------

The dual-rate tests run ``gep_olt`` with ONU emulators of both rates. The
bench drives ``gmii_rx_clk`` at 125 MHz with its rising edges 0.2 ns (or
1.4 ns) after a ``clk`` edge, and it feeds the GMII port from the 1 Gb/s PCS
model and the XGMII from the 10 Gb/s one, both behind a model of the
dual-rate receiver. The bench samples ``burst_rate`` at every
``burst_start`` and hands it to the receiver.

============================ ====================================================
Part                         Function
============================ ====================================================
1 Gb/s PCS model             puts a byte whose first bit reached the receiver at
                             clock t on the first ``gmii_rx_clk`` edge at or after
                             t + 640 clocks, carries RS(255,239) parity on the
                             line only, drives RX_ER with RX_DV where two 1 Gb/s
                             bursts are lit at once, and loses bytes in its lock
                             time of ``5 x SYNC_1G_TQ - 20`` clocks
Dual-rate receiver           from each window's start (strobe plus the strobe lead
                             of its rate) routes light to the PCS of the rate on
                             ``burst_rate``, so light at the wrong rate reaches
                             neither path, and puts noise on the other path
                             (random RXD with RX_DV and RX_ER low, idle or data
                             words without a Start on the XGMII)
1 Gb/s ONU emulator          the 10 Gb/s emulator with a rate: 2 bytes a TQ, 16
                             parity bytes for each started 239 bytes of preamble
                             and frame, answers only discovery GATEs that open a
                             window of its rate, sends 0x0011 (0x0013 when it can
                             send at both rates), and its DA on a TQ boundary
10 Gb/s ONU emulator         unchanged, except that its REGISTER_REQ carries
                             0x0022 and it passes by a GATE that opens a 1 Gb/s
                             window alone
============================ ====================================================

The expected RTT of a 1 Gb/s link comes from ``rates.arrival_1g`` with the
GMII phase counted from an OLT TQ boundary, less the 653 clocks of D, so the
stored RTT is compared exactly with the model and within 1 TQ of the fiber.
Every check of the release 1.1 tests runs too, with the guards, sync time and
REPORT allowance of each window's rate. Two placement invariants are checked
on the whole timeline with ``timeline.fiber_faults``, using the RTTs read
from the link table.

The model checks of these parts run without the simulator::

  python3 -m pytest dv/tests/upstream/test_gmii_models.py

====================================== =================================================
Test                                   What it shows
====================================== =================================================
test_byte_timing_both_phases           edges 0.2 ns and 1.4 ns after ``clk`` edges, every
                                       byte on the first edge at or after t + P
test_fec_stretch                       16 and 112 parity bytes for 64 and 1,518-byte
                                       frames, the 52 and 825 TQ of the gep_dba page, a
                                       gap of 31 words after a 1,518-byte frame
test_receive_delay_budget              D = 640 + 13 = 653 clocks, the worked example of
                                       the top-level page through the PCS model, RTT
                                       error at most 0.8 TQ over a sweep
test_overlap_and_noise                 two lit bursts give RX_ER with RX_DV, noise never
                                       carries RX_DV or RX_ER
test_routing_by_rate                   bursts of each rate in windows of each rate, noise
                                       without a Start, 1 Gb/s light over a 10 Gb/s burst
test_onu_answers_its_rate              REGISTER_REQs of 0x0011, 0x0013 and 0x0022 only in
                                       windows of the ONU's rate
test_onu_1g_burst_layout               laser-on and sync at 2 bytes a TQ, the DA on a TQ
                                       boundary, the REGISTER_REQ on the GMII
test_onu_1g_data_and_report            REPORT totals in 1 Gb/s line time, a burst that
                                       fits its grant, RX_ER on one byte
test_wrong_rate_burst_reaches_nothing  a burst at the wrong rate reaches no PCS
====================================== =================================================

The top-level module is ``test_dualrate``. test_register_and_traffic runs
the GMII edges 0.2 ns after the ``clk`` edges and the other tests 1.4 ns
after them. Each test registers its links once, with DISC_RATES = 3 and discovery offsets chosen so that no two
REGISTER_REQs meet unless the test wants them to, and then runs its cases
one after the other on those links.

============================== =================================================
Test                           What it shows
============================== =================================================
test_register_and_traffic      8 links of each rate register, the 1 Gb/s ones at
                               0 to 3 km with fiber lengths spread inside one
                               byte time; RTT exact to the model and within 1 TQ;
                               link rate bit; two 1 Gb/s REGISTER_REQs collide
                               and both retry; REGISTER_REQs with 0x0020 and with
                               0x0023 on the 1 Gb/s path count
                               CNT_MPCP_RATE_DROP once each; a 1 Gb/s ONU
                               answering 10 Gb/s windows is seen nowhere; traffic
                               of both rates checked frame by frame on the
                               egress; laser-on and laser-off of 1 TQ; switches
                               between back-to-back windows at gaps of 0 and
                               131 TQ; ``burst_rate`` at every strobe
test_receive_faults            three false-carrier runs count three events and a
                               frame that starts with RX_ER counts nothing; RX_ER
                               in byte 100 of a frame counts CNT_MAC_RX_FCS_ERR
                               (CNT_MAC_RX_RUNT or nothing for a frame too
                               short) and the frame is lost; a burst at the wrong rate
                               closes its window missing; bursts moved by
                               TOL_TQ + 12 TQ count early and late; bursts 131 TQ
                               late count CNT_RS_RX_CUT where a 10 Gb/s window
                               follows and a frame is in progress at its select
test_resets_and_link_faults    a GMII reset alone in a frame counts one
                               CNT_RS_RX_CUT, RS_RX_PATH shows it, and the frame
                               whose RX_DV rises at the first edge after the
                               release leaves whole; a REPORT train in a 1 Gb/s
                               window straddles a deregistration and one REPORT
                               counts stale; a 1 Gb/s link drifting past the
                               guard is deregistered; a core reset during a
                               1 Gb/s frame loses it without a count, the first
                               egress transfer is a null beat and false carrier
                               at the first edge after a GMII reset counts once
test_time_wrap_both_rates      links of both rates granted on both sides of the
                               2^32 TQ wrap with every check intact
============================== =================================================

The module needs the GMII port and ``burst_rate`` of ``gep_olt``. The bench
starts ``gmii_rx_clk`` from bench clock 0, the clock at which its cycle loop
begins, and not from the first ``clk`` edge. The loop starts only after
reset, so without that the 1 Gb/s PCS model would hand every byte to the
GMII nine clocks before its latency was up, and every 1 Gb/s RTT, window
time and strobe check would be off by that much.

test_register_and_traffic shortens both discovery windows to 768 TQ, which
still holds every spaced REGISTER_REQ, and stops discovery once every ONU has
its REGISTER, because the two windows of each period otherwise leave little
time for polling. The 1 Gb/s PCS model counts the bytes it loses in the lock
time per ONU, and the lock-time check leaves out the 1 Gb/s ONU that answers
10 Gb/s windows, because that ONU takes the 10 Gb/s sync time and its bursts
reach no PCS. test_resets_and_link_faults counts a REPORT train from a
counter snapshot taken after the previous burst's REPORT has arrived, and
reads the drift of a deregistered link in that link's row.

test_receive_faults waits until each burst has passed gep_rs and its window
has closed before it reads the counters, and reads the cut count after the
last receive select of its overrun. Each of its faults goes into the next
burst of the link, and a check makes sure that the event of every step comes
after the counter reads of the step before.

The module ``test_dualrate_paths`` runs on the same bench and checks the
strobe timing of both rates, 1 Gb/s frames at every lane of the packer's
word grid, and the 1 Gb/s RTT over fiber lengths one clock apart. Its
strobe check walks the windows in placement order, each taken from its GATE
as ``A = start + RTT`` with the RTT of the OLT's link table, and matches
them one for one with the strobes. A strobe is expected at A less the lead
of its rate. Where that time is at or before the previous strobe, it is
expected no later than the timeline page's bound for a forced strobe, 3
cycles after the previous strobe or 8 cycles after the latest clock at which
the window can have been placed, ``A - 5 x (LEAD_TQ + RTT)``, if that is
later, and never before its own time.

=============================== =================================================
Test                            What it shows
=============================== =================================================
test_unequal_strobe_leads       two 10 Gb/s links at 2 km and two 1 Gb/s links
                                at 0.7 km; with
                                leads of 40 and 210 clocks every strobe of
                                back-to-back and alternating windows, discovery
                                windows of both rates included, comes exactly
                                at its lead with its rate; with 40 and 1,100
                                clocks, with every window a REPORT slot, a
                                1 Gb/s window behind a 10 Gb/s one is forced
                                behind its strobe, and a second 1 Gb/s window
                                behind that one is forced behind the forced
                                strobe (a chain); 1 Gb/s
                                discovery windows placed on an idle timeline
                                inside the 1,100-clock lead strobe at once;
                                ``burst_rate`` changes only with a strobe, one
                                strobe for every window
test_realigned_frames           1 Gb/s data frames with the accepted preambles of
                                the suite's cases a, b, g and h, each starting at
                                every lane of the idle word grid, reach the
                                egress byte for byte in order (case h with the
                                four bytes after its SFD in byte 4);
                                CNT_MAC_RX_DATA and CNT_USQ_DELIVERED count them
                                with their bytes, and no discard, FCS, size, cut
                                or drop counter moves
test_rtt_1g_steps_early_phase   eight 1 Gb/s links at 0 and 2 km with fiber
                                lengths one clock apart, GMII edges 0.2 ns after
                                ``clk``: each RTT within 1 TQ of the fiber and
                                equal to the model of the receive path, beside
                                two 10 Gb/s links at 0.4 and 0.6 TQ over whole
                                TQ that check the bench's time reference
test_rtt_1g_steps_late_phase    the same with the GMII edges 1.4 ns after ``clk``
=============================== =================================================

The lane of a frame is measured from the GMII edges at which RX_DV rises, as
the distance from the previous rise modulo 4. Each frame is sized so that the
next one of its burst starts at the lane wanted, and frames are added until
every preamble has started at every lane.

Every case of the module passes on the simulator and under Verilator.

RTT with both rates
~~~~~~~~~~~~~~~~~~~

``test_dualrate_rtt`` measures the RTT of both rates over the whole fiber
range. Each case registers 38 links in one discovery pair, with discovery
offsets that keep their REGISTER_REQs apart:

* ten 1 Gb/s links whose fiber RTTs are one clock apart at 0, 10 and 20 km,
  where the ten at 20 km end at 12,500 TQ, the largest RTT in range;
* one 1 Gb/s link at each of 2, 5 and 15 km;
* five 10 Gb/s links at 0, 2, 10 and 20 km, with RTTs of 0, 3 and 62,499
  clocks among them.

A step of one clock (3.2 ns) is shorter than a GMII byte, so the DAs of each
sweep reach their GMII edges at five different offsets. After 20,000 clocks
of polling the test reads every link entry. It requires the RTT within 1 TQ
of the fiber RTT and equal to the receive-path model of the bench, the rate
bit of the link, the registered state, no early, late or missing burst, and
the steady-state checks of the bench.

============================== ================================================
Test                           GMII clock
============================== ================================================
test_rtt_sweep_early_phase     rising edges 0.2 ns after the ``clk`` edges
test_rtt_sweep_late_phase      rising edges 1.4 ns after the ``clk`` edges
============================== ================================================

Cover points
------------

The cover points are counted as described in the verification page of
framing, downstream and resets.

===================================  ===============================  ======================================
cover point                          test                             condition
===================================  ===============================  ======================================
``up_rtt_phase_0``                   test_rtt_phases,                 RTT within the limit with a fiber
                                     test_rtt_phases_rest             delay of 0 clocks over whole TQ
``up_rtt_phase_1``                   test_rtt_phases,                 RTT within the limit with a fiber
                                     test_rtt_phases_rest             delay of 1 clocks over whole TQ
``up_rtt_phase_2``                   test_rtt_phases,                 RTT within the limit with a fiber
                                     test_rtt_phases_rest             delay of 2 clocks over whole TQ
``up_rtt_phase_3``                   test_rtt_phases,                 RTT within the limit with a fiber
                                     test_rtt_phases_rest             delay of 3 clocks over whole TQ
``up_rtt_phase_4``                   test_rtt_phases,                 RTT within the limit with a fiber
                                     test_rtt_phases_rest             delay of 4 clocks over whole TQ
``up_distance_0km``                  test_rtt_distances               ONU at 0 km registered
``up_distance_20km``                 test_rtt_distances               ONU at 20 km registered
``up_timestamp_wrap``                test_time_wrap                   timestamp after the 2^32 wrap
``up_grant_start_wrap``              test_time_wrap                   grant starts on both sides of the wrap
``up_report_after_dereg``            test_report_after_dereg          REPORT counted stale after
                                                                      deregistration
``up_register_collision``            test_register_collision          two REGISTER_REQs overlapped
``up_early_burst``                   test_burst_outside_window        early burst counted
``up_late_burst``                    test_burst_outside_window        late burst counted
``up_drift_deregistered``            test_drift                       drift counted and the link
                                                                      deregistered
``up_drift_kept``                    test_drift_kept_registered       drift counted and the link kept
``up_starvation_rule``               test_case2_deep_queue            every data grant of the deep queue at
                                                                      least one maximum frame
``up_quarantine_expiry``             test_case3_dereg_quarantine      LLID freed after its quarantine and
                                                                      not reused in it
``dual_rtt_10g``                     test_register_and_traffic,       10 Gb/s link RTT within 1 TQ
                                     test_rtt_sweep_early_phase,
                                     test_rtt_sweep_late_phase
``dual_rtt_1g``                      test_register_and_traffic,       1 Gb/s link RTT within 1 TQ
                                     test_rtt_sweep_early_phase,
                                     test_rtt_sweep_late_phase
``dual_rtt_sweep_0km``               test_rtt_sweep_early_phase,      ten 1 Gb/s RTTs one clock apart at
                                     test_rtt_sweep_late_phase        0 km, each within 1 TQ and equal to
                                                                      the model
``dual_rtt_sweep_10km``              test_rtt_sweep_early_phase,      the same at 10 km
                                     test_rtt_sweep_late_phase
``dual_rtt_sweep_20km``              test_rtt_sweep_early_phase,      the same at 20 km
                                     test_rtt_sweep_late_phase
``dual_register_collision_1g``       test_register_and_traffic        two 1 Gb/s REGISTER_REQs overlapped
``dual_rate_drop``                   test_register_and_traffic        every rate-check failure counted once
``dual_switch_10g_to_1g``            test_register_and_traffic        1 Gb/s window right behind a 10 Gb/s
                                                                      one
``dual_switch_1g_to_10g``            test_register_and_traffic        10 Gb/s window 131 TQ behind a 1 Gb/s
                                                                      one
``dual_false_carrier``               test_receive_faults              three false-carrier runs counted
``dual_rx_er_in_frame``              test_receive_faults              RX_ER after 92 frame bytes counted as
                                                                      an FCS error
``dual_wrong_rate_missing``          test_receive_faults              wrong-rate burst closed its window
                                                                      missing
``dual_overrun_cut``                 test_receive_faults              overrun into a 10 Gb/s window cut
``dual_gmii_reset_mid_frame``        test_resets_and_link_faults      GMII reset cut a frame
``dual_gmii_first_edge_frame``       test_resets_and_link_faults      frame at the first edge after the GMII
                                                                      reset left whole
``dual_report_after_dereg_1g``       test_resets_and_link_faults      1 Gb/s REPORT counted stale
``dual_drift_1g``                    test_resets_and_link_faults      1 Gb/s drift counted
``dual_core_reset_1g_in_fifo``       test_resets_and_link_faults      1 Gb/s frame lost at a core reset
                                                                      without a count
``dual_wrap_10g``                    test_time_wrap_both_rates        10 Gb/s grant starts on both sides of
                                                                      the wrap
``dual_wrap_1g``                     test_time_wrap_both_rates        1 Gb/s grant starts on both sides of
                                                                      the wrap
``paths_strobe_exact_both_rates``    test_unequal_strobe_leads        strobes of both rates exact with
                                                                      unequal leads
``paths_strobe_forced``              test_unequal_strobe_leads        strobe forced behind the previous one
``paths_strobe_chained``             test_unequal_strobe_leads        strobe of a window due by a forced one
``paths_strobe_at_once``             test_unequal_strobe_leads        window placed inside its lead strobed
``paths_gmii_lanes_and_preambles``   test_realigned_frames            every accepted preamble at every lane
                                                                      delivered intact
``paths_rtt_1g_steps_early``         test_rtt_1g_steps_early_phase    1 Gb/s RTTs one clock apart within 1 TQ
``paths_rtt_1g_steps_late``          test_rtt_1g_steps_late_phase     the same at the late GMII phase
===================================  ===============================  ======================================

Every cover point of the dual-rate tests is reached at seed 7.

Results
-------

All modules were run with seed 7 by ``make test VARIANT=olt SEED=7``, and
every test also passes under Verilator (``make coverage SEED=7``).

=========================== ====== =============================================
Test                        Result Figure
=========================== ====== =============================================
test_register_sixteen       pass   RTT error at most 0.4 TQ, 148 timestamps exact
test_rtt_distances          pass   RTT error at most 0.4 TQ from 0 to 20 km
test_rtt_phases             pass   RTT error at most 0.4 TQ
test_rtt_phases_rest        pass   RTT error at most 0.4 TQ
test_register_ack_window    pass   REGISTER_ACK 5 clocks into its window
test_time_wrap              pass   89 timestamps exact across 2^32
test_report_after_dereg     pass   of 24 REPORTs 2 garbled by the PCS model, 5
                                   received (2 stale), 17 rejected by the RS
test_register_collision     pass
test_register_no_collision  pass
test_burst_outside_window   pass   1 early, 1 late
test_drift                  pass   drift counted, link deregistered
test_drift_kept_registered  pass
test_r2_one_outstanding     pass   11 windows, each sized from its REPORT
test_r4_new_owner_clean     pass
test_r7_aged_times          pass
test_r9_gate_deadlines      pass   GATE deadlines met, 208 downstream frames
test_case2_deep_queue       pass   data parts of 106 to 297 TQ
test_case3_dereg_quarantine pass   quarantine held about 21,800 TQ of 20,000
test_case4_lock_time        pass   no byte lost in lock time
test_upstream_efficiency    pass   99.73 % of granted time, 89.77 % with guard
                                   bands, polling cycle about 244 us
test_upstream_efficiency_   pass   99.62 % of granted time, 96.05 % without the
both_rates                         1 Gb/s FEC parity, 87.58 % with guard bands,
                                   polling cycle about 238 us
test_register_and_traffic   pass   394 egress frames (37 at 1 Gb/s), burst_rate
                                   checked at 111 strobes, no cut
test_receive_faults         pass   3 cuts of 3 expected for late 1 Gb/s bursts
test_resets_and_link_faults pass
test_time_wrap_both_rates   pass   1 Gb/s RTT error at most 0.2 TQ across 2^32
test_rtt_sweep_early_phase  pass   RTT error at most 0.4 TQ at both rates, every
                                   1 Gb/s RTT equal to the model
test_rtt_sweep_late_phase   pass   the same
test_rtt_1g_steps_early_    pass   1 Gb/s RTT error at most 0.4 TQ
phase
test_rtt_1g_steps_late_     pass   1 Gb/s RTT error at most 0.4 TQ
phase
test_unequal_strobe_leads   pass   14 exact strobes with leads of 40 and 210
                                   clocks, then 8 exact, 3 forced and 3 chained
                                   with 40 and 1,100, then 3 at once, no fault
test_realigned_frames       pass   32 frames, counters match
=========================== ====== =============================================

Run time
--------

Every test case runs as its own job. The bench wakes Python once a clock,
for its monitor on the falling edge, and leaves the clocks and long waits to
the simulator. test_registration simulates about 1.5 million clocks over its
five cases, test_corners and test_review about 1.3 million each and
test_upstream_efficiency about a million. At seed 7 on a shared machine with
8 cores and a load average of 10 to 25, the longest cases were
test_rtt_distances (540,000 clocks), which took 415 s on the simulator and
210 s under Verilator, and test_register_sixteen (420,000 clocks), which took
297 s and 238 s. test_upstream_efficiency spends most of its time
registering 32 ONUs.

Limits
------

A time load moves every window already placed into another time base. The
wrap test therefore forgets the windows placed before each load, and lets
the ONUs answer discovery only after the GATEs of the older bases have passed
them. An ONU that answers such a GATE is timed from the old base, its
REGISTER_REQ measures an RTT of 0xFFFF, and the window of its REGISTER_ACK
then holds the timeline back for that long.

With 512 LLIDs the free-LLID ring returns an LLID only after every other LLID
has been used, so R4 is shown with a new LLID for the same ONU and an empty
first report, and the reuse of the same number is left to the unit tests of
gep_mpcp and gep_dba. The ONU emulators do not model the FEC stretch, so the
efficiency figure counts a frame's gap as the plain 12 bytes.
