Downstream shared buffer (gep_dsq)
==================================

gep_dsq stores every downstream data frame from the AXI4-Stream ingress
until gep_dss asks for it. It holds 256 KiB in 1,024 cells of 256 bytes.
Each LLID has a linked-list queue of cells, the broadcast LLID 0x7FFF has
one more queue whose state sits in registers, and free cells are kept on a
free list threaded through the next-cell RAM. The unit answers on the
configuration bus as unit 3 (``GEP_U_DSQ``).

Storage
-------

A cell is 32 words of 64 bits, and each word carries a 4-bit tag. Word
``w`` of cell ``c`` is placed in bank ``w[0]`` at address ``{c, w[4:1]}``,
so each bank is a single-port RAM of 16,384 x 68 bits. The writer owns
bank 0 on even cycles and bank 1 on odd cycles, and the reader owns the
other bank, so both sides can move one word a cycle with no conflict. That
is twice the 32-bit stream rate, which leaves room for cell crossings and
LLID switches.

Frames are packed back to back into their queue's chain, each starting on
a new word. The tag of the last word of a frame gives its length:

=======  ===========================================================
tag      meaning
=======  ===========================================================
0000     word inside a frame
1nnn     last word of a frame, nnn + 1 valid bytes
0001     last word of a frame cut at 2,000 bytes, 8 bytes, error set
=======  ===========================================================

A frame longer than 2,000 bytes is cut at 2,000 bytes and leaves with
``err`` on its last beat. The rest of it is discarded at the ingress.

Ports
-----

================  ===  =================================================================
port              dir  description
================  ===  =================================================================
clk, rst_n        in   core clock and core reset
core_ready        in   every unit has initialized
init_done         out  set once the tables and the free list are walked (1,024 cycles)
cfg_req, cfg_rsp  in   configuration bus request, this unit's response
                  out
cnt_evt           out  counter events
s_axis_*          in   host ingress, LLID in TUSER (``s_axis_tready`` is an output)
xoff_evt          out  XOFF and XON events, one cycle each
qctl              in   queue open and close from gep_mpcp
flushed           out  one cycle, the queue of a close has been flushed
nonempty          out  one cycle, a queue went from no frames to one
rd_req            in   read request from gep_dss, valid and ready
rd_beat           out  frame beats to gep_dss, valid and ready
rd_done           out  one cycle, end of a read: LLID, bytes, empty
================  ===  =================================================================

Normal operation
----------------

Ingress
~~~~~~~

Beats enter an 8-beat FIFO. When a first beat reaches its head, the frame
is admitted or refused in one pass of the queue pipeline, which takes four
cycles. The frame is admitted when its queue is open, the queue holds fewer
cells than its drop threshold, and at least 9 cells are free (a maximum
frame spans up to 8 cells, and the free list always keeps one back). The
ingress writes one frame at a time and starts the next admission only once
the previous frame is in the RAM, so a full maximum frame is always
reserved for the frame being written. A refused frame is dropped whole and
counted once at its last beat (``CNT_DSQ_DROP``, amount = bytes).

Inside a frame the ingress takes one beat a cycle. Between frames it pauses
for the admission, so a 60-byte frame takes 20 cycles and a 2,000-byte
frame 506, both no more than the line needs (21 and 506 cycles with
preamble, FCS and gap).

The ``nonempty`` message is sent by the admission that takes a queue from
zero frames to one. A frame counts from its admission, before its last
beat has arrived.

Read protocol
~~~~~~~~~~~~~

gep_dss asks for one frame of a queue with ``rd_req``. The reader takes a
request while it is idle, in the cycle the request enters the queue
pipeline, so ``rd_req_ready`` depends on ``rd_req_valid`` in the same
cycle. The beats of the head frame follow on
``rd_beat`` (``llid`` on sof, ``mpcpdu`` 0), one a cycle while data is
there. ``rd_done`` carries the LLID, the frame's bytes and ``empty``. A
request for an empty, closed or unknown queue is answered by ``rd_done``
with 0 bytes, ``empty`` set and no beats.

``empty`` is set when no frame, whole or in progress, remains in the queue
and no frame to the queue waits at the head of the ingress for its
admission. With the ingress idle, a frame whose first beat is accepted in
cycle c clears ``empty`` of every ``rd_done`` of its queue from cycle c + 2
on. A frame that arrives later finds the queue empty and sends
``nonempty``. A read start waits while a frame to the same queue waits for
admission, so a request made after ``empty`` was clear finds that frame,
unless the admission refuses it.

