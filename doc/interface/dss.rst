Downstream scheduler (gep_dss)
==============================

gep_dss picks the next downstream frame. Control frames win at every frame
boundary, MPCPDUs from gep_mpcp first, then host transmit frames, then data
from gep_dsq. Data LLIDs are served by deficit round robin with a
token-bucket shaper per LLID. The unit answers on the configuration bus as
unit 4 (``GEP_U_DSS``).

Ports
-----

=====================  ===  ==========================================================
port                   dir  description
=====================  ===  ==========================================================
clk, rst_n             in   core clock and core reset
core_ready             in   every unit has initialized
init_done              out  set once the tables are walked (LLIDS + 1 cycles)
cfg_req, cfg_rsp       in   configuration bus request, this unit's response
                       out
cnt_evt, irq_evt       out  counter event and interrupt pulse of a late GATE
now                    in   local time
now_loaded             in   one cycle, the first in which ``now`` holds a loaded value
nonempty               in   a queue of gep_dsq went from no frames to one
rd_req                 out  read request to gep_dsq, valid and ready
rd_beat                in   data frame beats, valid and ready
rd_done                in   end of a read: LLID, bytes, empty
mpcp_beat              in   MPCPDUs from gep_mpcp, valid and ready
host_beat              in   host transmit frames, valid and ready
mac_beat               out  frames to gep_mac, valid and ready, ``data`` set on data
                            frames
gate_late              out  one cycle, slot and LLID of a GATE discarded as late
crypt_ann              out  one cycle, LLID of a data frame announced to gep_crypt,
                            as its read is taken or again after a cancel
crypt_cancel           out  one cycle, LLID of the live announcement that gep_crypt
                            must cancel (empty read, control frame start or late
                            first beat)
=====================  ===  ==========================================================

Transmit selection
------------------

When no frame is in progress, the unit selects a source in the order MPCP,
host, data, and keeps it until that frame's last beat has been taken. A
data frame is selected only once its announcement to gep_crypt is old
enough (below). The selection is registered, so a frame starts on
``mac_beat`` one cycle after it is selected. Beats pass through without a register, and
``mpcp_ready``, ``host_ready`` and ``rd_ready`` follow ``mac_ready``. The
``data`` field of ``mac_beat`` is set on every beat of a frame from gep_dsq
and cleared on every beat of an MPCPDU or a host frame, whatever the sources
drive.

A GATE (an MPCPDU with ``has_deadline`` set) leaves when its DA leaves the
XGMII, at the timestamp that gep_mac writes, ``now.tq + 3`` in the clock of
its sof handshake (see the MAC page). It is late when that time would be
past its deadline (modular comparison). The unit judges a GATE when it
would be selected, and again in every clock in which its sof beat is
offered to gep_mac and not yet taken, so a GATE that waits out the MAC's
stretched gap is judged when it actually leaves. The second judgement is
made a clock ahead from a register, so ``mac_valid`` of the sof beat is
withdrawn in a clock in which the GATE would be late, and in the clock of
``now_loaded``, whose judgement would be stale. A late GATE is discarded.
Its beats are taken from gep_mpcp and not sent, ``CNT_DSS_GATE_LATE`` is
counted against its LLID, ``IRQ_GATE_LATE`` is pulsed, and ``gate_late``
tells gep_usmon the slot to withdraw. So every GATE leaves by its deadline
or is discarded and counted. The timeline lead makes every GATE leave
before its deadline, so in normal operation no GATE is discarded.

Every other beat offered on ``mac_beat`` is held until it is taken.

Announcements to gep_crypt
~~~~~~~~~~~~~~~~~~~~~~~~~~

gep_crypt fixes the IV time of a data frame at its announcement, so the
unit announces each data frame ahead of its Start word and lets no other
frame start between a live announcement and its frame. MPCPDUs and host
frames are never announced.

``crypt_ann`` is valid for one cycle in each cycle in which a ``rd_req`` is
taken (``rd_req_valid`` and ``rd_req_ready``), and carries the LLID of the
request, 0x7FFF for the broadcast queue. The announcement is live from the
next clock until it is cancelled or its frame is selected. At most one
announcement is live, because at most one data frame is requested and not
yet selected. The unit raises no ``rd_req`` while the frame requested last
has neither been selected nor been answered by a ``rd_done`` of 0 bytes. A
request can be raised in the cycle of that ``rd_done``, and a raised request
stays valid until it is taken. A frame counts as selected from the clock
after the selection register takes it.

