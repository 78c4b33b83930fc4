Host interface (gep_host)
=========================

gep_host connects software to the block. It contains the APB4 slave, the
bridge into the core clock domain, the configuration bus master, the
interrupt controller, the per-LLID counter table, the host frame queues and
the Clause 45 MDIO master. The same unit is used in the OLT and ONU builds.

Every register is 32 bits wide and word aligned. The APB address selects a
unit window and a register inside it:

============  ===========================================================
paddr bits    meaning
============  ===========================================================
15:12         unit id (``gep_unit_e``), 0 selects the host registers below
11:2          register word index inside the unit window
1:0           ignored
============  ===========================================================

An access to a unit other than the host becomes a register request on the
configuration bus. An access to a unit id that does not exist in the build
ends with PSLVERR and has no effect. The OLT build contains units 0 to 9 and
12, and the ONU build units 0, 1, 2, 5, 9, 10, 11 and 12. Unit 12 is
gep_crypt in both builds.

Ports
-----

===============  =====  ======  ==================================================
port             dir    domain  description
===============  =====  ======  ==================================================
pclk, presetn    in     pclk    APB clock and active-low asynchronous reset
paddr[15:0]      in     pclk    APB address
psel, penable    in     pclk    APB select and enable
pwrite           in     pclk    APB write
pwdata[31:0]     in     pclk    APB write data
pstrb[3:0]       in     pclk    byte strobes
pprot[2:0]       in     pclk    ignored
prdata[31:0]     out    pclk    APB read data, zero for writes and errors
pready, pslverr  out    pclk    APB completion and error
clk, rst_n       in     clk     core clock and core reset
core_ready       in     clk     all units initialised
init_done        out    clk     counter table initialised
cfg_req          out    clk     configuration bus request
cfg_rsp          in     clk     configuration bus responses, one per unit
cnt_evt          in     clk     counter events, one port per unit
irq_evt          in     clk     interrupt event pulses, one vector per unit
irq_crypt        in     clk     CRYPT interrupt event pulse from gep_crypt
rx_beat          in     clk     receive frame beats for the host queue
rx_valid         in     clk     rx_beat is valid
tx_beat          out    clk     transmit frame beats
tx_valid         out    clk     tx_beat is valid
tx_ready         in     clk     gep_mac takes tx_beat
mdc              out    clk     MDIO clock
mdio_i           in     async   MDIO data from the bus
mdio_o, mdio_oe  out    clk     MDIO data and output enable
irq              out    clk     interrupt, active high level
===============  =====  ======  ==================================================

The ``cnt_evt``, ``irq_evt`` and ``cfg_rsp`` entries of unit 0 are not used.

APB access and the clock crossing
---------------------------------

The three registers at offsets 0x000 to 0x008 are answered in the pclk
domain without wait states, at any time, even while the core is in reset.
Writes to them are ignored.

Every other access is passed to the core domain through a four-phase
request and acknowledge handshake. The request, a busy level and the
acknowledge cross through two-flop synchronizers, and the address, data and
response are held stable while they are sampled. The APB slave inserts wait
states until the core side answers. With pclk at 100 MHz a host register
access takes about 12 pclk cycles, and a unit register access adds the
unit's own latency. The design assumes that pclk is not faster than clk.

Writes to host registers honour ``pstrb``. A byte whose strobe is low keeps
its old value in a read-write register and is taken as zero in a
write-one-to-clear or command register. The configuration bus has no byte
enables, so a write to another unit with ``pstrb`` other than 0xF ends with
PSLVERR and is not performed.

Configuration bus
-----------------

gep_host drives one request at a time and holds it until the addressed unit
answers with a one-cycle ``ack``. It listens to the ``cfg_rsp`` entry of the
addressed unit only. ``valid`` is low for at least one cycle between two
requests. A request that gets no ``ack`` within 4,096 clk cycles is withdrawn
and ends with an error, because a unit that acknowledges later could be
mistaken for the next request's answer. A link-table access of gep_mpcp can
take that long during a burst of deregistrations (gep_mpcp page, Tables). A
unit's ``err`` ends the APB access with PSLVERR.