``rd_done`` is sent when the frame's last word has been read from the RAM,
which can be up to 16 beats before its last beat leaves ``rd_beat``. The
next ``rd_req`` may come at once. Its beats follow the previous frame's
beats with no gap, so the scheduler's decision overlaps the end of the
frame.

Next frame of the same queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a read leaves frames in an open queue, the reader keeps the position
of the queue's next frame. If the next request names the same LLID, the
reader reads from that position in the cycle of the request, or in the next
cycle when the other bank is the reader's, without a pass through the queue
pipeline, which saves four cycles. Any other request ends the kept
position, and so does a close of the queue, so a flush never meets it.

In the cycle after a read ends, the reader looks up the next cell of the
cell that the read ended in, and it takes every later link of that cell
from the writer. The result is known before the queue can be asked for
again. A read resumed at a used-up cell therefore starts in the next cell,
and a read resumed a few words before the end of a cell crosses into the
next cell without a lookup, whatever the length of the frame.

The reader also keeps the head of the newest queue to go from no frames to
one. The admission that sends ``nonempty`` passes the head with it, and the
reader takes it one cycle later, together with the writer's position. A
request for that LLID then reads from the head in the same way. The head is
dropped when a read of that queue starts, when the queue is closed, and when
another queue sends ``nonempty``. Every other request goes through the
queue pipeline.

The first beat of the requested frame is offered within these bounds, when
its words are in the RAM:

==========================================================  ==========
request                                                     cycles
==========================================================  ==========
the queue just read, with frames left at its ``rd_done``    4
the newest queue to send ``nonempty``, from the cycle       4
after that message
any other request                                           8
any of these, when the frame starts fewer than 6 words      4 more
before the end of a cell
==========================================================  ==========

While the frame ahead is still leaving, each bound extends to the cycle
after its last beat.

When the frame's first word is not yet in the RAM at the request, the first
beat is offered within 5 cycles after the cycle in which the writer writes
that word into its bank, or within the bound of the table, whichever is
later. This covers a read that follows the writer into a frame still being
written, wherever the frame starts in its cell. It also covers a read
resumed at a used-up cell before the writer has linked the next cell. Such
a read waits for the link, which the writer makes in the cycle in which it
writes the frame's first word or one cycle before. In the unit testbench
the word's cycle is the first cycle after the frame's admission in which
the ingress write enable of a bank is asserted.

With these bounds and those of gep_dss, a frame whose first beat reaches
the ingress at least 21 cycles before the end of the previous frame's
minimum gap leaves at that gap, whether or not its queue was empty for a
moment in between. The gap is counted at the XGMII pins without the fixed
delay of gep_crypt, so at the pins of the OLT build the frame must arrive
21 + CRYPT_TX_LATENCY (28) cycles before the end of the gap.

A cell crossing stops the reads for up to 7 cycles while the next cell is
looked up. To keep the output from running dry there, the first beat of a
frame is offered only when one of these holds:

* 4 words of the frame (8 beats) are in the output FIFO;
* its last word is in the output FIFO;
* 3 words are read or on their way and at least 6 words lie before the
  next crossing;
* the reader has reached the writer, and 2 words are read or on their way.

A frame that starts a few words before the end of a cell therefore leaves
without a gap, one or two cycles later than the rest.

The reader may follow the writer inside one frame. It never reads a word
that has not reached the RAM. Once the reader has reached the writer, the
writer sets the pace. Each word waits for its own bank, so the writer's
words reach the RAM one and three cycles apart in turn, and the second
word is awaited before the first beat goes out to absorb that jitter. A
reader that follows the writer steps into the writer's next cell with the
read of the last word of a cell, so the crossing costs it no cycle. A read
resumed from a kept position at the end of a cell starts in the next cell,
so that crossing costs no cycle either. When the writer has not linked the
next cell yet, the read steps into it in the cycle after the link. If the
host pauses ``s_axis_tvalid`` inside such a frame, the reader catches up
and ``rd_valid`` falls, which gep_mac turns into an underrun. With a steady
host no underrun happens, cell crossings included.

Latency
~~~~~~~

The budget from the first AXI beat of a frame to an empty queue, with an
idle scheduler, to the XGMII Start is 24 cycles. Cycle 0 is the cycle in
which the first beat is accepted.

=====  ==============================================================
cycle  step
=====  ==============================================================
1      admission enters the queue pipeline
4      admission result, ``nonempty`` sent
5      queue head taken by the reader
6      ``rd_req`` from gep_dss (its bypass, see the gep_dss page), read
       starts from the head and waits for the writer