``crypt_cancel`` is valid for one cycle and carries the LLID of the live
announcement. Every announcement is cancelled at most once, in the first of
these cases:

====================================================  ========================
case                                                  ``crypt_cancel``
====================================================  ========================
gep_dsq answers the read with a ``rd_done`` of        in the cycle of that
0 bytes                                               ``rd_done``
an MPCPDU or a host frame starts (its sof beat is     in the next clock
taken by gep_mac), or the discard of a late GATE
starts, while the announcement is live, or in the
clock of the announcement
the frame's first beat is not offered on ``rd_beat``  in the 17th clock after
in the 16 clocks after the announcement               the announcement
====================================================  ========================

An announcement made in the same cycle as a cancel is the newer one, and
that cancel does not apply to it (see the gep_crypt page). A GATE discarded
as late sends nothing to gep_mac, but its beats are taken one a clock and the
GATEs behind it can be late as well, so its discard cancels as a start does.
Note that a control frame cancels at its start, not at its selection. A
control frame selected at a boundary can wait out gep_mac's stretched gap,
and an announcement made during that wait must be cancelled too.

A frame whose announcement was cancelled by a control frame or by the
timeout stays requested. It is announced again (``crypt_ann`` with the same
LLID) in the first clock in which no frame is in progress or selected,
``core_ready`` is set, no MPCPDU and no host frame is offered, and its first
beat is offered. That announcement is live from the next clock, and a
control frame that starts while it is live cancels it again. A read answered
with 0 bytes whose announcement was already cancelled gives no second
cancel and is never announced again.

The selection register takes a data frame only when its announcement is
live and was made at least 3 clocks before. A data frame selected in clock
S is taken by gep_mac in S + 1 at the earliest, and gep_mac registers its
Start word, which reaches gep_crypt's transmit input in S + 2, because
gep_crypt sits between gep_mac and gep_rs in the OLT build. The Start word
therefore reaches gep_crypt at least 5 clocks after the announcement, which
is what gep_crypt needs. gep_dsq offers the first beat of a frame no earlier
than 3 cycles after its request, so the rule never delays a frame announced
with its request. A frame announced again is selected 3 clocks after its
new announcement.

The wait between a live announcement and its frame's Start word is at most
the rest of the frame in progress when the announcement was made and that
frame's gap. A frame requested while the frame ahead of it still waits for
its gap is caught by the timeout, because its first beat cannot be offered
before the last beat of that frame, and it is announced again at the
boundary after it. A request that finds its queue empty is announced as
well, because the unit cannot know in advance that no frame will follow.
This happens when the queue was closed and flushed at retirement while the
LLID was listed, prefetched or in service, or when the frame that cleared
``empty`` of the previous ``rd_done`` was then refused by the admission.

Scheduling
----------

Active list and visits
~~~~~~~~~~~~~~~~~~~~~~

LLIDs with a non-empty queue wait in an active list, a linked list in the
links table. The broadcast queue is one more participant with its own
quantum, shaper and place in the list. Its index is LLIDS, the one after
the last LLID, and its entries of the three tables are held in registers
beside them, so every table is exactly LLIDS deep. The LLID in service
keeps its deficit, tokens and shaping parameters in registers. The next
LLID is taken from the head of the list and its state is fetched while the
current frame is sent.

A visit starts by refilling the tokens (below) and setting

    deficit = min(deficit, 0) + quantum

where a quantum of 0 is taken as 1. A frame is requested only while the
deficit is positive, the first frame of a visit included, so a visit that
starts with a deficit of 0 or less sends nothing and the LLID goes to the
tail of the list, unless it is alone (below). Its debt is repaid by one
quantum a turn, and the deficit stays between 1 - (longest frame) and the
quantum. Frames are requested one at a time, and a request also waits until
the frame requested before it has been selected (see Announcements to
gep_crypt). When a frame ends, its bytes
are taken from the deficit and from the tokens. The visit goes on while the
deficit is positive, the tokens are not negative and the queue is not
empty. It ends in one of three ways:

* the queue is empty (``rd_done.empty``): the deficit is cleared and the
  LLID leaves the list;