Resets
------

A core reset (``rst_n``) alone clears all host state in the core domain,
including the registers, the frame queues and the MDIO master. The counter
table is then initialised again. While ``core_ready`` is low every access
outside offsets 0x000 to 0x008 ends at once with PSLVERR, without waiting for
the core, so the APB bus never stalls. The APB side catches every core reset,
however short, and an access that is waiting for the core when the core reset
arrives ends with PSLVERR within about four pclk cycles. The response of the
core side is not cleared by the reset, so an access that the core side had
already answered can instead end with that answer (the register's value for
a read). A write that ends with PSLVERR may or may not have taken effect. The
core side never executes or answers a request that is still high after its
reset, and an aborted request is never executed late.

An APB reset (``presetn``) alone aborts the access in flight at the bridge.
The core side completes that access, and the APB side ignores its
acknowledge. An access aborted within its first two pclk edges may or may not
be performed. One aborted later is performed once. A new access waits until nine pclk cycles after ``presetn``
rises, and until the core side is idle. The core keeps forwarding traffic,
counting events and collecting interrupts throughout.

No frame is taken from ``rx_beat`` and ``tx_valid`` stays low until
``core_ready`` is high. Counter events that arrive before ``init_done`` are
ignored.

Host registers
--------------

Offsets are byte addresses in unit window 0. RO is read only, RW read and
write, W1C write one to clear, WO write only (reads return zero), and RC read
with a side effect. An access to an offset not in the table ends with
PSLVERR.

======  =============  ====  ==========  =========================================================
offset  name           type  reset       fields
======  =============  ====  ==========  =========================================================
0x000   HOST_ID        RO    0x47450100  [31:16] 0x4745, [15:8] major 1, [7:0] minor 0
0x004   HOST_BUILD     RO    build       [0] variant (0 OLT, 1 ONU), [31:16] LLID count
0x008   HOST_READY     RO    0           [0] core ready
0x010   IRQ_STATUS     W1C   0           [16:0] interrupt status, see Interrupts
0x014   IRQ_ENABLE     RW    0           [16:0] a bit set to 1 lets the status bit drive ``irq``
0x020   TBL_CTRL       RW    0           [3:0] unit, [11:8] table id, [16] write, [31] go (reads busy)
0x024   TBL_INDEX      RW    0           [15:0] entry index
0x028   TBL_STATUS     RO    0           [0] busy, [1] error of the last table access
0x030   TBL_DATA0      RW    0           entry bits 31:0
0x034   TBL_DATA1      RW    0           entry bits 63:32
0x038   TBL_DATA2      RW    0           entry bits 95:64
0x03C   TBL_DATA3      RW    0           entry bits 127:96
0x040   CNT_OVF        RC    0           counter overflow FIFO head, popped by the read
0x044   CNT_OVF_LEVEL  RO    0           [4:0] entries in the overflow FIFO
0x04C   CNT_LOST       RC    0           [15:0] dropped counter events, [28:16] units, see Lost events
0x050   RXQ_INFO       RO    0           [31] frame ready, [30:16] LLID, [11:0] length in bytes
0x054   RXQ_DATA       RC    0           next 32-bit word of the head frame
0x058   RXQ_CTRL       WO    0           [0] release the head frame
0x05C   RXQ_LEVEL      RO    0           [10:0] words in use, [20:16] frames queued
0x060   TXQ_DATA       WO    0           appends one 32-bit word to the open frame
0x064   TXQ_SEND       WO    0           [30:16] LLID, [11:0] length in bytes, queues the open frame
0x068   TXQ_STATUS     RO    0x400       [10:0] free words, [27:16] words of the open frame
0x070   MDIO_CTRL      RW    0           [4:0] DEVAD, [12:8] PRTAD, [17:16] OP, [31] go (reads busy)
0x074   MDIO_DATA      RW    0           [15:0] address or write data
0x078   MDIO_RDATA     RO    0           [15:0] data of the last read frame
0x07C   MDIO_STATUS    RO    0           [0] busy
0x080   MDIO_DIV       RW    125         [11:0] MDC period in clk cycles, clamped to 125 to 4095
======  =============  ====  ==========  =========================================================

