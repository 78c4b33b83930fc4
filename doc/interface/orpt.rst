ONU priority queues and REPORT values (gep_orpt)
================================================

gep_orpt takes the host's upstream frames from the AXI4-Stream ingress into
eight priority queues, keeps the values that the REPORT carries, and packs
frames into every grant. It is present in the ONU build only and answers on
the configuration bus as unit 11 (``GEP_U_ORPT``).

Ports
-----

=======================  ===  ============================================================
port                     dir  description
=======================  ===  ============================================================
clk, rst_n               in   core clock and core reset
core_ready               in   every unit has initialised
init_done                out  high from the second cycle after reset
cfg_req, cfg_rsp         in   configuration bus request and this unit's response
                         out
cnt_evt                  out  counter events
now                      in   local time
s_axis_*                 in   host frames, TUSER[2:0] is the priority queue
s_axis_tready            out  the unit takes the beat
grant_exec               in   grant released by gep_ogate
onu_llid                 in   the ONU's LLID, put on data and host frames
onu_report               out  REPORT values for gep_mpcp, and busy bits
mpcp_beat, mpcp_valid    in   MPCPDUs from gep_mpcp
mpcp_ready               out
host_beat, host_valid    in   transmit frames from gep_host
host_ready               out
mac_beat, mac_valid      out  frames to gep_mac
mac_ready                in
=======================  ===  ============================================================

Queues
------

Queue 0 has the highest priority and queue 7 the lowest. TUSER is sampled
on the first beat of a frame. The data RAM holds 8,192 words of 64 bits
with a 4-bit tag. It is split into eight circular regions of 1,024 words
(8 KiB), one per queue. Each queue also has a ring of 128 frame entries,
each holding the frame's byte count and its length in TQ.

A frame is written behind the queue's last frame as it arrives. If the
region fills before its last beat, if the frame grows past 2,000 bytes, or
if the queue already holds 128 frames at its last beat, the frame is
dropped whole and counted (CNT_ORPT_DROP, global row, amount in bytes). Otherwise the frame is committed after its
last beat. ``s_axis_tready`` is low for 5 to 9 cycles after every last
beat while the frame is committed. A frame is visible to the REPORT and to
the transmitter only once committed.

The length of a frame of B bytes (DA to end of payload, as received) is

  T = ceil((max(B, 60) + ORPT_OVERHEAD) x ORPT_STRETCH / 2^16)  TQ

where ORPT_OVERHEAD covers FCS, preamble and the minimum gap (24 bytes) and
ORPT_STRETCH is the FEC stretch divided by 20 bytes per TQ, as an unsigned
fraction of 2^16. The reset value 3,748 is 2^16 x (255 / 223) / 20,
rounded up. The unit uses one multiply per frame and no divider.

REPORT values
-------------

``onu_report.qlen[s][q]`` is the length in TQ of the longest run of whole
frames from the head of queue q whose byte counts add up to no more than
ORPT_THRESHOLD(s). With the reset value 65,535, set 3 reports the whole
queue. Each threshold has its own boundary in each queue, 32 in all. One
boundary engine moves one boundary by one frame per cycle as frames enter
and leave, so the values settle a few cycles after each change and no walk
is needed when a REPORT is built. A write to a threshold restarts that
set's boundaries from the queue heads.

gep_mpcp puts all 32 values into every REPORT, zeros included (MPCP engine,
ONU operation), so the REPORT bitmap does not depend on this unit.
The engine sees every commit and every departure one cycle after it
happens, and ``onu_report.qlen`` follows the boundary sums one cycle later
again. ``onu_report.busy[q]`` is high from the second cycle after a commit
or departure in queue q, or after a threshold write, until every boundary
of queue q has settled, so you can read stable values whenever it is low.
It is a status bit only, readable in ORPT_STATUS, and neither
delays nor masks the REPORT.

Packing
-------

A grant starts with the ``grant_exec`` pulse, and its frames must end by
the end time E = local time at the pulse + ``grant_exec.length``. A frame
of length T (TQ) is started only when

  E - S >= T + ORPT_TAIL

where S is the time at which the frame can really start. S is the later of
now, the local time one clock before the decision, and P + T', where P is
the local time one clock before the sof handshake of the grant's previous
frame on ``mac_beat`` and T' is that frame's length, or its charge for an
MPCPDU or host frame. The unit decides as soon as the previous frame's last
beat is taken, but gep_mac still has to send that frame's end and its
stretched gap, and T' covers both. With the reset values and the FEC gap of
RS(255,223) in gep_mac, gep_mac can take the next frame at most two clocks
after P + T'. ORPT_TAIL covers those clocks and the clocks from the
decision to the sof handshake, so every frame ends by E. All times are
counted in clocks, and E keeps the phase of the pulse, so at the first
decision after the pulse E - S equals ``grant_exec.length`` exactly. At
every frame boundary the unit takes the first of these that is waiting and
fits:

1. an MPCPDU from ``mpcp_beat``, charged as ORPT_MPCP_BYTES;
2. a host transmit frame from ``host_beat``, charged as ORPT_HOST_BYTES;
3. the head frame of the highest-priority queue whose head frame fits.

For ORPT_MPCP_WAIT cycles after ``grant_exec`` (16 after reset) only an
MPCPDU can start, so gep_mpcp can present its REPORT first. A discovery
grant carries MPCPDUs only. Nothing is offered on ``mac_beat`` outside a
grant. A queue whose head frame does not fit is passed over for a lower
queue whose head frame does, and frames of one queue always leave in order.
Host and MPCP frames longer than their charged length may overrun the
grant, so software must keep host frames within ORPT_HOST_BYTES.