* the tokens are negative: the LLID goes to the calendar (below);
* the deficit is used up: the LLID is appended to the tail of the list.

An LLID is alone when no other LLID is in the active list, in the prefetch
slot or on its way to the list from the end of a visit. LLIDs on the
calendar do not count. An LLID that is alone never waits on its deficit.
Where the rules above would end its visit on a used-up deficit, or give it
a visit that sends nothing, its deficit is set to the quantum in one step
and the visit goes on. No other LLID waits, so dropping the debt changes
no share, and the deficit keeps its bounds.

With two or more LLIDs listed, a visit in debt still sends nothing, and it
takes about 12 cycles. While every listed LLID is in debt the line is
therefore idle, one visit of about 12 cycles for every quantum that each
LLID repays. Two backlogged LLIDs at a quantum of 33 with 1,042-byte frames
leave about 780 idle words after every second frame. Program every quantum
at least the longest frame where several backlogged LLIDs must share the
line rate. The reset quantum of 2,000 bytes is.

The frame is charged in the cycle its ``rd_done`` arrives, and a visit
that goes on sends its next ``rd_req`` in the following cycle, whatever the
quantum, or in the clock after the frame's selection when its ``rd_done``
came before it. A frame longer than the 16 beats that gep_dsq reads ahead is
always selected before its ``rd_done``. Together with the kept position of gep_dsq, the next frame of the
queue then reaches ``rd_beat`` 5 cycles after ``rd_done`` when its words
are in the RAM (up to 4 more when it starts near the end of a cell), so
back-to-back frames of a visit, and every frame of a lone queue, leave at
the MAC's minimum gap.

An LLID joins the list on ``nonempty`` only when its listed flag is clear,
so an LLID that is in service, prefetched, listed or on the calendar is
never linked twice. An LLID retired and reused before the scheduler met it
again is served in place. A request that finds the queue empty (a flushed
queue) ends the visit, and the LLID leaves the list.

A ``nonempty`` for the LLID whose visit is ending is held until that
visit's list step has run, so an LLID whose queue refills just after its
``rd_done`` reported it empty leaves the list first and then joins it
again, or is bypassed. Its ``rd_req`` then follows that ``rd_done`` by at
most 6 cycles, or the ``nonempty`` by 2 cycles when it comes later. Later
``nonempty`` messages wait behind a held one, so the list step takes them
in order. A ``nonempty`` for any other LLID is never held.

Shaper
~~~~~~

Tokens are kept in 1/1024 byte, the rate in 1/1024 byte per TQ and the
bucket in bytes. At a visit start

    tokens = min(bucket, tokens + rate x (now - last)),  last = now

where an elapsed time of 2^24 TQ or more fills the bucket. A negative
elapsed time means that ``last`` was written before a load of local time
backwards, so it counts as the time since the last load (``now_loaded``),
which is never more than the true time. ``now`` is registered at the unit,
so the refill uses the local time of the cycle before its step. A rate of 0
turns the shaper off. Tokens are charged after the frame, so they may go
negative by up to one frame.

Calendar
~~~~~~~~

An LLID held back by its shaper waits on a calendar wheel of 32 slots of
2^DSS_CAL_SHIFT TQ instead of the active list. Its wait is one multiply:

    wait = (floor(-tokens / 1024) + 1) x inverse_rate / 256  (TQ)

It is placed ceil(wait / slot) slots ahead of the slot that is current when
the list step takes the visit end, at least 1 and at most 30. Each slot
holds a list of LLIDs in the order they were placed, linked through the
same next pointers as the active list, and a 32-entry RAM keeps the head
and tail of every slot. When local time passes the end of the current slot,
that slot's whole list is spliced onto the tail of the active list. The
release is judged from the local time of the cycle before, so it comes at
most one cycle after the slot ends. A visit that still finds negative
tokens after the refill sends the LLID back to the calendar. A wait longer
than 30 slots therefore costs one extra visit per turn of the wheel.

A load of local time (``now_loaded``) restarts the current slot at the
loaded time and keeps every slot's list, so each LLID waits on the new time
for the slots it still had to wait, at most 31 slots from the load. No
release is due in the cycle after the load, so the list step is free for
``nonempty`` messages and the bypass keeps its latency.

Tables and writers
~~~~~~~~~~~~~~~~~~

