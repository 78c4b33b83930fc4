ONU grant execution and laser (gep_ogate)
=========================================

gep_ogate keeps the ONU's local time locked to the OLT's timestamps, holds
the list of pending grants and executes them, and drives the laser. It also
contains the transmit delay line between gep_rs and the XGMII pins. It is
present in the ONU build only and answers on the configuration bus as
unit 10 (``GEP_U_OGATE``).

Ports
-----

=================  ===  ==============================================================
port               dir  description
=================  ===  ==============================================================
clk, rst_n         in   core clock and core reset
core_ready         in   every unit has initialised
init_done          out  high from the ninth cycle after reset
cfg_req, cfg_rsp   in   configuration bus request and this unit's response
                   out
cnt_evt            out  counter events
irq_evt            out  interrupt pulses (IRQ_DRIFT)
now                in   local time from gep_mpcp
time_set           out  load of the local time, applied in the next cycle
ts_evt             in   timestamp and arrival of a received MPCPDU
onu_grant          in   grant parsed from a GATE
onu_registered     in   the ONU is registered
grant_exec         out  one-cycle pulse when frames may be released for a grant
drift_dereg        out  one-cycle pulse, timestamp drift beyond the guard
tx_delay_clocks    out  delay line length in clocks, for gep_mac's timestamps
rs_tx              in   XGMII transmit word from gep_rs
xgmii_tx           out  XGMII transmit word at the pins
laser_en           out  laser enable, registered
=================  ===  ==============================================================

Times below are local times in TQ with a phase of 0 to 4 clocks, written
{tq, phase}. A time is reached when the modular difference between the
local time and it is zero or positive.

Time synchronization
--------------------

For every ``ts_evt`` the unit computes the time that the local counter
should hold. The DA of the MPCPDU arrived at local time {arrival, phase}
and should have arrived at {timestamp, 0}, so the correct time is the
timestamp plus the clocks elapsed since the arrival. The result is loaded
through ``time_set`` two cycles after ``ts_evt``, with the pipeline delay
added, so the local time is exact from the cycle after the load. The load
happens on every ``ts_evt``, registered or not.

The grant list compares its times against the local time of the next cycle
and registers the result, so every release, laser edge and retirement comes
from a flop. The unit predicts that time from ``now`` and ``time_set``, so
``now`` must count on by one clock a cycle or take the value of
``time_set``. If it is loaded from anywhere else, the list follows the new
time one clock late.

The drift is timestamp minus arrival, counted in clocks with the arrival
phase. While ``onu_registered`` is high, a drift of more than OGATE_GUARD TQ
in either direction pulses IRQ_DRIFT and, when DRIFT_DEREG_EN is set,
``drift_dereg`` (gep_mpcp deregisters on it). The last drift is readable in
OGATE_DRIFT.

Grant list
----------

Grants from ``onu_grant`` enter a four-entry input FIFO and are inserted one
at a time into a list of CFG.onu_grants (4) entries ordered by start time.
Grants that arrive with equal start times keep their arrival order, and the
later of the two is released one clock after the earlier.

Each grant is decided at one instant, its decision time, which is four
clocks after ``onu_grant`` presents it. The FIFO passes on one grant every
three clocks, so a grant that waits behind another is decided three clocks
after the grant ahead of it if that is later. A grant leaves the FIFO three
clocks before its decision time, and its slot can be taken by a grant
presented from the next clock on. A grant presented while the FIFO holds
four grants is dropped, even in the clock in which one of them leaves. For
example, grants presented in six consecutive clocks from clock 0 are decided
at clocks 4, 7, 10, 13, 16 and 19. The third leaves the FIFO in clock 7, so
a grant presented in clock 6 or 7 is dropped and one presented in clock 8 is
taken.

A grant that has passed the FIFO is dropped if, at its decision time,

- the list holds CFG.onu_grants grants,
- its laser-on time or its release time (below) has been reached, or
- a grant that has been released starts after it.