An MPCPDU or host frame that does not fit stays waiting for a later grant. A
grant no longer than its guard times arrives with a ``grant_exec.length`` of
0 and carries nothing. gep_mpcp refreshes the values of a REPORT that waits
(MPCP engine, ONU operation), so the next grant with room carries that
grant's own REPORT.

On ``mac_beat`` the unit puts ``onu_llid`` on data and host frames and
passes the header of an MPCPDU from gep_mpcp unchanged. A data frame is
offered only once two words are fetched, and the RAM read rate then equals
the beat rate, so a data frame never underruns.

Reset
-----

``s_axis_tready`` stays low until ``core_ready``. The host may have been in
mid-frame when the core reset, so the ingress then takes and discards every
beat up to and including the first TLAST, whatever its TUSER, and counts one
CNT_DSQ_RESET_DISCARD in the global row with amount 0. The OLT's downstream
ingress counts the same event under the same id. Nothing of the discarded
beats reaches a queue or the REPORT values, and the beat after that TLAST
starts the first frame. The queues are empty after reset.

Registers
---------

Offsets are byte addresses in unit window 11. An access to any other
offset, or a table access, ends with an error. Every register access is
answered in the cycle after the request.

======  ================  ====  =====  =====================================================
offset  name              type  reset  fields
======  ================  ====  =====  =====================================================
0x000   ORPT_STRETCH      RW    3748   bits 15:0 TQ per wire byte, fraction of 2^16
0x004   ORPT_OVERHEAD     RW    24     bits 7:0 bytes added to every frame
0x008   ORPT_TAIL         RW    2      bits 7:0 TQ kept free at the end of a grant
0x00C   ORPT_MPCP_BYTES   RW    89     bits 11:0 bytes charged for an MPCPDU
0x010   ORPT_HOST_BYTES   RW    1514   bits 11:0 bytes charged for a host frame
0x014   ORPT_MPCP_WAIT    RW    16     bits 4:0 cycles reserved for the MPCPDU
0x020   ORPT_THRESHOLD0   RW    2000   bits 15:0 queue-set 0 threshold, bytes
0x024   ORPT_THRESHOLD1   RW    4000   bits 15:0 queue-set 1 threshold, bytes
0x028   ORPT_THRESHOLD2   RW    6000   bits 15:0 queue-set 2 threshold, bytes
0x02C   ORPT_THRESHOLD3   RW    65535  bits 15:0 queue-set 3 threshold, bytes
0x040   ORPT_QUEUE0       RO    0      bits 7:0 frames, bits 26:16 words in use,
        to 0x05C                       one register per queue
0x060   ORPT_STATUS       RO    0      bits 7:0 busy, bit 8 grant open
======  ================  ====  =====  =====================================================

Verification
------------

The unit tests are in ``dv/tests/onu_units`` (``test_orpt``) and run on the
simulator and on Verilator. A Python model of the queues, the admission rule
and the REPORT definition above gives every expected value. A stand-in for
gep_mac holds ``mac_ready`` low for 2 to 6 cycles after every frame, or in
``fec_gap_fit`` for the gap that the MAC page gives with IPG_NUM 32 and
IPG_DEN 223.

=====================  ==============================================================
test                   what it checks
=====================  ==============================================================
report_values_random   all 32 values after random frame mixes, threshold changes and
                       grants, queue status registers
admission_drops        region full, ring full and oversize frames dropped and counted
packing_and_priority   MPCPDU first, then host, then data; every data frame ends
                       inside the grant; no higher queue had a fitting head; a
                       fitting head is always sent; discovery grants carry the MPCPDU
                       alone; nothing is offered between grants
grant_over_boundary    grants across a multiple of 2^16 TQ of local time, most ending
                       8 to 60 TQ past it, every data frame still ends inside the
                       grant
reset_mid_traffic      reset while frames enter and leave, register answer in the
                       first cycle after it, the cut frame's tail dropped and counted
                       once, empty queues, traffic resumes
reset_discard          after reset, beats up to the first TLAST dropped with one
                       CNT_DSQ_RESET_DISCARD and no CNT_ORPT_DROP, a one-beat frame
                       right behind them queued and sent
ingress_commit_gap     ``s_axis_tready`` low for 5 to 9 cycles after each last beat
grant_over_wrap        grants across the 2^32 TQ wrap of local time checked
                       against the model, no head frame that still fitted left
                       behind, REPORT values after each grant
mpcp_wait_and_charges  data held for ORPT_MPCP_WAIT cycles after the pulse,
                       MPCPDUs and host frames held in grants shorter than their
                       charge with the tail and sent alone in longer ones, an
                       89-byte charge held one TQ short and sent at exactly its
                       length
registers              reset values, read back, busy bits settle, errors
charge_full_range      MPCPDU and host charges of 237 to 4,350 TQ and a 2,000-byte
                       frame with ORPT_OVERHEAD 255 held in short grants and one TQ
                       short of their length with the tail, sent at exactly that
fec_gap_fit            a 1,915-byte and a 220-byte frame in grants swept one TQ at a
                       time, the second frame sent exactly when the start condition
                       allows, every Terminate before E
=====================  ==============================================================