Each table has one writer, so that a write-back can never undo another
agent's change (design review R1):

* links (next pointer, listed flag, owes flag) are written only by the list
  step, which handles ``nonempty``, visit ends, dequeues and calendar
  releases in order, one a cycle. One next pointer serves both the active
  list and the calendar, because an LLID is on at most one of them;
* service state (deficit, tokens, last update) is written only by the
  service pipeline, at a visit end and by the refresh sweep;
* shaping parameters are written only by software.

The owes flag is written when an LLID leaves the list and tells whether it
left in debt.

The broadcast entries in registers take their writes from the same writers
as the tables. The calendar's slot RAM is written only by the list step.

Refresh sweep
~~~~~~~~~~~~~

Every ``DSS_SWEEP_INTERVAL`` clocks the sweep refills and restamps one
entry of the service table, LLIDs and broadcast in turn (design review R7).
A refill can run at any time without changing the shaper's result, so the
sweep needs no knowledge of the lists. With the reset interval every entry
is visited every 0.1 x 2^30 TQ, so no stored time ages past 2^31 TQ.

Bypass and latency
~~~~~~~~~~~~~~~~~~

When the active list is empty and no LLID is prefetched, a ``nonempty`` for
an LLID that does not owe tokens passes the list by. When nothing is in
service, the LLID becomes the LLID in service at once and its first
``rd_req`` goes out 2 cycles after the message. Its service state arrives
while the frame is read, and the frame is charged once it has.

While another LLID is in service, the new LLID takes the prefetch slot and
its service state is fetched at once, while the LLID in service goes on.
It becomes the LLID in service in the cycle the current visit ends, whether
or not its state has arrived, and its first ``rd_req`` is offered in that
cycle, but never earlier than 2 cycles after the ``nonempty``. A visit whose
``rd_done`` reports its queue empty ends in the cycle of that ``rd_done``.
Any other visit end is decided from the charged state in the next cycle.
The list step takes the visit's end in the third cycle after the
``rd_done`` of an emptied queue and in the fourth after any other, ahead of
a ``nonempty``, so a ``nonempty`` that arrives in that cycle waits one cycle
more.

A prefetched LLID whose deficit is not positive after its quantum is taken
into service only when it is alone, and its deficit is then set to the
quantum. That happens in the cycle the visit in service ends without an
append, or, when no LLID is in service, in the cycle after its state
arrives. Otherwise it goes to the tail of the list once the visit in
service has ended, behind the LLID of that visit, and the next head is
prefetched. A bypassed LLID left the list with its deficit cleared, so its
first frame always has a positive deficit.

The list was empty, so the new LLID would have been its head, and DRR order
is kept. The visit in service still ends by its own rule, and an LLID whose
deficit is used up is appended behind the prefetched one. A visit start
still waits for the write-back of its own LLID, so a prefetched LLID whose
previous visit ended a few cycles earlier is charged from the written-back
state.

An LLID that left in debt goes through the list instead, so the shaper is
never passed by. The stage-by-stage budget of the whole downstream path is
on the gep_dsq page. This unit adds 2 cycles from ``nonempty`` to
``rd_req`` and 1 cycle of selection.

Change of LLID
~~~~~~~~~~~~~~

A frame of another LLID can reach this unit later than the next frame of
the same queue, because a frame that enters the ingress right behind the
previous frame gets its ``nonempty`` up to 8 cycles later than the latency
budget shows. Its read then starts from the queue head that gep_dsq keeps
for the newest queue to go non-empty, as fast as a read from the kept
position of the queue just read. In the refill tests of
``make test VARIANT=olt`` at seeds 1, 2, 3 and 7, with the stretch at 0 and
at 32/223, every frame of the other LLID whose first beat came at least 16
cycles before the end of the previous frame's minimum gap left at that gap,
which is 5 cycles inside the rule of the gep_dsq page.

Registers
---------

Offsets are byte offsets in the unit window. Every register is 32 bits.

========  ===================  ======  =========  ===========================================
offset    name                 access  reset      fields
========  ===================  ======  =========  ===========================================
0x000     DSS_STATUS           RO      0          bit 0 init_done, bit 1 a visit is running,
                                                  bit 2 the active list is not empty
