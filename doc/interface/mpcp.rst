MPCP engine (gep_mpcp)
======================

gep_mpcp owns the local time, builds every MPCPDU the block sends, parses the
MPCPDUs it receives and keeps the registration state of every link. The same
RTL runs in both builds and ``CFG.variant`` selects the mode. In the OLT build
the per-LLID state lives in the link table and the free-LLID ring, both in
SRAM. In the ONU build the one link is held in registers and neither table
exists.

Ports
-----

All ports are synchronous to ``clk``. Message ports are one-cycle pulses
qualified by their ``valid`` field. Ports marked OLT or ONU are idle in the
other build. Two frames on ``rx_beat`` must be separated by at least one cycle
without ``rx_valid``, which the preamble of the next frame always provides,
and an assertion checks it.

==================  ======  =====  ==================================================
port                dir     build  description
==================  ======  =====  ==================================================
clk, rst_n          in      both   core clock, active-low asynchronous reset
core_ready          in      both   all units initialised, no transfer before it
init_done           out     both   link table and free ring written
cfg_req, cfg_rsp    in/out  both   configuration bus
cnt_evt             out     both   counter events, at most one a cycle
irq_evt             out     both   interrupt pulses
now                 out     both   local time
time_set            in      ONU    load of the local time from gep_ogate
rx_beat, rx_valid   in      both   received MPCPDUs from gep_mac
tx_beat, tx_valid,  out/in  both   MPCPDUs towards gep_dss (OLT) or gep_orpt (ONU)
tx_ready
lookup_req,         in/out  OLT    RS filter lookup and its answer
lookup_rsp
crypt_any_enabled   in      OLT    gep_crypt has some queue encrypted
crypt_retire,       out/in  OLT    retirement request to gep_crypt and its answer
crypt_retire_ack
report              out     OLT    REPORT contents towards gep_dba
reg_msg             out     OLT    registration and deregistration to gep_dba and
                                   gep_usmon
dba_retired         in      OLT    gep_dba has unlinked a deregistered LLID
qctl                out     OLT    queue open and close towards gep_dsq
dsq_flushed         in      OLT    gep_dsq has returned a closed queue's cells
gate_req, valid,    in/out  OLT    GATE requests from gep_usched
ready
ltim, ltim_ack      out/in  OLT    link timing write to gep_usched and its ack
usmon_dereg,        in/out  OLT    deregistration after repeated misses and the room
usmon_dereg_ready                  for one more. ``usmon_dereg`` may be valid only in
                                   the cycle after ``usmon_dereg_ready`` is high
onu_llid,           out     ONU    the ONU's LLID (0x7FFF when unregistered) and
onu_registered                     registration state. ``onu_registered`` also goes to
                                   gep_crypt, which clears the unicast key enables
                                   when it falls
onu_grant           out     ONU    grants towards gep_ogate
ts_evt              out     ONU    timestamp and arrival of each received MPCPDU
grant_exec          in      ONU    grant being executed by gep_ogate
onu_report          in      ONU    REPORT values from gep_orpt
onu_dereg           in      ONU    drift deregistration from gep_ogate
==================  ======  =====  ==================================================

Reset
-----

A core reset clears every register to its reset value. The OLT build then
writes every link entry to free and every ring slot to its own index, one
LLID a cycle, and raises ``init_done`` after ``CFG.llids`` cycles. The ONU
build raises it one cycle after reset. Until ``core_ready``,
``gate_req_ready`` is low, received MPCPDUs are ignored and nothing is sent.
Registrations do not survive a core reset, and every ONU must discover again.

Local time
----------

``now.tq`` counts time quanta (16 ns) and ``now.phase`` counts clocks 0 to 4
inside the TQ. ``tq`` increments in the cycle where ``phase`` wraps from 4 to
0. A load takes effect in the cycle after it is requested, so ``now`` holds
the loaded ``{tq, phase}`` one cycle after the request and counts on from
there. In the OLT build software loads the time by writing TIME_SET and then
TIME_LOAD with the phase. While ``crypt_any_enabled`` is high the TIME_LOAD
write is answered with an error and the time is not loaded, because a
backward jump would repeat IV times under a live key. Disable encryption on
every queue before you load the time. In the ONU build ``time_set`` from
gep_ogate loads it, and the registers only read it.

Every MPCPDU leaves gep_mpcp with the timestamp field (bytes 16 to 19) set to
zero. gep_mac writes the timestamp and holds the frame so that its DA leaves
at phase 0.

Registers
---------