Otherwise it is listed from its decision time on. A grant leaves the list in
the clock of its laser-off time, or one clock after its release if that is
later, so a grant decided in that clock can take its place.
For example, with OGATE_LASER_ON 1, OGATE_SYNC 0, OGATE_DELAY 1 and
OGATE_TX_LEAD 2, a grant with start 100 has its laser-on at {100, 0} and its
release at {100, 2}. Presented at {99, 0} it is decided at {99, 4} and
listed, and presented at {99, 1} it is decided at {100, 0} and dropped.

Every dropped grant is counted in CNT_OGATE_GRANT_DROP (global row).

In the first clock in which ``onu_registered`` is low, the list and the
input FIFO are emptied, together with any grant whose decision time is later
than that clock. A grant presented in that clock is discarded as well. None
of these is counted as a drop.

Grant execution
---------------

For a grant with start S and length L (TQ), with laser-on time ON, sync time
SYNC and laser-off time OFF from the registers, the unit uses these times:

=============  ==============================  ==================================
event          local time                      effect
=============  ==============================  ==================================
laser on       {S, 0}                          ``laser_en`` rises
first data     {S + ON + SYNC, 0} at the pins  frames may start at the pins
release        first data - A clocks           ``grant_exec`` pulses
laser off      {S + L - OFF, 0}                ``laser_en`` falls, entry retired
=============  ==============================  ==================================

A is OGATE_DELAY plus OGATE_TX_LEAD clocks, the delay line plus the
transmit latency of gep_mac and gep_rs. Idle is therefore sent for ON plus
SYNC from the start, as the OLT's receiver needs to lock.

The reset value of OGATE_TX_LEAD is 2 clocks, the latency of gep_mac and
gep_rs from the sof handshake to the Start word at ``rs_tx`` (MAC framing,
Transmit). gep_orpt takes ``grant_exec`` into a register, so the first sof
handshake of a grant comes at least one clock after the pulse, and the first
Start word reaches the pins at first data or later, never before. You only
need to change OGATE_TX_LEAD if another stage is placed between gep_orpt and
gep_rs. A larger value makes frames start inside the sync time. ``grant_exec``
carries length L - ON - SYNC - OFF (zero when the guards exceed L), the
grant's kind and its force-report flag. gep_orpt sends only within that
length, so sending stops OFF before the end of the grant.

The unit converts A and the guard times into TQ over a few pipeline stages.
A write to OGATE_LASER_ON, OGATE_SYNC, OGATE_LASER_OFF, OGATE_DELAY or
OGATE_TX_LEAD applies to grants that arrive from the eighth cycle after it.
Grants are released in list order. Change OGATE_LASER_ON, OGATE_SYNC,
OGATE_DELAY and OGATE_TX_LEAD only while no grant is listed, because a
grant listed with other values can have its release out of start order and
is then released late.

Delay line and laser
--------------------

The delay line delays ``rs_tx`` by exactly OGATE_DELAY clocks (0 to 160,
512 ns) on its way to ``xgmii_tx``, and ``tx_delay_clocks`` carries the same
value. Lengths of 3 and more use a 256-word RAM, shorter ones use flops.

The line restarts after a reset and after a write that changes OGATE_DELAY.
Take clock 0 to be the clock that ends with the first rising edge after the
reset ends, or the clock in which the write is answered, which is the first
in which ``tx_delay_clocks`` shows the new value D. The pins carry idle in
clocks 0 to D - 1, and from clock D on they carry the word that ``rs_tx``
carried D clocks earlier, so the word of clock 0 is the first to leave. Words
that entered before clock 0 never reach the pins, so change OGATE_DELAY only
while nothing is being sent. A write of the value that OGATE_DELAY already
holds changes nothing. The pins carry idle while the reset is asserted.

``laser_en`` is high during every grant's laser window (above). When
DETECT_EN is set it is also high from the cycle after a non-idle word enters
the delay line until OGATE_IDLE_RUN clocks after that word has left the
pins, and at least in the cycle after it entered. With OGATE_DELAY of 1 or
more, data at the pins is therefore always covered by the laser.
LASER_FORCE holds the laser on.

Registers
---------

Offsets are byte addresses in unit window 10. An access to any other
offset, or a table access, ends with an error. Every register access is
answered in the cycle after the request.