0x004     DSS_CAL_SHIFT        RW      6          bits 3:0 calendar slot width, 2^n TQ
0x008     DSS_SWEEP_INTERVAL   RW      1000000    bits 31:0 clocks between two refresh steps
========  ===================  ======  =========  ===========================================

Any other offset is answered with ``err``. A register access is answered in
two cycles. ``DSS_SWEEP_INTERVAL`` must be at least 1. With LLIDS+1 entries
swept, the interval must stay below 2^30 x 5 / (LLIDS+1) clocks.

Tables
------

The entry index is the LLID (0 to LLIDS-1), or 0x7FFF for the broadcast
queue. Writes carry the whole entry.

========  ================  ======  ===================================================
table id  name              access  entry
========  ================  ======  ===================================================
0         DSS_TBL_SHAPING   RW      bits 15:0 quantum (bytes), bits 31:16 rate,
                                    bits 47:32 inverse rate, bits 67:48 bucket (bytes)
1         DSS_TBL_SERVICE   RO      bits 23:0 deficit (bytes, signed),
                                    bits 55:24 tokens (1/1024 byte, signed),
                                    bits 87:56 last update (TQ)
2         DSS_TBL_LINKS     RO      bits 9:0 next, bit 10 listed, bit 11 owes tokens
========  ================  ======  ===================================================

The rate is in 1/1024 byte per TQ (20,480 is the full 10 Gb/s line). A rate
of 0 turns the shaper off for that LLID. The inverse rate is in 1/256 TQ
per byte and must be programmed as ceil(2^18 / rate). After initialization
every entry holds quantum 2000, rate 0, inverse rate 0 and bucket 0.

A table write is answered in 2 cycles, a table read in at most 16 cycles.
The shaping table is a single-port RAM. A software write takes its port for
one cycle, in which only a visit's write-back can enter the service
pipeline, so a visit start, a sweep step or a table read waits one cycle.
A write to tables 1 or 2, an unknown table or a bad index is answered with
``err``. Requests before ``init_done`` are answered with ``err``.


Verification
------------

The testbench ``tb_dss`` drives the unit with a stand-in for gep_dsq, MPCP
and host sources, and a MAC sink. The stand-in offers a frame's first beat
3 cycles after its request at the earliest, as gep_dsq does. Expected values
come from a post-charged DRR model written from the rules above and from the
programmed rates. The announcement tests also replay the announcement rules
over a trace of the run, clock by clock, and pair every data frame with its
announcement as gep_crypt does.

=====================================  ===================================================
test                                   covers
=====================================  ===================================================
test_dss_drr_order                     exact DRR frame order and byte shares, broadcast
test_dss_shaper_rates                  1 and 2.5 Gb/s shapers beside an unshaped LLID
test_dss_r8_calendar_wait              calendar wait from the inverse rate (R8)
test_dss_r1_append_during_service      append behind the LLID in service, software write
                                       during a visit (R1)
test_dss_r7_sweep                      2.5 x 2^30 TQ idle with a short sweep (R7)
test_dss_r4_flushed_llid               flushed and reused LLID, never linked twice (R4)
test_dss_priority                      MPCP, host, data at every frame boundary
test_dss_gate_late                     late GATE discarded, counted and reported
test_dss_bypass_latency                ``nonempty`` to ``rd_req`` in 3 cycles
test_dss_queue_refills_at_frame_end    a queue that refills from 4 cycles before its
                                       ``rd_done`` to 9 cycles after it, for an LLID and
                                       broadcast: the next ``rd_req`` in the cycle after
                                       ``rd_done``, or within the bound of an ended visit,
                                       and every frame served once
test_dss_registers                     registers, tables, errors and answer times
test_dss_bypass_meets_visit_end        another LLID fills from 14 cycles before to 6
                                       cycles after the ``rd_done`` that ends a visit: its
                                       first ``rd_req`` exactly at the bypass rule
test_dss_bypass_meets_own_write_back   an LLID refills 1 to 14 cycles after its visit
                                       ended, with another LLID in service: order, and the
                                       shaper bound over its frames
test_dss_bypass_meets_shaper_block     the LLID in service goes to the calendar with
                                       another prefetched, and an LLID in debt refills:
                                       ``rd_req`` at the bypass rule, order, shaper bounds
test_dss_bypass_meets_retirement       a prefetched LLID flushed before its request: one
                                       empty answer, it leaves, one visit on reuse
