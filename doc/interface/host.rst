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
the ONU build units 0, 1, 2, 5, 9, 10 and 11.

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
and ends with an error, which is a fault path only, because a unit that
acknowledges later could be mistaken for the next request's answer. A unit's
``err`` ends the APB access with PSLVERR.

Resets
------

A core reset (``rst_n``) alone clears all host state in the core domain,
including the registers, the frame queues and the MDIO master. The counter
table is then initialised again. While ``core_ready`` is low every access
outside offsets 0x000 to 0x008 ends at once with PSLVERR, without waiting for
the core, so the APB bus never stalls. An access that is already waiting for
the core when the core reset arrives ends with PSLVERR within about four
pclk cycles. A write in flight may or may not have taken effect. A core
reset can be shorter than the APB side can see, so the core side answers
with PSLVERR a request that is still high three clk cycles after its reset
ends. An aborted request is never executed late.

An APB reset (``presetn``) alone aborts the access in flight at the bridge.
The core side completes that access, and the APB side ignores its
acknowledge. A new access waits until nine pclk cycles after ``presetn``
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
0x010   IRQ_STATUS     W1C   0           [14:0] interrupt status, see Interrupts
0x014   IRQ_ENABLE     RW    0           [14:0] a bit set to 1 lets the status bit drive ``irq``
0x020   TBL_CTRL       RW    0           [3:0] unit, [11:8] table id, [16] write, [31] go (reads busy)
0x024   TBL_INDEX      RW    0           [15:0] entry index
0x028   TBL_STATUS     RO    0           [0] busy, [1] error of the last table access
0x030   TBL_DATA0      RW    0           entry bits 31:0
0x034   TBL_DATA1      RW    0           entry bits 63:32
0x038   TBL_DATA2      RW    0           entry bits 95:64
0x03C   TBL_DATA3      RW    0           entry bits 127:96
0x040   CNT_OVF        RC    0           counter overflow FIFO head, popped by the read
0x044   CNT_OVF_LEVEL  RO    0           [4:0] entries in the overflow FIFO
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
one clk cycle. Bits 0 to 11 are the ``gep_irq_e`` events of all units ORed
together, one cycle after they arrive. Bits 3 to 6 and 12 to 14 are raised
by the host itself.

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
11   TIME_SET          the local time was loaded
12   CNT_OVF_LOST      a wrap was lost because the overflow FIFO was full
13   RXQ_DROP          a receive frame was dropped
14   TBL_DONE          an indirect table access completed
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
one global row. An event with ``llid`` below the build's LLID count goes to
that LLID's row. Any other LLID (0x7FFF, for example) goes to the global row,
whose row number equals the LLID count (HOST_BUILD bits 31:16). The table
index of a counter is ``row * 32 + id``, and a higher index fails.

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

Each unit's events enter a four-entry FIFO. A round-robin arbiter takes one
event per clk cycle, from the waiting unit with the next higher id after the
unit served last (wrapping to the lowest id), into a read-modify-write
pipeline, which forwards its
own writes so that back-to-back events on one counter are all counted. A
table access enters the same pipeline ahead of the events and completes
within 16 clk cycles. A unit must not send more events than the FIFOs
absorb at one event per cycle in total, and one event every 12 cycles from
each unit is always safe. A FIFO overflow is a design fault and is caught
by an assertion in simulation.

When the events field or the bytes field wraps, an entry is pushed to a
16-entry overflow FIFO and CNT_WRAP is set. Read CNT_OVF to pop it:

=======  ===========================================
bits     field
=======  ===========================================
31       entry valid (0 when the FIFO was empty)
25       bytes field wrapped
24       events field wrapped
20:16    counter id
14:0     LLID (0x7FFF for the global row)
=======  ===========================================

When the FIFO is full the entry is lost and CNT_OVF_LOST is set.

After a core reset the counter table is cleared by a walk over every word,
one word per clk cycle (rows times 32 cycles, 16,416 at 512 LLIDs), and
``init_done`` then rises.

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
written, or when 16 frames are already queued. A TXQ_DATA write with no free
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
                       timeout, indirect tables, interrupt W1C and enable, an
                       event in the cycle of its own clear
test_host_reset        PSLVERR during core reset, access in the first cycle after
                       each reset, core reset and APB reset in mid-access (also
                       with pclk slower than the initialisation), traffic during
                       an APB reset
test_host_counters     events from every unit against a Python model, wraps of
                       both fields, overflow FIFO contents and loss, forwarding
                       under back-to-back events, software reads during events
test_host_frameq       receive queue with errored, oversized and cut frames, drop
                       counting, release, transmit queue with backpressure,
                       length errors and a full queue
test_host_mdio         Clause 45 frames decoded by a Python MMD model, read and
                       post-read-increment data, MDC period and its clamp
=====================  ============================================================