Byte 0 of a frame is bits 7:0 of its first word.

Interrupts
----------

Each interrupt source sets its bit of IRQ_STATUS. Writing 1 clears a bit,
and a new event in the same cycle as the clear wins, so no event is lost.
The ``irq`` output is high while any bit is set in both IRQ_STATUS and
IRQ_ENABLE. It is registered, so it follows a change of status or enable by
one clk cycle. Bits 0 to 10 are the ``gep_irq_e`` events of all units ORed
together, one cycle after they arrive. Bits 3 to 6 and 12 to 15 are raised
by the host itself. Bit 16 is set one cycle after a pulse on ``irq_crypt``.

===  ================  ===========================================================
bit  name              set when
===  ================  ===========================================================
0    REGISTERED        a link registered
1    DEREGISTERED      a link deregistered
2    DRIFT             timestamp drift was found
3    CNT_WRAP          a counter field wrapped and its entry was posted to CNT_OVF
4    RXQ_READY         a frame was added to the receive queue
5    TXQ_DONE          the last beat of a transmit frame was taken
6    MDIO_DONE         an MDIO frame completed
7    GATE_LATE         a GATE was discarded past its deadline
8    REG_DROP          a REGISTER_REQ was dropped
9    BURST_MISS        a burst was early, late or missing
10   MAC_ERROR         a MAC error event
11   (not used)        never, reads 0
12   CNT_OVF_LOST      a wrap was lost because the overflow FIFO was full
13   RXQ_DROP          a receive frame was dropped
14   TBL_DONE          an indirect table access completed
15   CNT_EVT_LOST      a counter event was dropped at a full unit FIFO
16   CRYPT             OLT: a key expired. ONU: the last key index of a class
                       changed (see the encryption page)
===  ================  ===========================================================

Indirect table access
---------------------

You read and write every per-LLID table of every unit through the TBL
registers. To write an entry, load TBL_DATA0 to TBL_DATA3 and TBL_INDEX,
then write TBL_CTRL with the unit, the table id, write = 1 and go = 1. To
read an entry, write TBL_INDEX, then TBL_CTRL with write = 0 and go = 1.
Poll TBL_STATUS until busy is 0 (or wait for TBL_DONE), check the error bit,
then read TBL_DATA0 to TBL_DATA3. A successful read loads all four data
registers. Writes to TBL_CTRL, TBL_INDEX and TBL_DATA0 to TBL_DATA3 while
busy is 1 end with PSLVERR and are ignored.

The error bit is set when the unit answers with an error, when the unit does
not exist in the build, or when the unit does not answer within 4,096 clk
cycles. A register access to a unit window waits while a table access is on
the configuration bus.

The host has one table of its own, the counter table (unit 0, table 0).
Table ids 1 to 15 of unit 0 answer with an error.

Counters
--------

The counter table holds 32 counters (``gep_cnt_e``) for each LLID row and
64 in one global row. An event with ``llid`` below the build's LLID count and
an id below 32 goes to that LLID's row. Any other LLID (0x7FFF, for example)
goes to the global row, whose row number equals the LLID count (HOST_BUILD
bits 31:16). The table index of a counter is ``row * 32 + id``, which for the
global row runs to id 63 (see Dual-rate upstream), and a higher index fails.

Every counter is one 64-bit word. Events are counted in bits 23:0 and the
event amounts (bytes) are summed in bits 63:24. Ids that carry no amount
keep bits 63:24 at zero. A table read returns the word in TBL_DATA0 and
TBL_DATA1:

==========  ===========  ==========================================
register    bits         field
==========  ===========  ==========================================
TBL_DATA0   23:0         events (24 bits)
TBL_DATA0   31:24        bytes bits 7:0
TBL_DATA1   31:0         bytes bits 39:8
==========  ===========  ==========================================

Both fields wrap. Keep your own wide totals by reading a counter and adding
the difference from the last reading, modulo the field width, at least once
per wrap time, or use the overflow FIFO below. A table write loads the whole
word, which you can use to clear or preset a counter.