test_dss_crypt_announce                random data and control traffic: every taken
                                       ``rd_req`` announced in its cycle, announcements,
                                       cancels and selections as the rules give, every
                                       data frame paired with a live announcement of its
                                       LLID at the lead, the ``data`` flag on data beats
                                       only
test_dss_drr_quantum_zero              quanta 0 and 1 with 240 and 14-byte frames: frame
                                       order against the model, equal bytes within a
                                       frame, every deficit read within its bound
test_dss_drr_quantum_below_frame       quanta 100 and 400 with 600 to 1,000-byte frames:
                                       order, byte shares 1 to 4, deficit bound
test_dss_drr_lone_queue                a lone LLID with 24 frames at quanta 3, 33 and 0
                                       and frames of 1,681, 1,042 and 1,518 bytes: order
                                       against the model, every ``rd_req`` in the cycle
                                       after the ``rd_done`` before it
test_dss_drr_left_alone_in_debt        an LLID in debt left alone as the other LLID's
                                       queue empties or is flushed: next ``rd_req`` as
                                       for an LLID without debt, at the end of that visit
                                       when prefetched, then back to back
test_dss_bypass_after_time_load        ``nonempty`` to ``rd_req`` in 3 cycles right after
                                       loads of +148,214, -14,502, +2^24 and -2^30 TQ
test_dss_calendar_after_time_load      a shaped LLID on the calendar through loads of
                                       -14,502 and +148,214 TQ: served within 31 slots,
                                       and after a load back never before its wait
test_dss_gate_late_in_gap              GATEs behind a 2,000-byte frame and a 400-cycle
                                       gap: each leaves by its deadline or is discarded,
                                       counted and reported, and only when late
test_dss_ann_passed_by_mpcp            an MPCPDU starts ahead of an announced frame: cancel
                                       in the next clock, announced again at the next
                                       boundary, selected 3 clocks later
test_dss_ann_passed_by_host            the same with a host frame
test_dss_ann_made_while_control_waits  a host frame selected and held by a 40-cycle gap,
                                       the next data frame announced in that wait: the
                                       host start cancels it
test_dss_ann_late_gate_discarded       a late GATE discarded ahead of an announced frame:
                                       cancel a clock after the discard starts, announced
                                       again at the next boundary, selected 3 clocks later
test_dss_ann_empty_read                an empty read cancels in its own cycle
test_dss_ann_empty_read_after_cancel   empty reads after a cancel by an MPCPDU start and
                                       by the timeout: no second cancel, no announcement
                                       made again
test_dss_ann_first_beat_timeout        first beats 16, 17 and 30 clocks after the
                                       announcement: no cancel, then a cancel in the 17th
                                       clock and the frame announced again with its beat
test_dss_ann_lead_after_again          a frame passed by a host frame, then behind a
                                       discarded GATE with the MAC ready: its Start word
                                       exactly 5 clocks after its new announcement
test_dss_ann_short_frames_done_first   64-byte frames with ``rd_done`` 10 cycles after the
                                       request, behind a 600-byte host frame: no request
                                       before the frame ahead is selected
test_dss_ann_timing_without_control    random data alone: announcements equal the
                                       requests, no cancel, each frame selected at the
                                       first boundary with its first beat
=====================================  ===================================================

Every test checks that a GATE sent leaves by its deadline and that every
discarded GATE is counted and reported. Every test except
``test_dss_gate_late`` and ``test_dss_gate_late_in_gap`` fails if a GATE is
discarded. The bench loads local time by driving ``now_loaded`` with the
loaded value.

The tests were run in the simulator at 16 LLIDs with seeds 1 and 2, in
Verilator with assertions and random initial state with seed 3, and a
subset at 512 LLIDs, before the one-cycle charge was added. The present
version, with the deficit rule at the visit start, the calendar and refill
after a load, the second GATE judgement and the rule for an LLID that is
alone, was run at 16 LLIDs in the simulator with seeds 1 and 7 and in
Verilator with assertions and random initial state with seed 7, and every
test passed. It was not run at other seeds. The announcement rules, with the
stand-in offering first beats 3 cycles after the request, were run the same
way (simulator at seeds 1 and 7, Verilator at seed 7), and every test
passed.