9      first word read, one cycle after the writer has written it (8
       in the other bank phase)
11     word registered and written into the output FIFO (10)
12     ``rd_valid`` with sof, once the second word is on its way
13     gep_dss selects the data frame, gep_mac takes sof
15     XGMII Start after gep_mac and gep_rs
=====  ==============================================================

The unit testbench measures 12 cycles from the first beat in to the first
beat out when the request comes one cycle after ``nonempty``. The OLT top
level measures 15 cycles from the first beat to the XGMII Start, for an
LLID and for broadcast.

Thresholds and flow control
---------------------------

Thresholds are counted in cells (table 1, and the three broadcast
registers). After the last beat of a frame, XOFF is sent for the LLID when
the queue holds at least its XOFF threshold and no XOFF is pending. After a
frame is read, XON is sent when the queue holds no more than its XON
threshold and XOFF is pending. A queue that empties returns its last cell,
so an idle queue owns no cell. A queue that does not empty keeps the cell of
its last read word until the read of its next frame moves into the next cell.

Opening and closing queues
--------------------------

``qctl`` with ``open`` set opens the queue and always sends XON for the
LLID, whatever the stored XOFF state, so a host paused before a core reset
is released when the link registers again.

``qctl`` with ``open`` clear closes the queue at once. Frames admitted
later are dropped and counted, and a request for the queue is answered as
for an empty queue, with ``rd_done`` of 0 bytes and ``empty`` set, even
while the queue still holds frames. The queue's whole chain is then
returned to the free list in one splice, and ``flushed`` is sent. The
splice waits while any of these remains:

* a frame of the queue that the writer is still writing;
* a frame of the queue that the reader is still reading from the RAM;
* a beat of a frame read from the queue that has not yet been taken on
  ``rd_beat``.

The first two keep a frame in flight on cells that are still its own. The
third makes ``flushed`` mean that gep_dss has taken every beat of every
frame read from the queue, which gep_mpcp relies on before it retires the
link in gep_crypt. Note that the reader's output holds 8 words, so a frame
whose ``rd_done`` has been sent can still have 16 beats to go, and a frame
behind it can be wholly in the output as well. gep_dss takes the beats
only when the line lets it, so the wait can last thousands of cycles (a
maximum frame and a stretched gap ahead of the frame).

When nothing of the queue is in flight, ``flushed`` is sent within 12
cycles of the ``qctl``. When the last thing the splice waits for is a beat
on ``rd_beat``, ``flushed`` is sent within 8 cycles of the handshake of
that beat, and never in the same cycle. Both bounds hold when no other
flush is waiting.

Flushes are made in the order of the closes, except that a flush that
waits for a frame in flight is moved behind the others, so that it delays
no queue that has nothing in flight. Up to 8 flushes can wait at once. Only
the queues with a frame in flight stay waiting for long: the writer's and,
because gep_dss asks for a frame only after the first beat of the frame
before it has been taken, at most two with frames in the reader. The bytes
of the frames flushed are counted as ``CNT_DSQ_FLUSH`` events of at most
65,535 bytes each. gep_mpcp must not open a queue again before its
``flushed`` arrives. The broadcast queue is always open and ignores
``qctl``.

Reset
-----

``s_axis_tready`` and ``rd_req_ready`` stay low until ``core_ready``.
After that the ingress discards every beat up to and including the first
TLAST and counts one ``CNT_DSQ_RESET_DISCARD`` in the global row, because
the host may have been in mid-frame when the core reset. Every queue is
closed after reset.

Counters
--------

=====================  =======  =======================================
counter                amount   event
=====================  =======  =======================================
CNT_DSQ_DROP           bytes    frame refused at admission
CNT_DSQ_FLUSH          bytes    part of a queue flushed at close
CNT_DSQ_RESET_DISCARD  0        beats discarded after a core reset
=====================  =======  =======================================

Registers
---------

Offsets are byte offsets in the unit window. Every register is 32 bits.

========  ==================  ======  ======  ==============================================
offset    name                access  reset   fields
========  ==================  ======  ======  ==============================================
0x000     DSQ_STATUS          RO      0       bit 0 init_done, bits 26:16 free cells
0x004     DSQ_BCAST_DROP      RW      1024    bits 10:0 drop threshold of the broadcast queue
0x008     DSQ_BCAST_XOFF      RW      2047    bits 10:0 XOFF threshold of the broadcast queue
0x00C     DSQ_BCAST_XON       RW      0       bits 10:0 XON threshold of the broadcast queue
0x010     DSQ_BCAST_STATE     RO      0       bits 15:0 frames, bits 26:16 cells, bit 31 XOFF
========  ==================  ======  ======  ==============================================