No counter is kept that software can derive from others. There is no total
over all LLIDs, no sum of drop reasons and no frame count where the event
count already gives it.

Storage
~~~~~~~

The LLID rows are held in single-port SRAM, LLID count times 32 words of 64
bits, split into a low and a high half of 32 bits. Each half is one
``gep_ram_sp`` of 2,048-word macros (fakeram7_2048x39), so the 512-LLID
build uses 16 macros (8 deep, 2 wide) and the 64-LLID build 2. The 32 words
of the global row would add a ninth row of large macros, so they are held
instead in one small register-file macro (fakeregfile_64x64, which holds
all 64 global counters, 229 um\ :sup:`2` in the kit against 6,708 um\ :sup:`2` for a row
of two large macros). Both stores are driven by the same pipeline and the
split is not visible to software.

Update pipeline
~~~~~~~~~~~~~~~

Every event is a read-modify-write of one counter word, and a single-port
macro does one read or one write per clk cycle. The pipeline therefore
alternates between the two: every second clk cycle is an issue slot, in
which one operation (an event, a table read or a table write) enters the
pipeline. Its word is read in the next cycle, the SRAM output is registered
in the second, the new value is computed in the third and written in the
fourth, which is never a read cycle. The sustained rate is
therefore one operation every two clk cycles (156.25 million a second).

Operations take effect in the order in which they enter, and each one sees
the result of every operation that entered before it. The word of the
operation issued one slot earlier is not yet written when the next one
reads, so its result is forwarded into the next operation's update. Back-to-
back events on one counter are therefore all counted.

Each unit's events enter a four-entry FIFO. At an issue slot a waiting
table access always wins. Otherwise a round-robin arbiter takes the event at
the head of the waiting unit with the next higher id after the unit served
last (wrapping to the lowest id). The sources are the units of the build:
11 in the OLT (ids 0 to 9 and 12, where unit 0 is the host's own receive
queue) and 8 in the ONU (ids 0, 1, 2, 5, 9, 10, 11 and 12).

======================================================  ==========================
figure                                                  value
======================================================  ==========================
issue slots                                             one every 2 clk
event entry, its FIFO empty and no other source         1 or 2 clk after the event
waiting                                                 on ``cnt_evt``
event entry, every FIFO full                            at most 107 clk (OLT),
                                                        80 clk (ONU)
table access, from the TBL_CTRL write taking effect in  at most 8 clk
the core to TBL_STATUS busy clearing
table access, from the counters' start to their answer  at most 5 clk
init walk after a core reset                            LLID count x 32 clk
                                                        (16,384 at 512 LLIDs)
======================================================  ==========================

An event is visible to every table read that enters after it, so once an
event has waited out the entry figure above, a table read includes it. The
worst-case entry time assumes the event is fourth in its FIFO, every other
source holds four events, and software takes one slot in every 12 clk
(see below).

A table read returns the counter as left by every operation that entered
before it. A table write and an event on the same counter take effect in
their order of entry: an event that entered first is overwritten by the
written value, and an event that enters later is added to it. Because a
table access takes the first issue slot after it reaches the counters, an
event presented on ``cnt_evt`` while a table access is in progress (from the
TBL_CTRL write until TBL_STATUS busy clears) may fall on either side of it,
and the order is free. Either way the event is applied once and is never
lost. A table write never posts to the overflow FIFO itself, and an event
that wraps a written value posts as usual.

After a core reset the table is cleared by a walk that writes one word of
the LLID rows per clk cycle, LLID count times 32 cycles (16,384 at 512
LLIDs, 2,048 at 64), and clears the 64 words of the global row in its first
64 cycles.
``init_done`` then rises. Events that arrive before ``init_done`` are
ignored and are not counted as lost.

Event rates
~~~~~~~~~~~

A table access needs at least one APB write through the bridge, so software
takes at most one issue slot in every 12 clk cycles. At least five issue
slots in six are left for events, 5/12 event per clk (130 million a
second).

The table gives the fastest that each unit can send events, read from where
it drives ``cnt_evt``, and its rate under line-rate traffic of well-formed
frames (64 bytes or more on XGMII, 21 clk with preamble and minimum gap,
and 60 bytes or more on AXI4-Stream ingress).