======  ===============  ====  =====  ======================================================
offset  name             type  reset  fields
======  ===============  ====  =====  ======================================================
0x000   OGATE_CTRL       RW    0x3    bit 0 DRIFT_DEREG_EN, bit 1 DETECT_EN, bit 2
                                      LASER_FORCE
0x004   OGATE_GUARD      RW    8      bits 15:0 drift guard threshold, TQ
0x008   OGATE_LASER_ON   RW    16     bits 15:0 laser-on time ON, TQ
0x00C   OGATE_LASER_OFF  RW    16     bits 15:0 laser-off time OFF, TQ
0x010   OGATE_SYNC       RW    0      bits 15:0 sync time SYNC, TQ, from the discovery
                                      GATE
0x014   OGATE_DELAY      RW    80     bits 7:0 delay line length in clocks, writes above
                                      160 are taken as 160
0x018   OGATE_TX_LEAD    RW    2      bits 7:0 transmit latency of gep_mac and gep_rs
                                      in clocks, from the accepted first beat to the
                                      Start word at ``rs_tx``
0x01C   OGATE_IDLE_RUN   RW    8      bits 7:0 idle clocks at the pins before the
                                      detector lets the laser go off
0x020   OGATE_STATUS     RO    0      bits 2:0 grants in the list, bit 8 ``laser_en``
0x024   OGATE_DRIFT      RO    0      bits 31:0 last drift, timestamp minus arrival, TQ
======  ===============  ====  =====  ======================================================

Verification
------------

The unit tests are in ``dv/tests/onu_units`` (``test_ogate``) and run on the
simulator and on Verilator. The testbench keeps the local time with the load
rule of gep_mpcp, and expected values come from the test's own arithmetic.

=========================  ==========================================================
test                       what it checks
=========================  ==========================================================
time_sync_and_drift        loaded time exact to the clock across the 2^32 wrap and
                           every phase, drift at and beyond the guard both ways,
                           no deregistration while unregistered
grant_order_and_timing     grants given out of order run by start time across the
                           2^32 wrap, release at first data less the advance, laser
                           on at the start and off laser-off before the end, drops
                           on a full list and on a start in the past, flush on
                           deregistration
delay_line_and_detector    pins equal ``rs_tx`` exactly OGATE_DELAY clocks later for
                           0, 1, 2, 3, 7, 80 and 160 clocks, detector window to the
                           clock, no data at the pins without the laser
reset_with_grants_pending  laser off and idle pins in reset, empty list after it
insert_meets_release       a grant decided in each clock around the release of the
                           grant ahead of it, so that it is inserted in the cycle of
                           that release, both released exactly on time
insert_ahead_of_due_head   a grant that sorts ahead of the head, decided in each
                           clock from before its own laser-on to past the head's
                           release, listed only while its times are ahead, the head
                           released on time in every case
retire_meets_insert        a grant decided in each clock around the head's laser-off,
                           with a full list and with two grants listed, placed behind
                           or between them, listed only once the head has left a
                           full list
equal_starts               two grants with one start, presented 1 and 5 clocks
                           apart, both listed and released on consecutive clocks
full_list                  six grants presented on consecutive clocks, four listed
                           and two dropped, then one listed after the first retires,
                           and OGATE_STATUS reading 4
input_fifo_full            six grants with past starts on consecutive clocks, then
                           grants that would be listed in the next three clocks, of
                           which the first two find the FIFO full and the third is
                           listed, and 12 random bursts of past and future starts
flush_on_link_loss         link lost at each of 12 clocks during a burst of seven
                           grants, with one more grant in that clock: drops counted
                           only for grants decided before it, nothing released, the
                           list empty, then a grant listed again
delay_line_restart         idle for 80 clocks after a reset with data in the line and
                           on ``rs_tx``, then exact delay, and the same at changes
                           through 0, 1, 2, 3, 5, 7, 80 and 160 clocks, a write
                           above 160 and a write of the current value, with a new
                           data word on ``rs_tx`` every clock
=========================  ==========================================================

The six tests from insert_meets_release compare every release, the laser
clock by clock and the CNT_OGATE_GRANT_DROP count with the FIFO and decision
rules above, and flush_on_link_loss compares the drop count with
the same rules.