Registers sit in the unit window of ``GEP_U_MPCP`` (5). Word addresses are
given, and the APB byte offset is four times the word address. A write to a
read-only register or an access to an unknown address is acknowledged with
``err`` set and has no effect. A read of a write-only
register returns 0, and so does an access to an unknown address. A register
access is acknowledged in the cycle after the request.

======  ==============  ======  ==============  ==================================================
word    name            access  reset           description
======  ==============  ======  ==============  ==================================================
0x00    CTRL            RW      0x0000_0003     bit 0: deregister on drift (OLT). bit 1: MPCP
                                                timeout enabled (both modes)
0x01    TIME_NOW        RO      0               ``now.tq``
0x02    TIME_SET        RW      0               TQ value for the next load
0x03    TIME_LOAD       WO      n/a             OLT: loads ``{TIME_SET, wdata[2:0]}``. The
                                                phase must be 0 to 4. Error without effect
                                                while ``crypt_any_enabled`` is high. ONU:
                                                error
0x04    SA_HI           RW      0               own MAC address bytes 0 and 1 (byte 0 in
                                                bits 15:8, it leaves first)
0x05    SA_LO           RW      0               own MAC address bytes 2 to 5 (byte 2 in bits
                                                31:24)
0x06    TIMEOUT         RW      3,125,000       MPCP timeout in TQ (50 ms)
0x07    DRIFT_GUARD     RW      16              OLT: largest RTT change in TQ that is not drift
0x08    QUARANTINE      RW      6,250,000       OLT: quarantine of a retired LLID in TQ (100 ms).
                                                It must exceed the ONU's MPCP timeout
0x09    SYNC_TIME       RW      32              OLT: sync time in TQ sent in REGISTER and in
                                                the discovery GATE
0x0A    DISC_INFO       RW/RO   see text        discovery information. OLT: read-write, reset
                                                0x0003, sent in the discovery GATE. ONU:
                                                read-only 0x0022, sent in REGISTER_REQ
0x0B    LASER           RW      0x0000_0808     bits 7:0 laser-on, bits 15:8 laser-off, in TQ.
                                                OLT: smallest target times in REGISTER. ONU:
                                                the times advertised in REGISTER_REQ
0x0C    SCAN_INTERVAL   RW      16              OLT: clocks between two timeout scanner visits,
                                                values below 4 act as 4
0x0D    DEREG           WO      n/a             OLT: deregisters the LLID in bits 14:0, or is
                                                answered with an error and without effect
                                                while its source FIFO is full. ONU: any write
                                                deregisters the link
0x0E    STATUS          RO      see text        OLT: bits 9:0 free LLIDs, bits 19:16 pending
                                                registrations. ONU: bit 0 registered, bits 2:1
                                                state, bits 30:16 LLID
0x0F    SEED            RW      0x0000_ACE1     ONU: backoff LFSR seed, loaded when written.
                                                Reads back the value written. A write of 0
                                                loads 1 into the LFSR
0x10    REQ_LEN         RW      8               ONU: TQ that a REGISTER_REQ needs in a
                                                discovery window, gap and FEC stretch included
0x11    SYNC_TIME_1G    RW      53              OLT: sync time in TQ of the 1 Gb/s discovery
                                                GATE and of the REGISTER of a 1 Gb/s link. ONU:
                                                unknown address
======  ==============  ======  ==============  ==================================================

ONU states reported in STATUS bits 2:1 are 0 unregistered, 1 waiting for the
REGISTER, 2 registered and waiting to send REGISTER_ACK, 3 registered.

Tables (OLT)
------------

Software reaches the tables with ``is_table`` set. A link-table access
enters the link pipeline as the software source, so it is ordered with every
other event on that LLID and sees their writes. A table access may be issued
ahead of a DEREG written before it, and then returns the entry as it was
before the deregistration. It is acknowledged within 16 cycles while the
deregistration message queue has room. A burst of deregistrations that fills
the queue delays it until their REGISTERs have been sent. If that takes more
than the host's 4,096 cycles, the access ends with the error bit and must be
repeated. A table write replaces the whole entry and sends no message to other
units, so it is meant for diagnosis and test. An index at or above
``CFG.llids``, a write to table 1 or an unknown table id is acknowledged with
``err``.

========  =========  ======  =========================================================
table_id  name       access  entry
========  =========  ======  =========================================================
0         LINK       RW      link state of one LLID, layout below
1         FREE_RING  RO      slot ``index`` of the free-LLID ring, LLID in bits 8:0
========  =========  ======  =========================================================

=========  ==========  =========================================================
bits       field       meaning
=========  ==========  =========================================================
31:0       last        local time in TQ of the last accepted MPCPDU, or the start
                       of the quarantine