=======  ========================================  ===================  ==============
unit     events                                    fastest              line rate
=======  ========================================  ===================  ==============
host     receive queue drops, one per frame        1 per 3 clk          1 per 21 clk
rs       one per discarded or rejected frame, at   1 per clk            1 per 21 clk
         its Start word. A Start character in
         lane 0 of every received word gives one
         event per clk.
mac      one per received frame (a Start, one      1 per clk for 4,     2 per 21 clk
         preamble word and a Terminate, 3 clk)     then 8 per 21 clk
         and one per sent frame (21 clk), merged
         through the unit's own four-entry queue
dsq      one per refused frame (one-beat frames,   1 per clk for 5      1 per 20 clk
         5 clk with the admission), flushes in     (flush), then 1 per
         chunks of 65,535 bytes at one per clk     5 clk
dss      one per late GATE discarded, at most      1 per 16 clk         1 per 21 clk
         one per 16-beat GATE
mpcp     six sources merged through an 8-entry     1 per clk for 8,     2 per 21 clk
         queue: per received MPCPDU, per sent      then 1 per 4 clk
         MPCPDU, and the timeout scanner (one      (scanner)
         visit per SCAN_INTERVAL, 4 clk or more)
dba      none                                      0                    0
usched   none                                      0                    0
usmon    one per burst outcome, 3 clk per          1 per 3 clk          1 per 21 clk
         outcome through its engine
usq      one per frame delivered and one per       2 per 16 clk         2 per 21 clk
         frame dropped
ogate    grant drops, up to two per GATE           1 per clk for 2,     2 per 21 clk
                                                   then 2 per 21 clk
orpt     one per dropped ingress frame, and a      1 per clk            1 per 15 clk
         dropped one-beat frame frees the
         ingress in the next clk
crypt    OLT: one per data frame blanked for an    1 per 21 clk (OLT),  1 per 21 clk
         expired key. ONU: one per frame            1 per 3 clk (ONU)
         discarded for a disabled key or the
         reserved code (a Start, one preamble
         word and a Terminate, 3 clk)
=======  ========================================  ===================  ==============

The line-rate figures do not add up directly, because one received frame
gives events in several units, at most four in all (gep_mac, gep_mpcp twice
and gep_usmon for an MPCPDU, for example). With four events per received
frame, two per sent frame, one per delivered frame and the refused ingress
frames, the OLT sends at most about 0.38 event per clk and the ONU about
0.35, below the 5/12 left for events. A frame that gep_crypt discards at the
ONU never reaches gep_mac, so its event takes the place of the MAC's and the
ONU figure stays. At the OLT a blanked frame adds its gep_crypt event to the
MAC's, so with every data frame blanked the OLT figure grows to about 0.43,
above the 5/12, and events can then be lost and counted as below. Blanking
only happens to queues whose key has expired. A mass timeout adds up to one event
per SCAN_INTERVAL clk from gep_mpcp on top.

The fastest figures are not absorbed. gep_rs and gep_orpt can send one event
per clk for as long as their input allows, twice the pipeline rate, and
short runs from gep_mac, gep_dsq, gep_mpcp and gep_ogate can fill their
FIFOs when other sources compete. A FIFO can therefore fill, and an event
that finds its unit's FIFO full is dropped and counted.

Lost events
~~~~~~~~~~~

Every dropped event adds one to CNT_LOST and sets CNT_EVT_LOST in
IRQ_STATUS. Several units can drop in the same clk cycle, and each drop is
counted. CNT_LOST is read and cleared in one access, and a drop in the cycle
of the read is kept for the next reading:

=======  ==================================================================
bits     field
=======  ==================================================================
15:0     events dropped since the last read, saturating at 65,535
28:16    one bit per unit (bit 16 + unit id) that dropped an event since
         the last read
=======  ==================================================================

The counts of a counter with a drop are low by the dropped events. No
counter word is otherwise affected.

Overflow FIFO
~~~~~~~~~~~~~