Any other offset is answered with ``err``. A register access is answered in
two cycles.

Tables
------

The entry index is the LLID (0 to LLIDS-1). Writes carry the whole entry.

========  ===============  ======  =====================================================
table id  name             access  entry
========  ===============  ======  =====================================================
0         DSQ_TBL_QUEUE    RO      queue state, layout below
1         DSQ_TBL_THRESH   RW      bits 10:0 drop, bits 26:16 XOFF, bits 42:32 XON
========  ===============  ======  =====================================================

Thresholds are in cells. A frame is admitted while the queue holds fewer
cells than its drop threshold. XOFF is sent when a frame's last beat brings
the queue to at least the XOFF threshold, and XON when a read brings it to
the XON threshold or below. After initialization every entry holds drop
1024, XOFF 2047 and XON 0, so nothing is dropped or paused by a threshold.

Queue entry (table 0):

=======  ==========  ===========================================================
bits     field       meaning
=======  ==========  ===========================================================
0        open        queue accepts frames
1        writing     the ingress is writing a frame of this queue
2        xoff        XOFF was sent and no XON since
3        has_cell    the queue owns at least one cell
13:4     head_cell   cell of the next word to read
19:14    head_off    word of the next read in head_cell (32: cell used up)
29:20    tail_cell   cell of the last word written
35:30    tail_off    words used in tail_cell (32: next write takes a new cell)
51:36    frames      frames queued, the one being written included
62:52    cells       cells owned by the queue
80:63    bytes       bytes of the whole frames queued
=======  ==========  ===========================================================

A table write is answered in 2 cycles, a table read in at most 12 cycles.
A write to table 0, an unknown table or an index at or above LLIDS is
answered with ``err``. Requests before ``init_done`` are answered with
``err``.


Assertions
----------

The unit asserts that every FIFO stays within its depth, that handshakes
hold, that a read never ends a frame that was not admitted, that a queue
with no frames owns no cell and no bytes, that the frames admitted equal
those read, flushed and still held, that no flush meets a position or a
head the reader keeps, that a kept head is still its queue's head, and
that the cells on the free list, on their way back and in queues add up to
1,024. It counts the frames of every queue that have a word in the
reader's output, and asserts that every last beat taken on ``rd_beat``
ends one of them, that the output never holds more frames than words, that
no flush is made while its queue has such a frame or is being read, and
that the wait for such a frame ends in the cycle after its last beat is
taken.

Verification
------------

The testbench ``tb_dsq`` runs the tests in ``test_dsq.py`` against a
reference model of the cell packing and a scoreboard that checks that every
frame sent leaves once, unaltered and in order, or is counted as dropped or
flushed.

====================================  ====================================================
test                                  covers
====================================  ====================================================
test_dsq_smoke                        frame lengths 1 to 2,000 bytes, broadcast queue
test_dsq_random                       random traffic, backpressure, close, flush, reopen
test_dsq_line_rate                    60 and 2,000-byte frames at line rate, LLID switches
test_dsq_latency                      first beat in to first beat out
test_dsq_cut_through_pause            reader catching the writer
test_dsq_buffered_start               frames starting 1 to 11 words before a cell end,
                                      buffered or far behind the writer, no underrun
test_dsq_follow_crossing              a frame read right behind the writer, starting 2 to
                                      30 words before a cell end and offered 0 to 25
                                      cycles after the frame before it, for an LLID and
                                      broadcast: no underrun
test_dsq_thresholds                   drop, XOFF and XON thresholds against the model
test_dsq_reset_mid_frame              core reset in mid-frame (design review R6)
test_dsq_close_while_busy             close during a write and a read (second review
                                      case 1, design review R4 on the queue side)
test_dsq_close_held_frame             close while the queue's whole frame is held at
                                      ``rd_beat`` for 3,000 cycles: ``flushed`` within 8
                                      cycles after the eof beat is taken, a request for
                                      the closed queue answered empty, and a close of a
                                      queue with nothing in flight flushed within 12
                                      cycles while another queue's frame is held
test_dsq_close_read_and_write_held    close during the read of a 2,000-byte frame, and
                                      during the write of a frame read right behind the
                                      writer, with ``rd_beat`` held for 3,000 cycles from
                                      the ``rd_done``: ``flushed`` after the write and
                                      within 8 cycles after the eof beat is taken