=================================================  ===========================================
measurement                                        result
=================================================  ===========================================
``nonempty`` to ``rd_req``, idle scheduler         2 cycles
``rd_done`` to the next ``rd_req`` of a visit       1 cycle
the same, lone LLID at quanta 0, 3 and 33          1 cycle (frames of 1,518, 1,681 and 1,042
                                                   bytes)
``rd_req`` of an LLID left alone in debt           0 cycles after the emptying ``rd_done`` when
                                                   prefetched, otherwise as without debt
``rd_done`` (empty) to ``rd_req`` of a refill      6 cycles
byte shares, quanta 1000, 2000, 3000, 1500         0.141, 0.267, 0.394, 0.198
                                                   (quantum shares 0.133, 0.267, 0.400, 0.200)
bytes with quanta 0 and 1, 60 frames               960 and 784 (frames of 240 and 14 bytes)
byte share, quanta 100 and 400                     0.206 (quantum share 0.200)
``nonempty`` to ``rd_req`` right after a load      2 cycles
1 and 2.5 Gb/s shapers over 30,000 TQ              60,000 and 149,000 bytes (the rates give
                                                   60,000 and 150,000)
frame spacing, 1 Gb/s with 2,000-byte frames       960 to 1,024 TQ, mean 1,003 TQ
control frame start to ``crypt_cancel``            1 cycle
announcement to ``crypt_cancel``, no first beat    17 cycles
announcement made again to the Start word at       5 cycles
gep_crypt, MAC ready
=================================================  ===========================================

Two bounded proofs cover the bypass. The list step proof (``formal/dss``,
``list.sby``) runs 18 clocks with 3 LLIDs and the broadcast entry, and lets
a bypass happen while the LLID in service is held. It checks the listed
flag, that no LLID is linked twice, that every dequeue returns the head of
a reference list, and that a bypass passes only an empty list. Local time
there may also jump to any value in a cycle that flags a load, and the proof
checks that a load restarts the current slot at the loaded time with no
release due, and that the calendar never runs ahead of local time. The visit
proof (``visit.sby``) runs 24 clocks with the same entries, a buffer that
reads one frame at a time and a service pipeline of fixed latency. It
checks that a frame is requested only while the deficit is positive, that
a prefetched LLID in debt is taken only while the list is empty, that the
deficit never exceeds the quantum, and that a visit goes on in the cycle
after its charge, whatever its deficit, when no other LLID is listed,
prefetched or on its way and neither its queue nor its shaper ends it. It
also checks that no visit start is granted while its LLID still owes a
write-back, that requests go out one at a time for an LLID the scheduler
holds and are announced in their own cycle, and the unit's assertions on
the bypass and its state. Its cover task reaches a bypass taken while its
state is still loading, the charge of that visit and a lone visit that goes
on after its deficit was used up within 11 clocks, and a prefetched LLID in
debt taken alone within 12. Both passed. With the write-back check of a visit
start removed from the unit, the visit proof fails at step 15, and with a
lone visit that adds one quantum a cycle until its deficit is positive, at
step 11.

The transmit proof (``tx.sby``) is unbounded, by k-induction of 6, with
every source free and local time counting or loaded. It checks the source
order, that frames reach the MAC whole, and that every GATE the MAC takes
leaves by its deadline or is discarded with its counter event and
``gate_late``.

The announcement proof (``ann.sby``) joins the transmit selection and the
announcement block and is unbounded, by k-induction of 20. The sources, the
requests, the answers of gep_dsq and ``mac_ready`` are free within their
handshake rules: beats and requests hold until taken, one read is open at a
time, first beats come in request order with the request's LLID, and a read
answered with 0 bytes offers no beat. It checks that a request waits for the
selection of the frame before it and is never withdrawn, that at most one
announcement is live, that every cancel meets a live announcement once with
its LLID and has one of the three causes, that each cause gives its cancel,
that a data frame is selected only under a live announcement of its LLID at
least 3 clocks old and reaches gep_mac at least 4 clocks after it, and that
an announcement is made again only as described above. Its cover task
reaches a cancel of each kind, an announcement made again, and a data frame
taken by gep_mac exactly 4 clocks after its announcement. With the lead set
to 2 clocks, a control frame start that ignores an announcement made in its
clock, a timeout one clock late, or a request gate opened by any
``rd_done``, the proof fails within 20 steps.