When an event wraps the events field or the bytes field, an entry is pushed
to a 16-entry overflow FIFO and CNT_WRAP is set. Entries are pushed in the
order in which their events entered the pipeline. Read CNT_OVF to pop the
oldest:

=======  ===========================================
bits     field
=======  ===========================================
31       entry valid (0 when the FIFO was empty)
25       bytes field wrapped
24       events field wrapped
21:16    counter id
14:0     LLID (0x7FFF for the global row)
=======  ===========================================

When the FIFO is full the entry is lost and CNT_OVF_LOST is set. The
counter itself still wraps correctly.

Receive queue
-------------

Frames with EtherType 0x8809 (OAM and unknown slow protocols) are stored in
a 4 KiB queue, from the DA to the end of the payload, without FCS. Only whole
frames are queued, at most 16 of them. A frame is dropped when it arrives
with ``err``, when it does not fit in the free space, when 16 frames are
already queued, or when a new ``sof`` arrives before its ``eof``. Beats
outside a frame (after an ``eof`` and before the next ``sof``) are ignored. A drop
counts one CNT_HOST_RXQ_DROP event in the row of the frame's LLID, with the
bytes received as the amount, and sets RXQ_DROP. Every frame queued sets
RXQ_READY.

To read a frame, read RXQ_INFO. When bit 31 is set, the head frame has the
LLID and length shown, otherwise the register reads zero. Read RXQ_DATA
ceil(length / 4) times. The frame is released after its last word is read,
and RXQ_INFO then shows the next frame. Write 1 to RXQ_CTRL bit 0 to release
the head frame without reading the rest of it. A read of RXQ_DATA with no
frame queued returns zero.

Transmit queue
--------------

The transmit queue holds 4 KiB of frames from software, at most 16 frames.
To send a frame, write its words to TXQ_DATA, first word first, then write
TXQ_SEND with the LLID and the length in bytes (DA to the end of the
payload, 14 to 2000 bytes). gep_mac pads the frame and appends the FCS.
TXQ_SEND ends with PSLVERR and discards the open frame when the length is
out of range, when ceil(length / 4) differs from the number of words
written, or when 16 frames are already queued. A frame counts as queued from
its TXQ_SEND until gep_mac takes its last beat. A TXQ_DATA write with no free
word ends with PSLVERR and the word is dropped. Frames are sent in order,
each as one burst of beats with no gap between ``sof`` and ``eof``, and
TXQ_DONE is set as each frame's last beat is taken. The words of a frame are
freed as its beats are taken.

MDIO master
-----------

The MDIO master sends Clause 45 frames: 32 preamble ones, ST = 00, OP,
PRTAD, DEVAD, the turnaround and 16 bits of address or data, most
significant bit first. Set MDIO_DIV, then MDIO_DATA for address and write
frames, then write MDIO_CTRL with go = 1. MDIO_STATUS shows busy until the
frame ends, and MDIO_DONE is then set. A read frame leaves its data in
MDIO_RDATA. A go while busy is ignored, and the frame in progress keeps the
settings it started with.

=====  ==============================
OP     frame
=====  ==============================
00     address
01     write
11     read
10     post-read-increment-address
=====  ==============================

MDIO_DIV holds the MDC period in clk cycles. A value below 125 is stored as
125 and a value above 4095 as 4095, so MDC never runs faster than a 400 ns
period at 312.5 MHz, and the register reads back the stored value. MDC is
high for period - floor(period / 2) cycles and low for floor(period / 2)
cycles, starting low. The master changes MDIO on the falling edge of MDC. It
samples read data through a two-flop synchronizer in the last clk cycle
before MDC rises, so the device must drive each bit within period - 3 clk
cycles after the preceding rising edge. The master drives the turnaround of
address and write frames as 1 then 0, and releases MDIO (``mdio_oe`` low)
from the turnaround of a read frame to its end. ``mdio_oe`` and MDC are low
between frames.

Dual-rate upstream
------------------

The dual-rate upstream adds no unit and no interrupt bit. Its registers sit in
free offsets of the unit windows of gep_rs, gep_mpcp, gep_dba and gep_usched,
and its three counters use spare words of the counter table's global row, so
the counter storage does not grow.

Registers
~~~~~~~~~