test_dsq_close_random_held            short random frames, ``rd_beat`` held for long
                                      stretches, closes and reopens after ``flushed``:
                                      no beat of a queue taken from its ``flushed`` on,
                                      every close flushed once, flushes passing a waiting
                                      one
test_dsq_open_sends_xon               XON on every open (second review case 5)
test_dsq_empty_request                reads of empty, closed and unknown queues
test_dsq_registers                    registers, tables, errors and answer times
test_dsq_read_end_meets_admission     a frame's last word read while the next frame to its
                                      queue is admitted, at 24 consecutive offsets around
                                      its ``rd_done``, for an LLID and broadcast, with the
                                      next frame at a cell end or not: ``empty``,
                                      ``nonempty`` and the bounds above
test_dsq_fresh_head                   a queue filled during a read of another queue and
                                      asked for after it, for an LLID and broadcast:
                                      first beat within 4 cycles, a later ``nonempty``
                                      of another queue, a request after a close and
                                      flush, and the reopened queue
test_dsq_resume_linked                a read resumed from a kept position at a used-up
                                      cell whose linked cell holds the whole next frame,
                                      for an LLID and broadcast, with the frame before
                                      it read from the RAM or right behind the writer,
                                      in both bank phases: queue state against the
                                      model, first beat within 4 cycles
test_dsq_resume_unlinked              the same with the next frame offered from 14
                                      cycles before to 1 cycle after the ``rd_done``,
                                      which resumes some reads before the writer can
                                      have written the frame's first word: frames
                                      whole and in order, no underrun, and the first
                                      beat within the bounds above, with the cycle of
                                      the writer's first word taken as 8 cycles after
                                      the frame's first beat or after the frame ahead
                                      is known to be in the RAM (its request, or its
                                      ``rd_done`` when it was read behind the writer)
test_dsq_resume_cell_end              a read resumed from a position kept 1, 5 or 6 words
                                      before a cell end, with the next frame wholly
                                      written and from every length class (up to 32 words,
                                      33 to 64, longer, ending on the last word of a cell,
                                      a word before it or elsewhere), for an LLID and
                                      broadcast, with the frame before it read from the
                                      RAM or right behind the writer, in both bank phases:
                                      queue state against the model, first beat within the
                                      bound of a kept position
====================================  ====================================================

The tests were run in the simulator at 64 LLIDs with seeds 1 and 2, in
Verilator with assertions and random initial state with seed 3, and a
subset at 512 LLIDs, before the kept position was added. The version with
the kept position was run in the simulator and in Verilator with seeds 1,
2, 3 and 7 at 64 LLIDs. The version with the head of a queue gone
non-empty was run in the simulator and in Verilator with seed 7 at 64
LLIDs, and every test passed. The version that first resumed a kept
position at the end of a cell in the linked cell was run in the simulator
and in Verilator with seed 7 at 64 LLIDs, and every test passed. The two
tests of a read resumed at a used-up cell were then added.
test_dsq_resume_linked failed every run on its first-beat bound alone,
with 7 or 8 cycles for a next frame longer than 32 words, because the
writer had linked past the linked cell and the read crossed through a
lookup. The present version, which looks up the next cell after every read
end, was run with the whole module in the simulator and in Verilator with
seeds 1, 2, 3 and 7 at 64 LLIDs, and every test passed. It was not run at
512 LLIDs.

test_dsq_resume_cell_end and the first-beat check of
test_dsq_resume_unlinked were added after that. On the version before the
next-cell lookup, test_dsq_resume_cell_end failed in the simulator at seeds
1, 2, 3 and 7 and in Verilator at seed 7 on its first-beat bound alone,
with 9 or 10 cycles (by bank phase) for a next frame of 34 words or more
kept one word before a cell end, where 8 are allowed. With the present
version the whole module, both additions included, was run in the
simulator at seeds 1, 2, 3 and 7 and in Verilator at seed 7 at 64 LLIDs,
and every test passed.

=====================================================  ==================
measurement                                            result
=====================================================  ==================
first beat in to first beat out, empty queue            12 cycles
60-byte frames, cycles a frame in and out               20.0 and 20.0
2,000-byte frames, cycles a frame in and out            505.7 and 505.8
underrun cycles with a steady host                      0
read resumed at a used-up cell, next frame whole,       3 or 4 cycles
request to first beat (test_dsq_resume_linked)
read kept 1 word before a cell end, next frame whole,   3 to 8 cycles
request to first beat (test_dsq_resume_cell_end)
read kept 5 words before a cell end, the same           3 to 7 cycles
read kept 6 words before a cell end, the same           3 or 4 cycles
=====================================================  ==================