47:32      rtt         round-trip time in TQ
95:48      mac         ONU MAC address (byte 0 in bits 95:88)
99:96      gen         registration generation
102:100    state       0 free, 1 pending, 2 registered, 3 retiring, 4 quarantine
103        dba_done    retiring: ``dba_retired`` seen
104        dsq_done    retiring: ``dsq_flushed`` and then ``crypt_retire_ack`` seen
105        rate        upstream rate of the link, 0 for 10 Gb/s and 1 for 1 Gb/s
=========  ==========  =========================================================

After reset every entry reads 0 (free, generation 0) and the ring holds LLIDs
0 to ``CFG.llids`` - 1 in order. The link is enabled for the RS filter in the
pending and registered states.

Counters and interrupts
-----------------------

===================  ======  =====================================================
counter              row     event
===================  ======  =====================================================
CNT_MPCP_RX          LLID    MPCPDU received without error. An MPCPDU counted as
                             CNT_MPCP_BAD_OPCODE is not counted here. An ignored
                             REGISTER_REQ is
CNT_MPCP_TX          LLID    MPCPDU taken by the scheduler, a GATE discarded as
                             late (CNT_DSS_GATE_LATE) included. A REGISTER counts
                             in the row of the port it assigns
CNT_MPCP_BAD_OPCODE  LLID    opcode this mode does not parse, or a malformed frame
CNT_MPCP_STALE       LLID    REPORT or REGISTER_ACK from a link that is not enabled,
                             an MPCPDU lost to a full source FIFO, or one whose RTT
                             is out of range (global row for a REGISTER_REQ)
CNT_MPCP_REG_DROP    global  REGISTER_REQ dropped, no LLID or no pending place
CNT_MPCP_DRIFT       LLID    RTT moved by more than DRIFT_GUARD
CNT_MPCP_TIMEOUT     LLID    MPCP timeout
CNT_MPCP_REG         LLID    registration completed (REGISTER_ACK)
CNT_MPCP_DEREG       LLID    deregistration, any cause
===================  ======  =====================================================

``IRQ_REGISTERED`` pulses with CNT_MPCP_REG, ``IRQ_DEREGISTERED`` with
CNT_MPCP_DEREG, ``IRQ_DRIFT`` with CNT_MPCP_DRIFT and ``IRQ_REG_DROP`` with
CNT_MPCP_REG_DROP and CNT_MPCP_RATE_DROP. In the ONU build the rows are the
global row.

OLT operation
-------------

Registration
~~~~~~~~~~~~

A REGISTER_REQ must arrive with LLID 0x7FFF and flags 1. It takes the next
LLID from the free ring and a place among the ``CFG.reg_fifo`` pending
registrations. The link entry becomes pending with the generation
incremented, the ONU MAC address, the measured RTT and ``last`` = now. The
link is enabled from that write on. The registration then runs these steps
in order:

1. The REGISTER (flags 3) is queued. In the next cycle ``ltim`` carries the
   LLID, RTT and the target laser times to gep_usched and ``qctl`` opens the
   queue.
2. On ``ltim_ack`` the ``reg_msg`` with ``registered`` = 1 and the generation
   goes to gep_dba and gep_usmon.

The target laser-on time is the larger of the ONU's advertised time and
LASER bits 7:0, and likewise for laser-off. A REGISTER_ACK with flags 1 and
the echoed port equal to its LLID moves a pending link to registered. Any
other REGISTER_ACK, a NACK included, deregisters a pending link. A
REGISTER_ACK to a registered link refreshes ``last`` only, whatever its flags
and echoed port.

Without a free LLID or pending place the REGISTER_REQ is dropped and counted,
and the ONU retries in a later discovery window. An ONU that registers again
before its old LLID has timed out gets a second LLID, and the old one times
out.

RTT and drift
~~~~~~~~~~~~~

Every REGISTER_REQ, REPORT and REGISTER_ACK measures the RTT as
``d = arrival.tq - timestamp`` (modular) plus 1 when ``arrival.phase`` is 3
or 4. This is the clock count ``5 * arrival.tq + phase - 5 * timestamp``
rounded to the nearest TQ. On a REPORT or REGISTER_ACK the measured RTT is
compared with the stored one. A difference above DRIFT_GUARD in either
direction is counted and raises ``IRQ_DRIFT``. With CTRL bit 0 set the link
is deregistered, and the REPORT is not passed on. With the bit clear the
stored RTT is kept.