The table gives every register that the dual-rate upstream adds or changes,
with its byte offset inside its unit's window. Each register follows the
access rules of its unit page. The registers of units 6 and 7 exist in the
OLT build only. In the ONU build the new offsets of units 1 and 5 answer as
unknown offsets.

====  ======  =================  ======  ===========  ===========================================
unit  offset  name               access  reset        fields
====  ======  =================  ======  ===========  ===========================================
1     0x008   RS_BURST_GAP_1G    RW      32           [15:0] burst gap in 1 Gb/s words
1     0x00C   RS_RX_PATH         RO      0            [0] path selected (0 for 10 Gb/s, 1 for
                                                      1 Gb/s), [1] GMII side in reset
5     0x028   DISC_INFO          RW      0x0003       OLT: [15:0] discovery information of every
                                                      discovery GATE, bits 5 and 4 set per window
5     0x028   DISC_INFO          RO      0x0022       ONU: discovery information of every
                                                      REGISTER_REQ
5     0x044   SYNC_TIME_1G       RW      53           OLT: [15:0] sync time in TQ in the 1 Gb/s
                                                      discovery GATE and in the REGISTER of a
                                                      1 Gb/s link
6     0x024   DISC_RATES         RW      0x1          [0] 10 Gb/s discovery window, [1] 1 Gb/s
                                                      discovery window
6     0x028   DISC_LEN_1G_TQ     RW      1,024        [15:0] 1 Gb/s discovery window length as
                                                      the ONU sees it
6     0x02C   REPORT_1G_TQ       RW      52           [15:0] REPORT allowance of a 1 Gb/s grant
6     0x030   MAX_FRAME_1G_TQ    RW      825          [15:0] maximum frame at 1 Gb/s with FEC
                                                      parity
7     0x024   SYNC_1G_TQ         RW      53           [15:0] receiver sync time of a 1 Gb/s
                                                      window
7     0x028   BURST_LEAD_1G_CYC  RW      36           [15:0] strobe lead of a 1 Gb/s window in
                                                      clock cycles
7     0x02C   RX_DELAY_10G       RW      0            [13:0] receive delay D of the 10 Gb/s path
                                                      in clocks
7     0x030   RX_DELAY_1G        RW      653          [13:0] receive delay D of the 1 Gb/s path
                                                      in clocks
====  ======  =================  ======  ===========  ===========================================

