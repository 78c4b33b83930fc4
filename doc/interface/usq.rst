Upstream buffer and ONU egress (gep_usq)
========================================

gep_usq hands received data frames to the host on the AXI4-Stream egress.
In the OLT build it is the 64 KiB upstream buffer, which stores every frame
whole and forwards only complete good frames. In the ONU build the same
module (instance ``u_egress``) is a cut-through egress with a small skid
buffer and carries no buffer RAM. Both builds answer on the configuration
bus as unit 9 (``GEP_U_USQ``).

Ports
-----

==================  ===  ============================================================
port                dir  description
==================  ===  ============================================================
clk, rst_n          in   core clock and core reset
core_ready          in   every unit has initialised
init_done           out  high from the second cycle after reset (no tables to walk)
cfg_req, cfg_rsp    in   configuration bus request and this unit's response
                    out
cnt_evt             out  counter events
rx_beat, rx_valid   in   data frames from gep_mac, FCS removed, no backpressure
m_axis_tdata        out  frame data, byte 0 of the frame in bits 7:0
m_axis_tkeep        out  byte enables, contiguous from lane 0 on the last beat
m_axis_tlast        out  last beat of a frame
m_axis_tuser        out  bit 15 error, bits 14:0 LLID of the frame
m_axis_tvalid       out  a beat is offered
m_axis_tready       in   the host takes the beat
==================  ===  ============================================================

TUSER carries the LLID on every beat of a frame and the error bit on the
last beat only. The egress holds a beat stable until the host takes it.

OLT build: store and forward
----------------------------

The buffer is one single-port RAM of 8,192 words of 64 bits plus a 4-bit
tag. Received beats are registered at the port, so every step below
happens one cycle after its beat arrives. Even cycles are write slots and odd cycles are read slots, so ingress
and egress each sustain 32 bits per cycle. Each frame occupies one header
word (LLID and byte count) followed by its data words. The tag marks the
last data word of a frame and gives the number of valid bytes in it.

A frame is admitted at its first beat when at least USQ_ADMIT words are
free. The header is written after the last beat, and only then is the frame
visible to the egress, so the egress never starts a frame that is still
arriving. A frame that ends with ``err`` set on its last beat is discarded
by moving the write pointer back to its header. A frame that is not
admitted is dropped whole. A frame that runs out of space after admission
(longer than USQ_ADMIT allows) is also discarded by the rewind and counted
as a drop.

Frames leave in arrival order. Each frame costs one extra read slot for its
header, which the inter-frame gap on the receive side covers, so the egress
keeps up with line rate when the host holds ``m_axis_tready`` high.

A frame whose ``sof`` beat arrives while another frame is still open closes
the open frame as errored (rewind, no count) and starts the new frame.

ONU build: cut-through egress
-----------------------------

Beats go through a skid buffer of 8 beats to the egress. On an idle egress
the first beat of a frame is offered in the cycle after it arrives. A frame is
admitted at its first beat when at least USQ_ADMIT entries are free.
Otherwise it is dropped whole and counted. When the host holds off
``m_axis_tready`` so long that an admitted frame fills the skid buffer, the
beat that takes the last free entry is turned into the frame's last beat
with the error bit set, the rest of the frame is discarded, and the frame
is counted as dropped. A frame whose last beat arrives with ``err`` set
leaves with the error bit in TUSER on its last beat. A ``sof`` inside an
open frame closes it with a null beat (TKEEP zero, TLAST, error set) and
the new frame is dropped.

Reset and start-up
------------------

After a core reset ``m_axis_tvalid`` stays low until ``core_ready`` is set.
The first transfer after that is a null beat: TKEEP zero, TLAST set, TUSER
error set and LLID 0x7FFF. A sink that saw a frame cut by the reset closes
it as errored and discards the null beat. Beats that arrive before
``core_ready``, and the rest of any frame already in progress when it rises,
are discarded without a count.

Counters
--------

======================  ==========  =========================================================
counter                 row         event
======================  ==========  =========================================================
CNT_USQ_DELIVERED       frame LLID  a frame left the egress with TLAST (amount: bytes)
CNT_USQ_DROP            frame LLID  OLT: a good frame was dropped for lack of space (bytes)
CNT_ONU_EGRESS_DROP     frame LLID  ONU: a good frame was dropped or truncated (amount: bytes)
======================  ==========  =========================================================

Errored frames (``err`` on the last beat) are not counted here because
gep_mac counts them. CNT_USQ_DELIVERED does not count null beats or, in the
ONU build, frames that leave with the error bit.

Registers
---------

Offsets are byte addresses in unit window 9. An access to any other offset,
or a table access, ends with an error. Every register access is answered in
the cycle after the request.

======  ==========  ====  =====  ==========================================================
offset  name        type  reset  fields
======  ==========  ====  =====  ==========================================================
0x000   USQ_ADMIT   RW    252    OLT: bits 12:0, free words needed to admit a frame.
                          4      ONU: bits 3:0, free skid entries needed to admit a frame
0x004   USQ_LEVEL   RO    0      OLT: bits 13:0, words in use. ONU: bits 3:0, skid
                                 entries in use
0x008   USQ_FRAMES  RO    0      OLT: bits 12:0, complete frames waiting. ONU: zero
0x00C   USQ_STATUS  RO    1      bit 0 null beat pending, bit 1 frame being received,
                                 bit 2 frame being dropped
======  ==========  ====  =====  ==========================================================

In the OLT build USQ_LEVEL counts the words not yet read out by the egress,
and USQ_FRAMES the complete frames whose egress has not started.

The reset of USQ_ADMIT in the OLT build is one maximum frame (2,000 bytes,
250 words) plus its header and one spare word.

Verification
------------

The unit tests are in ``dv/tests/onu_units`` and run on the simulator and on
Verilator from random initial state, with assertions on. Expected values come
from the tests' own models of admission and delivery.

====================================  =======  ==================================================
test                                  build    what it checks
====================================  =======  ==================================================
store_and_forward_backpressure        OLT      60 frames with gaps and 40 % random backpressure
                                               arrive whole, in order, with LLID and byte counts
errored_frames_rewound                OLT      errored frames vanish, the buffer ends empty
drop_when_full                        OLT      with tready held, the model's admission decides
                                               which frames are kept and which are counted
null_beat_after_reset                 OLT      no valid before core_ready, null beat first, a
                                               reset in mid-frame, the cut frame's tail discarded
register_access_after_reset           OLT      register answer in the first cycle after reset,
                                               errors for unknown registers and tables
overflow_after_admission              OLT      a frame admitted with too little space is
                                               rewound and counted, its space reused
cut_through_order                     ONU      order, error bit, counters, one-cycle latency
skid_full_truncates_and_drops         ONU      truncation in the last skid entry, whole drop of
                                               the next frame, both counted
random_backpressure_accounting        ONU      every good frame is delivered intact, or marked
                                               and counted, or counted as dropped
registers                             ONU      reset values, read back, errors
====================================  =======  ==================================================