The largest RTT the specification supports is 12,500 TQ (20 km). An MPCPDU
whose ``d``, read as a signed 32-bit value, is below 0 or above 12,500 is
dropped before the link pipeline and counted as CNT_MPCP_STALE, in the
global row for a REGISTER_REQ and in the LLID row otherwise. It takes no
LLID, does not refresh ``last``, is not checked for drift and gives no
``report``. Such a value comes from a timestamp of a time base that the OLT
has since replaced by a load of the local time, for example a REPORT that
the ONU sent before it saw the first GATE of the new time base. Without the
check its window would be placed up to 65,535 TQ ahead.

REPORT
~~~~~~

A REPORT from an enabled link gives one ``report`` message with its LLID,
the link's generation, the number of queue sets and each set's total, the
saturating 16-bit sum of its queue reports. Sets above the count read 0. A
REPORT from a link that is not enabled, including one that meets a
deregistration issued one cycle earlier, is dropped and counted as stale.

Deregistration and retirement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pending or registered link is deregistered by the MPCP timeout, drift,
``usmon_dereg``, a NACK or software (DEREG). The entry becomes retiring. The
deregistration then queues the deregistering REGISTER (flags 2, DA = the
ONU's MAC address, port = the LLID), and in the next cycle sends ``reg_msg``
with ``registered`` = 0 and ``qctl`` closing the queue. Registration and
deregistration messages leave in the order their events passed the link
pipeline, so a link deregistered while its registration is still waiting
for ``ltim_ack`` is closed after it was opened.

The queue step of the retirement has two parts. When ``dsq_flushed`` arrives
for an LLID, gep_mpcp queues the LLID (8 entries) and sends ``crypt_retire``
for it, one request at a time. gep_crypt disables the queue's encryption and
zeroes its keys, then answers with ``crypt_retire_ack`` within the 28 clocks
that the gep_crypt page gives, and assertions check the bound, the LLID and
that the queue never overflows.
The answer is the event that marks the queue step done.

The retiring entry records ``dba_retired`` and the queue step for its LLID
in either order. When both are in, the entry enters quarantine with
``last`` = now. The timeout scanner returns it to the free ring once
``now - last`` exceeds QUARANTINE. A deregistration request for a link that
is not pending or registered, and a retirement message for a link that is not
retiring, are ignored.

Timeout scanner
~~~~~~~~~~~~~~~

The scanner visits LLIDs 0 to ``CFG.llids`` - 1 in turn, one every
SCAN_INTERVAL clocks. A pending or registered link whose ``now - last``
exceeds TIMEOUT is deregistered and counted (CTRL bit 1 set). A full sweep
of 512 LLIDs at the reset interval takes 8,192 clocks (26 us).

Link pipeline
~~~~~~~~~~~~~

Every event on the link table enters one read-modify-write pipeline through
its own source FIFO. The sources are the received MPCPDUs (4 entries), the
timeout scanner (1), ``usmon_dereg``, ``dba_retired``, ``crypt_retire_ack``, the
DEREG register (4 each) and software table access (1). Drift is decided
inside the pipeline on the event that measured it. A round-robin arbiter
issues at most one event a cycle.

=======  =====================================================================
stage    work
=======  =====================================================================
S0       arbitrate and present the read address (a REGISTER_REQ takes its LLID
         from the free ring here)
S1       SRAM read, choose the write to forward from
S2       register the read word, take the entry from the chosen write or the
         word, compute the new entry and the actions
S3       write the entry, send the report, counter, interrupt and message
=======  =====================================================================

An event reads its entry in S0 and uses it in S2. The writes made in the cycle
of the read and in the next two cycles are not in the word it reads, so S2
takes the entry from the youngest of the three writes in S3 and the two before
it that hit the same LLID. That write is chosen in S1, against the write that
S2 is making, the write in S3 and the one before it, because those are the
three that S2 will see one cycle later. Back-to-back events on one LLID
therefore behave as if they were processed one at a time, in issue order. A
REPORT issued one cycle after a deregistration of its LLID sees the retiring
state and is dropped as stale.

A received MPCPDU is dropped and counted (CNT_MPCP_STALE) when its source
FIFO is full. An event that can send a message is issued only while the
deregistration message queue (16 entries) has room for four more, so the
pipeline never has to hold a result. While the queue is nearly full, for
example during a burst of deregistrations whose REGISTERs wait for the line,
only the two retirement sources issue.

The four LLID message FIFOs never overflow, and an assertion checks it:

* DEREG is refused with ``err`` while its FIFO, counting a write one cycle
  ahead of it, is full. Every DEREG acknowledged without ``err``
  deregisters its link if the link is pending or registered. You can
  retry a refused write at once, and it is taken as soon as the pipeline
  issues again.
* ``usmon_dereg_ready`` is low while the ``usmon_dereg`` FIFO, counting the
  message one cycle ahead of it, is full. gep_usmon then keeps the miss count
  and sends the deregistration at the link's next miss.
* ``dba_retired`` and ``crypt_retire_ack`` are issued ahead of every other
  source and regardless of the message queue, because they never send a
  message. gep_dba sends at most one retirement every three cycles, and
  gep_crypt answers one request at a time at least three cycles after the
  previous answer. Each FIFO is therefore served faster than it fills, and
  only an RS lookup takes a cycle from them.

RS filter lookup
~~~~~~~~~~~~~~~~

A ``lookup_req`` takes the SRAM read port in the cycle it is valid, and the
pipeline issues no event in that cycle. ``lookup_rsp`` is valid exactly
``LOOKUP_LATENCY`` (4) cycles after the request. It reflects every link-table
write made up to two cycles after the request. Requests may come every cycle.
LLID 0x7FFF is always enabled, and an LLID at or above ``CFG.llids`` is not.

Rules settled by the model checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These rules come from the model checks of the registration protocol and
the link pipeline, and the directed tests check each of them.

1. QUARANTINE must exceed the ONU's MPCP timeout. With the reset values it is
   100 ms against 50 ms. A shorter quarantine lets an LLID reach a second ONU
   while a first ONU that missed its deregistering REGISTER still uses it.
2. Only MPCPDUs with the ONU's own LLID restart its MPCP timeout. A
   discovery GATE or any other broadcast never does.
3. Retirement needs both ``dba_retired`` and the queue step (``dsq_flushed``
   followed by ``crypt_retire_ack``), in either order and in any cycles,
   before the quarantine starts. The model checks were run before the
   encryption step was added and treat the queue step as one message.
4. An ONU takes a REGISTER only while it waits for one, and a deregistering
   REGISTER only for its current port. A second REGISTER after a repeated
   REGISTER_REQ is ignored and the OLT times that LLID out.
5. The pipeline forwards from the three youngest writes. Two are not enough.

Transmit
~~~~~~~~

Each accepted ``gate_req`` becomes one GATE with one grant. A normal GATE
has LLID = ``gate_req.llid``, flags 0x11 (one grant, force report) and is 27
bytes long. A discovery GATE has LLID 0x7FFF, flags 0x09 (one grant,
discovery), SYNC_TIME and DISC_INFO after the grant, and is 31 bytes long.
Both carry ``has_deadline`` = 1 with the request's deadline and slot. A
REGISTER is 28 bytes, LLID 0x7FFF. Frames end after the last field, without
padding. Their DA is 01-80-C2-00-00-01, except REGISTER's, which is the ONU's
MAC address. GATE requests and REGISTERs share a queue of ``CFG.mpcp_fifo``
frames and take turns when both are waiting. ``gate_req_ready`` is low while
the queue is full. A frame's beats follow each other without gaps.

ONU operation
-------------

The ONU starts unregistered with LLID 0x7FFF. A discovery GATE (LLID 0x7FFF,
discovery flag) gives one ``onu_grant`` of kind ``WIN_DISCOVERY``. At the
``grant_exec`` of that window the ONU draws a 16-bit LFSR value ``r`` and,
when the window length ``len`` is at least REQ_LEN, waits
``(r * (len - REQ_LEN + 1)) >> 16`` TQ and presents the REGISTER_REQ (flags
1, pending grants ``CFG.onu_grants``, DISC_INFO, LASER). A window shorter than
REQ_LEN is skipped. A REGISTER with DA equal to the ONU's own address and
flags 3 (ack) while it waits for it sets ``onu_llid`` to the assigned port
and ``onu_registered``. Flags 4 (nack) return it to unregistered. At the
next normal ``grant_exec`` the REGISTER_ACK (flags 1, echoed port and sync
time) is presented, followed by the REPORT.

While registered, every GATE with the ONU's LLID gives one ``onu_grant`` per
grant, in order, one per cycle, with its force-report bit. At every normal
``grant_exec`` a REPORT is made ready and presented within 16 cycles, behind
the REGISTER_ACK when one is due. It carries
``ONU_SETS`` (4) queue sets with the values ``qlen[set][queue]`` of
``onu_report`` sampled at ``grant_exec``. Every set has the bitmap 0xFF and
a value for each of the eight queues, queue 0 first, so the REPORT is
always 89 bytes (the reset value of ORPT_MPCP_BYTES) and each queue-set
total at the OLT is the sum of all eight values. A queue with nothing to
report in a set is sent as 0 rather than left out, because an OLT that keeps
per-queue state would otherwise hold on to that queue's previous value.
``onu_report.busy`` is not used.

gep_orpt starts an MPCPDU only where its charge fits the grant (gep_orpt
page, Packing). A grant no longer than its guard times, or one whose
``grant_exec.length`` is below the charge plus ORPT_TAIL (9 TQ at reset),
therefore carries no REPORT, and the REPORT waits. At most one REPORT waits.
Until gep_orpt takes its first beat, every later normal ``grant_exec``
samples ``onu_report`` into it again, so the REPORT built for a grant without
room is never sent, and the next grant with room carries exactly one REPORT
with its own values. A REGISTER_ACK that finds no room waits in the same way
and opens the next grant with room, followed by the REPORT. With the reset
ORPT_MPCP_WAIT such a grant carries no data frame either, because data may
start only 16 cycles after ``grant_exec``, and the shortest data frame then
needs a ``grant_exec.length`` of 11 TQ.

If a grant is released while gep_orpt is still taking a REPORT, that REPORT
keeps its values. The new values are sampled as soon as its last beat is
presented, and the new grant's REPORT follows it.

``test_onu_top.test_report_after_grant_without_room`` checks these rules at
the ONU top level for grants of 44, 64, 69 and 72 TQ with 64 TQ of guards,
alone and two in a row, and for a REGISTER_ACK grant without room. No test
reaches a grant released while a REPORT is still being taken.

The OLT build grants no such window while its settings match the ONU's,
because gep_dba adds REPORT_TQ (10 TQ at reset) to every grant and gep_usched
places the link's laser-on and laser-off times and SYNC_TQ around it. A
grant without room reaches the ONU only when REPORT_TQ is programmed below
what the ONU needs, 0 included, with a data part of 0, or when OGATE_LASER_ON,
OGATE_SYNC and OGATE_LASER_OFF at the ONU add up to more than the laser
times and SYNC_TQ of the OLT. The OLT then receives no frame in the window.
gep_usmon closes it as missing, counts CNT_USMON_MISSING and adds one to the
link's miss count, which deregisters the link at MISS_LIMIT. Its
window-closed message lets gep_dba grant the link again, and that grant is
sized from the report table, which still holds the last REPORT received,
because only an arriving REPORT writes it.

The link is deregistered by a REGISTER with flags 2 (or 1) whose DA is the
ONU's address and whose port is its current LLID, by ``onu_dereg``, by a
DEREG write, or by the MPCP timeout: TIMEOUT TQ without an MPCPDU whose LLID
is the ONU's own. Broadcast MPCPDUs never restart the timeout. A
deregistering REGISTER for another port is ignored, because it retires an
earlier registration of the same ONU.

Every received MPCPDU without error gives a ``ts_evt`` with its timestamp
and its arrival time and phase, four cycles after its last beat.

Dual-rate upstream
------------------

In the OLT build every link has a rate, 0 for 10 Gb/s and 1 for 1 Gb/s, which
is the rate of the path on which its REGISTER_REQ arrived. gep_mpcp writes it
into the link entry when the REGISTER_REQ takes an LLID and sends it with
``ltim`` and ``reg_msg``, so gep_usched and gep_dba keep their own copies.
Every MPCPDU is stamped and parsed as before, and only the receive delay, the
sync time and the discovery information depend on the rate.

Ports and fields
~~~~~~~~~~~~~~~~

==================== ====== =====================================================
port or field        dir    description
==================== ====== =====================================================
``rx_beat.rate``     in     path of the received frame, valid on sof, from gep_mac
``rx_delay``         in     D of each rate from gep_usched, as whole TQ and the
                            remaining clocks (0 to 4)
``gate_req.rate``    in     rate of the window, used by a discovery GATE
``ltim.rate``        out    rate of the link
``reg_msg.rate``     out    rate of the link, valid with ``registered`` = 1
==================== ====== =====================================================

The link entry holds the rate in bit 105, which reads 0 after reset. The D
that applies to a frame is the one on ``rx_delay`` in the cycle of the
frame's first beat on ``rx_beat``, so you can change it while frames arrive.

RTT
~~~

gep_mpcp first moves the arrival back by the D of the frame's path, taking
whole TQ from ``arrival.tq`` and the remaining clocks from ``arrival.phase``
with a borrow of one TQ where the phase would fall below 0. The RTT, its
rounding, the range check of 0 to 12,500 TQ and the drift check then follow
the rules above on the moved arrival, so they hold in fiber time. With both D
at 0 the result is that of release 1.1. All of it is modular, and the 2^32 TQ
wrap needs no special case.

A 1 Gb/s link drifts, is checked against DRIFT_GUARD, counted and deregistered
as a 10 Gb/s one. A REPORT from a 1 Gb/s link that enters the link pipeline
one cycle after the link's deregistration is dropped and counted as stale, as
at 10 Gb/s, because the pipeline does not depend on the rate.

Discovery GATE and REGISTER
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A discovery GATE carries the sync time and the discovery information of the
rate in ``gate_req.rate``.

========== ============== =====================================================
rate       sync time      discovery information
========== ============== =====================================================
10 Gb/s    SYNC_TIME      DISC_INFO with bit 5 set and bit 4 clear
1 Gb/s     SYNC_TIME_1G   DISC_INFO with bit 4 set and bit 5 clear
========== ============== =====================================================

Bits 5 and 4 of DISC_INFO are ignored, and every other bit is sent as
programmed. A read returns all 16 bits as written. The frame stays 31 bytes
long. A REGISTER carries the sync time of the link's rate, and so does the
deregistering REGISTER. The top-level page gives the bit layout of the
discovery information.

The sync times and DISC_INFO are read when a frame is laid out for
``tx_beat``, not when its ``gate_req`` or registration is taken. A write to
them therefore also changes the frames that are still queued.

REGISTER_REQ rate check
~~~~~~~~~~~~~~~~~~~~~~~

A REGISTER_REQ that arrives on the path of rate r is accepted only when its
discovery information has the capability bit of r set, the attempt bit of r
set and the attempt bit of the other rate clear. The capability bit is bit 1
for 10 Gb/s and bit 0 for 1 Gb/s. The attempt bit is bit 5 for 10 Gb/s and
bit 4 for 1 Gb/s.

=============================================== ===================================
REGISTER_REQ                                    outcome
=============================================== ===================================
10 Gb/s path, 0x0022 (or any value with bits 1  accepted
and 5 set and bit 4 clear)
1 Gb/s path, 0x0011, or 0x0013 from an ONU      accepted
that can send at both rates
10 Gb/s path, bit 1 clear (for example the      dropped, CNT_MPCP_RATE_DROP
0x0020 of release 1.1)
either path, attempt bit of the other rate set  dropped, CNT_MPCP_RATE_DROP
1 Gb/s path, bit 0 or bit 4 clear               dropped, CNT_MPCP_RATE_DROP
=============================================== ===================================

Only a REGISTER_REQ that the engine takes (LLID 0x7FFF and flags 1) is
checked, and any other one is ignored as before. The checks are made before
the link pipeline in this order: the rate check, the RTT range check, then
the free LLID and the pending place. A REGISTER_REQ that fails one is counted
once, by the first check it fails. A rate drop takes no LLID, changes no
entry, counts in the global row and pulses ``IRQ_REG_DROP`` like
CNT_MPCP_REG_DROP. The ONU retries in a later window.

A burst sent at the wrong rate never reaches gep_mpcp, because the receiver
routes it to the PCS of the window's rate, which cannot lock to it. A 10 Gb/s
ONU that answers a 1 Gb/s discovery GATE, or a 1 Gb/s ONU that answers a
10 Gb/s one, is therefore not counted here, and it waits for a REGISTER
until its own timeout.

Two REGISTER_REQs that collide in a 1 Gb/s discovery window overlap at the
receiver, and the 1 Gb/s PCS model turns the overlap into RX_ER. Both frames
are discarded by gep_rs or ended as errored by gep_mac, neither reaches
gep_mpcp, and both ONUs retry after their random backoff, as at 10 Gb/s.

ONU build
~~~~~~~~~

The ONU answers a discovery GATE only when bit 5 of its discovery information
is set. Any other discovery GATE gives no ``onu_grant`` and no counter event,
so it is not counted as CNT_MPCP_RX either, and as a broadcast MPCPDU it does
not restart the MPCP timeout. It still gives its ``ts_evt``, because its
timestamp is the OLT's time whatever the window's rate. In ONU mode DISC_INFO
is read only and holds 0x0022, the 10 Gb/s capability and attempt bits, which
every REGISTER_REQ carries.

Registers and counters
~~~~~~~~~~~~~~~~~~~~~~

SYNC_TIME_1G (word 0x11) and the changed DISC_INFO (word 0x0A) are in the
register table above, and the host page lists them with the other per-rate
registers. SYNC_TIME_1G must equal SYNC_1G_TQ of gep_usched, as SYNC_TIME
equals SYNC_TQ.

=================== ====== =====================================================
counter             row    event
=================== ====== =====================================================
CNT_MPCP_RATE_DROP  global REGISTER_REQ dropped by the rate check
=================== ====== =====================================================

Unit tests
----------

The unit tests are in ``dv/tests/mpcp/`` and run on the testbench wrappers
``tb_mpcp_olt`` (64 LLIDs) and ``tb_mpcp_onu``. Expected frames, RTTs and
REPORT totals come from ``mpcp_frames.py``, which is written from the frame
formats and not from the RTL. ``tb_mpcp_olt`` answers every ``crypt_retire``
two clocks later in place of gep_crypt. They pass on the simulator and on Verilator
with assertions on and random initial state.

===========================================  =========================================================
test                                         checks
===========================================  =========================================================
test_local_time_and_load                     TQ and phase against a testbench counter, load, 2^32 wrap
test_time_load_refused_while_encrypted       TIME_LOAD answered with an error and without effect
                                             while ``crypt_any_enabled`` is high, accepted after
test_gate_builder                            GATE and discovery GATE bytes and header fields,
                                             ``gate_req_ready`` low with the queue full, backpressure
test_rtt_rounding_r5                         RTT rounding at every arrival phase (R5)
test_registration_sequence_r3                LLID enabled at assignment, ltim and REGISTER before
                                             ``reg_msg``, ``reg_msg`` after ``ltim_ack`` (R3), REPORT
                                             totals
test_stale_report_after_dereg                REPORT one to four cycles after a deregistration dropped
                                             and counted, REPORT ahead of it passed
test_back_to_back_events                     deregistration and both retirement messages in
                                             consecutive cycles
test_retirement_r4_and_ring_exhaustion       ring exhaustion, retirement waits for both messages and
                                             the quarantine, LLID reuse with a new generation (R4),
                                             deregistering REGISTER (review case 3)
test_timeout_and_drift                       MPCP timeout, missing REGISTER_ACK, drift with and
                                             without deregistration
test_rtt_out_of_range                        REGISTER_REQ, REGISTER_ACK and REPORT with an RTT
                                             below 0 or above 12,500 TQ dropped and counted, the
                                             limits themselves accepted
test_dereg_burst                             DEREG writes for 26 links 20 clocks apart and
                                             ``usmon_dereg`` for 14 more with the line held,
                                             refused writes retried, each link deregistered and
                                             retired exactly once, ``usmon_dereg_ready`` low
                                             while its FIFO is full
test_register_ack_registered_link            REGISTER_ACK echoing another port and a NACK from a
                                             registered link refresh ``last`` only, both
                                             deregister a pending link
test_lookup_and_tables                       lookup latency, table and register errors, bad opcode
test_reset_mid_traffic                       core reset during traffic, access in the first cycle
                                             after initialisation, every interrupt pulse with the
                                             counter event it comes with
test_onu_registration_and_ack                discovery, REGISTER_REQ in the window, REGISTER,
                                             grants from a GATE, REGISTER_ACK and REPORT bytes,
                                             every queue listed whatever ``busy`` says, zero
                                             values included
test_onu_timestamps                          ``ts_evt`` of every MPCPDU, ``time_set`` across the wrap
test_onu_deregistration_case3                deregistering REGISTER for the own port only, unicast
                                             MPCPDUs alone restart the timeout, ``onu_dereg`` (review
                                             case 3)
test_onu_short_window_and_nack               short discovery window skipped, NACK
test_rtt_both_rates                          RTT on both paths less the D of the path, D of 0, 7,
                                             12, 651, 653 (reset) and 1,004 clocks, phase borrows,
                                             0 and 20 km, both ends of the range, ``ltim.rate`` and
                                             ``reg_msg.rate``
test_register_req_rate_check                 every row of the REGISTER_REQ outcome table, the rate in
                                             the link entry, no LLID, entry or REGISTER for a rate
                                             drop, its global-row count and ``IRQ_REG_DROP``
test_rate_check_order                        one count per REGISTER_REQ by the first failing check,
                                             rate drop before RTT range before an empty ring
test_discovery_gate_rates                    discovery GATE bytes of both rates at reset and
                                             programmed values, DISC_INFO bits 5 and 4 written set
                                             and clear, normal GATE unchanged
test_register_sync_time_per_rate             REGISTER and deregistering REGISTER with the sync time of
                                             the link's rate, ``ltim.rate``, ``reg_msg.rate``
test_stale_report_after_dereg_1g             REPORT from a 1 Gb/s link one to five cycles after its
                                             deregistration dropped and counted as stale, one
                                             cycle ahead of it passed
test_drift_1g                                drift of a 1 Gb/s link with and without deregistration
test_onu_discovery_rates                     ONU answers only 10 Gb/s discovery GATEs, no grant,
                                             count or timeout restart from the others, REGISTER_REQ
                                             with 0x0022
test_onu_disc_info_read_only                 DISC_INFO read only at 0x0022, SYNC_TIME_1G unknown
test_onu_unknown_read_no_data                SYNC_TIME_1G and another unknown word read with an
                                             error and zero data
===========================================  =========================================================