The offsets of gep_mpcp are its word addresses 0x0A and 0x11 times four.
DISC_INFO keeps its offset. Its OLT reset value was 0x0020 and its ONU
register was read-write with 0x0020 in release 1.1. The sync time of 53 TQ is
848 ns, the default SyncTime of the EFM Clause 65 Test Suite (test "Buffer
depth"). SYNC_TIME_1G and SYNC_1G_TQ must hold the same value. The top-level
page derives the 653 clocks of RX_DELAY_1G, and the gep_dba page derives 52
and 825 TQ.

Counters
~~~~~~~~

The 32 counter ids of an LLID row are all in use in the OLT build, so the new
counters have ids 32 to 34 and exist in the global row only. The global row
is held in a register-file macro of 64 words of which release 1.1 used 32, and
it now has 64 counters. An event with an id of 32 or more goes to the global
row whatever its LLID. The table index of a global-row counter is
``LLIDS * 32 + id`` for ids 0 to 63, and a higher index fails. Ids 35 to 63
are never counted and read as written. The initialization walk clears all 64
words of the global row in its first 64 cycles.

===  ====================  ====================================================
id   counter               event
===  ====================  ====================================================
32   CNT_RS_RX_CUT         gep_rs ended a frame in progress with an Error at a
                           change of receive path or a reset of the GMII side
33   CNT_RS_FALSE_CARRIER  a run of RX_ER with RX_DV low began on the GMII
34   CNT_MPCP_RATE_DROP    a REGISTER_REQ failed the rate check
===  ====================  ====================================================

The counter id field of CNT_OVF widens to bits 21:16, so ids below 32 read as
before. A wrap of a global-row counter posts LLID 0x7FFF whatever the LLID
of the event that wrapped it.

An event that arrives with an id from 35 to 63 is discarded as it reaches
its unit's FIFO. It is not counted and not counted as lost, so those words
keep what software wrote. The walk of the global row cannot be seen at the
ports, because no table access is taken before ``init_done``, which rises
only when the LLID rows are clear, 2,048 or more cycles after the reset.

gep_host passes the new offsets of units 1, 5, 6 and 7 to their units as it
passes every other offset, so the unit decides how an offset answers. In the
ONU build the offsets of RS_BURST_GAP_1G, RS_RX_PATH and SYNC_TIME_1G
therefore reach gep_rs and gep_mpcp, which answer them as unknown offsets,
and every offset of units 6 and 7 ends with PSLVERR at the host, because
those units are absent.

A false-carrier run lasts at least one GMII byte and is followed by at least
one other, so gep_rs gives at most one CNT_RS_FALSE_CARRIER event in five clk
cycles. A cut comes at most once per window, and a rate drop at most once per
REGISTER_REQ. A 1 Gb/s frame takes ten times the clocks of a 10 Gb/s one, so
the line-rate event figures above are the worst case with both rates.

Interrupts
~~~~~~~~~~

No interrupt bit is added. A REGISTER_REQ dropped by the rate check sets
REG_DROP (bit 8), as a REGISTER_REQ dropped for want of an LLID does.
Counters wrap and post to CNT_OVF as any other.

Verification
------------

The unit tests in ``dv/tests/host`` run on the ``tb_host`` wrapper for both
builds (``-G VARIANT=0`` and ``-G VARIANT=1``), on the simulator and on
Verilator, with assertions on. Expected values come from the Python models
in the tests (counters with the arbitration order above, the queues, an MMD
for MDIO) and from this page.

=====================  ============================================================
test module            what it checks
=====================  ============================================================
test_host_regs         identification, read and write with random strobes, unknown
                       offsets, unit windows and absent units, unit errors and
                       timeout, indirect tables, interrupt W1C and enable (bit 16
                       from ``irq_crypt`` included), an
                       event in the cycle of its own clear, prdata zero on every
                       error answer whatever the unit returned
test_host_reset        PSLVERR during core reset, access in the first cycle after
                       each reset, core reset and APB reset in mid-access (also
                       with pclk slower than the initialisation), traffic during
                       an APB reset, and in the ONU build a read and a write
                       with a core reset of 1 to 8 clocks at every clock of the
                       last two pclk cycles before the answer is taken, with
                       pclk 1, 2.3 and 3.8 times the clk period
test_host_counters     events from every unit against a Python model, wraps of
                       both fields, overflow FIFO contents and loss, forwarding
                       under back-to-back events, software reads during events.
                       The run with every unit at its line rate leaves gep_crypt
                       out, whose figure added to all the others passes the
                       pipeline rate
test_host_frameq       receive queue with errored, oversized and cut frames, drop
                       counting, release, transmit queue with backpressure,
                       length errors, a full queue, and the 16-frame limit with
                       frames of 14 bytes up, counted until the last beat
test_host_mdio         Clause 45 frames decoded by a Python MMD model, read and
                       post-read-increment data, MDC period and its clamp
=====================  ============================================================

The dual-rate upstream adds these test cases to the modules above:

================================================  ===============================================
test case                                         what it checks
================================================  ===============================================
test_host_counters.test_counters_global_ids       ids 32 to 34 from LLID rows and global LLIDs
                                                  land in the global row, spare ids 35 to 63
                                                  read as written and are never counted, every
                                                  global id 32 to 63 reads back through
                                                  ``LLIDS * 32 + id``, indexes past 63 fail
test_host_counters.test_counters_global_id_wraps  wraps of ids 32 to 34 post their 6-bit id with
                                                  LLID 0x7FFF to CNT_OVF
test_host_counters.test_counters_global_row_init  a core reset clears all 64 preloaded words of
                                                  the global row
test_host_regs.test_dual_rate_offsets             every dual-rate register offset reaches its unit
                                                  at its word index, and units 6 and 7 end with
                                                  PSLVERR in the ONU build
================================================  ===============================================
