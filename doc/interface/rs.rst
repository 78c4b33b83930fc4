Reconciliation sublayer (gep_rs)
================================

gep_rs sits between gep_mac and the XGMII pins. On transmit it writes the
logical link into the preamble of every frame. On receive it finds the SLD,
checks the CRC-8, filters on the LLID, restores the standard preamble and hands
the frame to gep_mac at a fixed latency. Both directions work on one 32-bit
XGMII word per clock with the Start character in lane 0. Bytes are numbered
from 1 in this page, byte 1 being the Start character.

Transmit
--------

gep_mac sends every frame with the standard preamble ``FB 55 55 55 55 55 55
D5``. The transmit sideband ``mac_tx_meta`` (``gep_tx_meta_t``) is valid in
the cycle of the Start word and gives the frame's LLID and preamble bytes 4
and 5 (``pre45``, byte 4 in bits 7:0). In the OLT build the words and the
sideband come through gep_crypt, which puts an encrypted frame's key code and
IV time bits in ``pre45`` and leaves 0x5555 for every other frame. gep_rs
replaces six bytes and passes every other byte unchanged.

====  =====================================================================
byte  transmitted value
====  =====================================================================
3     SLD, 0xD5
4     ``pre45`` bits 7:0, lane 3 of the Start word
5     ``pre45`` bits 15:8, lane 0 of the next word
6     mode in bit 7, LLID bits 14:8 in bits 6:0
7     LLID bits 7:0
8     CRC-8 over bytes 3 to 7, as sent
====  =====================================================================

The OLT sends mode 1 when the LLID is 0x7FFF and mode 0 for every other LLID.
The ONU always sends mode 0. The transmit path has a latency of one clock from
``mac_tx`` to ``xgmii_tx``, and it never depends on the receive side, so the
OLT transmits whether or not its receiver is locked. While ``core_ready`` is
low, ``xgmii_tx`` carries idle.

The mode rule above is the one the reference documents state. The EFM
Clause 65 Test Suite, test "Mode and logical_link_id transmission", lists
unicast data frames from the OLT with mode 1, which contradicts that rule and
the ONU's own accept rule (an ONU discards mode 1 frames that carry its own
LLID). gep_rs follows the stated rule, so a unicast data frame leaves with
mode 0.

CRC-8
-----

The CRC-8 uses G(x) = x^8 + x^2 + x + 1 with the register cleared before every
frame. Bytes are taken in transmission order and each byte least significant
bit first, as they appear on the line, and the register is not inverted at the
end. In software this is the bitwise loop below, and it matches the CRC-8 that
the EPON dissector of Wireshark checks.

.. code-block:: python

   def crc8(data):
       crc = 0
       for byte in data:
           crc ^= byte
           for _ in range(8):
               crc = (crc >> 1) ^ 0xE0 if crc & 1 else crc >> 1
       return crc

For example, a frame to LLID 5 carries ``D5 55 55 00 05`` in bytes 3 to 7 and
0x91 in byte 8, and a broadcast frame from the OLT carries ``D5 55 55 FF FF``
and 0x23.

Receive
-------

A frame begins with a Start character in lane 0. gep_rs looks for the SLD in
byte 3. When byte 3 is not 0xD5 and byte 2 is, one preamble byte was lost in
the PCS, and gep_rs delays the whole frame by one byte so that the restored
frame has its usual layout. When neither byte holds the SLD, or any byte of the
preamble after the Start is a control character, the frame is discarded. The
CRC-8 is then checked over the five bytes from the SLD, and a mismatch
discards the frame.

A frame that passes both checks goes through the LLID filter.

===== ===================================================== ==========
build frame                                                 outcome
===== ===================================================== ==========
OLT   LLID 0x7FFF, either mode                              accepted
OLT   LLID below the build's LLID count, enabled in the     accepted
      link table, either mode
OLT   any other LLID                                        rejected
ONU   mode 0, LLID equal to its own while registered        accepted
ONU   mode 1, LLID 0x7FFF                                   accepted
ONU   mode 1, any LLID but its own while registered         accepted
ONU   any other frame                                       rejected
===== ===================================================== ==========

While the ONU is not registered it has no LLID of its own, so it accepts every
mode 1 frame and no mode 0 frame. The OLT reads the link table's enabled flag
through ``lookup_req``, which is valid for one cycle with the LLID, and takes
the answer from ``lookup_rsp`` exactly ``LOOKUP_LATENCY`` (4) cycles later.
gep_rs issues a lookup only for a frame that passed the SLD and CRC-8 checks
and whose LLID is neither 0x7FFF nor out of range, so two requests are always
at least two cycles apart.

Accepted and rejected frames both go to gep_mac with the standard preamble
restored. A rejected frame carries ``mac_rx_meta.rejected`` so that gep_mac
reports it to the burst monitor and then drops it. Discarded frames do not
reach gep_mac at all, and ``mac_rx`` carries idle in their place. Idle, errors
and noise between frames are replaced by idle and raise no fault.

========= ============================================================
byte      restored value
========= ============================================================
1         Start, 0xFB
2         passed unaltered (0x55 when the frame was realigned)
3         0x55 (the SLD)
4, 5      passed unaltered, or 0x55 for an encrypted frame while
          ``decrypt_en`` is set (see below)
6, 7      0x55 (mode and LLID)
8         0xD5 (the CRC-8)
9 on      passed unaltered up to and including the first word that holds
          a control character, after which ``mac_rx`` carries idle
========= ============================================================

The bytes before and after the SLD are never altered, so the EFM Clause 65
Test Suite's SLD case h (0xD5 in byte 4) reaches gep_mac as
``FB 55 55 D5 00 55 55 D5``, and gep_mac takes byte 4 as the SFD as that case
expects.

The input ``decrypt_en`` comes from gep_crypt in the ONU build and is tied
low in the OLT build. While it is set, a frame whose byte 5 has bit 7 set
(key code 10 or 11) is passed up with 0x55 in bytes 4 and 5, so a key byte
of 0xD5 never reaches the SFD search of gep_mac. Every other frame, and every
frame while ``decrypt_en`` is low, keeps bytes 4 and 5 as received, which is
the behaviour of the reference documents. ``decrypt_en`` is sampled with the
Start word at the decision stage.

Every word leaves on ``mac_rx`` exactly ``RX_LATENCY`` = ``LOOKUP_LATENCY`` + 5
= 9 clocks after it was on ``xgmii_rx``, in both builds. A realigned frame is
delayed by one more byte, so its DA reached the pins one clock earlier than
that of a normal frame, and ``mac_rx_meta.realigned`` tells gep_mac so.

Receive sideband
----------------

``mac_rx_meta`` is valid in the cycle of the Start word on ``mac_rx`` and holds
its value until the next Start word.

=============== ===========================================================
field           meaning
=============== ===========================================================
``llid``        LLID from bytes 6 and 7
``mode``        mode bit from byte 6
``burst_first`` the frame followed an idle or noise run longer than BURST_GAP
``rejected``    the frame failed the LLID filter
``realigned``   the SLD was in byte 2 and the frame was delayed by one byte
``pre45``       preamble bytes 4 and 5 as received, byte 4 in bits 7:0
=============== ===========================================================

The burst gap is counted in XGMII words at the receive pins. The run is the
number of words strictly between the word that ended the last frame handed to
gep_mac (the first word after the Start that holds a control character) and
the Start word of the next such frame. A discarded frame adds its words to the
run. ``burst_first`` is set when the run is greater than BURST_GAP. After reset
the run counts as infinite, so the first frame is marked. Set BURST_GAP above
the largest stretched inter-packet gap and below the shortest guard between
bursts.

Counters
--------

Each discarded or rejected frame gives one counter event, in the same clock as
its Start word leaves on ``mac_rx``. Events for discards use the global row
(LLID 0x7FFF). In the OLT build, an LLID reject uses the frame's LLID.

===================== ====================================================
counter               event
===================== ====================================================
CNT_RS_SLD_DISCARD    no SLD in byte 3 or byte 2, or a control character in
                      the preamble
CNT_RS_CRC8_DISCARD   CRC-8 mismatch
CNT_RS_LLID_DISCARD   LLID filter reject (the frame still goes to gep_mac)
===================== ====================================================

Registers
---------

Offsets are byte addresses in unit window 1. gep_rs has no tables. A table
access, or an access to any other offset, ends with an error. Writes to a
read-only register are ignored. Every register access is answered in the
cycle after the request.

======  =============  ====  =====  ====================================================
offset  name           type  reset  fields
======  =============  ====  =====  ====================================================
0x000   RS_BURST_GAP   RW    128    bits 15:0, burst gap in XGMII words
0x004   RS_RX_LATENCY  RO    9      bits 7:0, receive latency in clocks
======  =============  ====  =====  ====================================================

gep_rs has no table to initialize and raises ``init_done`` in the first clock
after reset.

The unit tests of gep_rs run together with those of gep_mac and are listed in
the MAC framing page.

Dual-rate upstream
------------------

In the OLT build gep_rs also receives 1 Gb/s bursts on a GMII port. A packer
in the ``gmii_rx_clk`` domain turns the bytes into 32-bit words in the XGMII
receive format, and the words cross into ``clk`` through an asynchronous FIFO.
A receive select then takes the words of one path, 10 Gb/s or 1 Gb/s, into the
shared datapath. From there the SLD search, the CRC-8, the LLID filter, the
restored preamble and everything in gep_mac are one piece of logic for both
rates, and the interoperability suite's OLT receive cases run on both paths.
The 10 Gb/s path keeps its timing, and every XGMII word still leaves on
``mac_rx`` exactly ``RX_LATENCY`` clocks after it was on ``xgmii_rx``.

Ports
~~~~~

===================  ======  ========  ===================================================
port                 dir     domain    description
===================  ======  ========  ===================================================
``gmii_rx_clk``      in      GMII      GMII receive clock, 125 MHz
``gmii_rx_rst_n``    in      GMII      GMII reset, active low, asynchronous assertion
``gmii_rxd``         in      GMII      receive data, sampled on the rising edge
``gmii_rx_dv``       in      GMII      RX_DV
``gmii_rx_er``       in      GMII      RX_ER
``rx_sel``           in      clk       receive select from gep_usched (valid, rate),
                                       one pulse per window
``mac_rx_valid``     out     clk       the word on ``mac_rx`` is valid
===================  ======  ========  ===================================================

``mac_rx_meta`` gains ``rate``, the path of the frame (0 for 10 Gb/s, 1 for
1 Gb/s), valid with the Start word as the other fields. In the ONU build the
GMII inputs are tied off, ``rx_sel`` is idle and ``mac_rx_valid`` is always
set.

Packer
~~~~~~

The packer takes one byte on every rising edge of ``gmii_rx_clk`` and fills
the four lanes of a word in order. A frame's first byte is the one at which
RX_DV rises, and it always starts a new word, so a frame starts word-aligned.
The idle word being filled at that moment is dropped.

=========================================== ======================================
GMII byte                                   lane
=========================================== ======================================
RX_DV rises, RX_ER low                      Start (0xFB, control) in lane 0
RX_DV rises, RX_ER high                     Error (0xFE, control) in lane 0
RX_DV high inside a frame, RX_ER low        the byte, as data
RX_DV high inside a frame, RX_ER high       Error (0xFE, control)
first byte with RX_DV low after a frame     Terminate (0xFD, control)
RX_DV low, RX_ER low or high                Idle (0x07, control)
RX_DV high in a frame whose start the       Idle (0x07, control)
packer did not see
=========================================== ======================================

A Terminate that follows a byte in lane 3 is lane 0 of the next word. A word
is written into the FIFO on the fourth edge after the edge that took its
lane-0 byte, so the packer writes exactly one word every four cycles of
``gmii_rx_clk`` (32 ns, ten clocks of ``clk``), idle words included, and the
grid of words moves only where a frame starts.

A frame whose first byte carries RX_ER has no Start, so gep_rs treats it as
noise between frames. It is neither passed up nor counted. RX_ER inside a
frame puts an Error character in the shared datapath. In the preamble it
discards the frame (CNT_RS_SLD_DISCARD). After the preamble gep_mac ends the
frame with ``err`` and counts it by the first matching row of its receive
checks (MAC framing page), so a frame that the Error leaves shorter than 64
bytes counts CNT_MAC_RX_RUNT and a longer one CNT_MAC_RX_FCS_ERR.

RX_ER with RX_DV low is false carrier. Each run of such bytes counts one
CNT_RS_FALSE_CARRIER event, whatever RXD holds and whether or not the 1 Gb/s
path is selected. The event is given when the word that holds the run's first
byte reaches the core side, and when two runs start in one word the two
events follow in consecutive clocks. A run that begins in the idle word
dropped at a frame start is counted as well.

Clock crossing
~~~~~~~~~~~~~~

The FIFO holds four words. It sits behind its own wrapper in ``rtl/common``,
and its gray-coded pointers, three bits each, pass through the synchronizer
wrapper of two flops. The core side sees a word as valid, through its
registered empty flag, in the second clock after the first synchronizer flop
has seen the new write pointer, and reads it straight from the storage. It
never stalls, so the FIFO holds at most one word. The write
side sees the read pointer two ``gmii_rx_clk`` cycles late and still never
finds the FIFO full while the clocks are locked. A write to a full FIFO is
dropped, and an assertion reports it.

A 1 Gb/s word reaches the select stage two clocks after the first ``clk``
edge that follows its write, and an XGMII word reaches it one clock after the
pins. The pin-equivalent clock of a 1 Gb/s word, the clock at which an XGMII
word would have been at the pins to stand beside it, is therefore 11 clocks
after the GMII edge that took its lane-0 byte, plus the 0 to 1 clock from the
write to the next ``clk`` edge. The top-level page gives the receive delay D
that follows from this and the RTT budget.

Receive select
~~~~~~~~~~~~~~

After reset the 10 Gb/s path is selected. gep_usched sends one ``rx_sel``
pulse for every window, at the window's start plus the D of its rate. The
first word taken from the named path is the first one whose pin-equivalent
clock is at or after the clock of the pulse. A pulse that names the selected path changes nothing.
The words of the path that is not selected are discarded before the shared
datapath, and the FIFO is read at its own pace whichever path is selected.

When the pulse names the other path and a frame from the path being left is in
progress at the select stage (its Start has been taken and no control
character after it), gep_rs ends it. The first word taken from the new path is
replaced by ``FE 07 07 07`` (Error and idle), and CNT_RS_RX_CUT is counted in
the global row. The timeline starts every window with laser-on and sync time,
so that word carries no frame byte. A frame cut before its second word is also
discarded by the preamble check and counts CNT_RS_SLD_DISCARD.

The burst gap of a path is counted in the words taken from it, against
RS_BURST_GAP for the 10 Gb/s path and RS_BURST_GAP_1G for the 1 Gb/s path.
A pulse that changes the path sets the run to infinite, so the first frame on
the new path is marked ``burst_first``. The idle words that the 1 Gb/s path
carries while its GMII side is in reset count into its run, so the first
frame after a reset longer than RS_BURST_GAP_1G words is marked
``burst_first``, as after any silence. The reset value of RS_BURST_GAP_1G is
32 words. The largest gap between two 1 Gb/s frames of one burst is 31 words
(12 bytes and 16 bytes of FEC parity for each of the 7 codewords of a 1,518-byte
frame), and the shortest guard between two bursts is 34 words (69 TQ of
laser-off, laser-on and 1 Gb/s sync time at their reset values, 2 bytes a TQ).

Word-valid qualifier
~~~~~~~~~~~~~~~~~~~~

``mac_rx_valid`` qualifies every word on ``mac_rx``, which carries idle in a
clock where it is low. The 10 Gb/s path sets it
in every clock. At the select stage the 1 Gb/s path sets it once for each
word, at most once in ten clocks. While the GMII side reads as in reset, the
1 Gb/s path carries idle with the qualifier set in every clock instead, as the
10 Gb/s path does. gep_rs holds the Start word of a frame until
the frame's second word has arrived, because the SLD, CRC-8 and LLID decision
needs both, and then sends it in the clock before the second word. Every other
word leaves exactly ``RX_LATENCY`` clocks after its pin-equivalent clock, so
the Start word of a 1 Gb/s frame leaves 18 clocks after its own
pin-equivalent clock, and on ``mac_rx`` the Start word and the second word of
a 1 Gb/s frame come in consecutive clocks while every later word keeps the
spacing of the select stage. At 10 Gb/s the two rules give the same timing as
before. Because both paths leave at the same latency after the select stage,
a change of path never reorders words on ``mac_rx``.

gep_mac and every unit that takes frames from it (gep_mpcp, gep_usq and the
host receive queue) must accept words and beats with any number of clocks
between them. gep_mac processes a word only in a clock in which
``mac_rx_valid`` is set, and its arrival of a frame is that of the word that
holds the DA, as the top-level page gives it. The LLID lookup of a 1 Gb/s
frame keeps its fixed latency of ``LOOKUP_LATENCY`` after the request.

Resets
~~~~~~

A reset of the GMII domain alone resets both sides of the FIFO at once, so
the FIFO is empty. When the reset reaches the core side with the 1 Gb/s path
selected and a frame of it in progress (including a held Start word), gep_rs
puts ``FE 07 07 07`` on the shared datapath in that clock and counts
CNT_RS_RX_CUT. The idle words that follow in every clock let gep_mac end the
frame with ``err`` and count it at once (MAC framing page). The 10 Gb/s path
and the transmit side go on. After the release, the write side of the FIFO
leaves reset two ``gmii_rx_clk`` edges after the packer and the core side two
clocks after the GMII side, both before the first word can be written.

A core reset resets both sides at once and holds the GMII side in reset until
``core_ready`` has been high for two edges of ``gmii_rx_clk``. The select
returns to the 10 Gb/s path and the run to infinite. What the FIFO held is lost
and not counted.

When a pulse on ``rx_sel`` and the arrival of a GMII reset at the core side
fall in the same clock, the frame in progress is ended once and counted once.
The Error word then takes the place of the missing 1 Gb/s word in that clock,
and the new path starts with its next word unaltered. A pulse that changes the
path inside a 10 Gb/s frame while the GMII side is held in reset ends that
frame in the next clock, because the Error word replaces the first idle word
of the held path.

The GMII side reads as in reset in RS_RX_PATH from the clock in which its reset
reaches the core side to the clock in which the core side leaves reset, and
also while ``core_ready`` is low. A pulse on ``rx_sel`` is taken while
``core_ready`` is low.

Counters and registers
~~~~~~~~~~~~~~~~~~~~~~

Both counters use the global row (LLID 0x7FFF). gep_rs has one counter port,
so events that fall in one clock are given in turn. A discard event keeps its
clock. A false-carrier event is given in the second clock after its word
reaches the select stage and a cut event in the second clock after its Error
word is placed there, each delayed by one clock for every earlier event still
waiting, false-carrier events ahead of a cut.

====================== ==========================================================
counter                event
====================== ==========================================================
CNT_RS_RX_CUT          a frame in progress at the select stage was ended with an
                       Error by a change of path or by a reset of the GMII side
CNT_RS_FALSE_CARRIER   a run of RX_ER with RX_DV low began
====================== ==========================================================

RS_BURST_GAP_1G (offset 0x008) and RS_RX_PATH (offset 0x00C) are given on
the host page with the other per-rate registers. In the ONU build both offsets
end with an error.

The OLT receive path is tested in ``dv/tests/framing/test_framing_gmii.py`` on
the ``tb_mac_rs`` wrapper, whose GMII port is driven at two clock phases (GMII
edges 0.2 ns and 1.4 ns after a ``clk`` edge). Expected times come from the
testbench's own edge times and the rules above, never from the design.

============================= ==========================================================
test                          checks
============================= ==========================================================
test_gmii_frames              data, MPCP, host and realigned 1 Gb/s frames delivered
                              whole, arrival and burst event of the DA word, Start word
                              18 clocks after its pin-equivalent clock with the second
                              word next, later words at ``RX_LATENCY``, RS_RX_PATH
test_gmii_frames_late_phase   the same with the GMII edges 1.4 ns after ``clk``
test_gmii_unselected          a frame on the path that is not selected is discarded, on
                              both paths
test_switch_to_1g_idle        10 Gb/s to 1 Gb/s between frames, both whole, no cut,
                              ``burst_first`` on the new path
test_switch_to_1g_cut         the same inside a 10 Gb/s frame: ``FE 07 07 07``, frame
                              ended with an error, one CNT_RS_RX_CUT
test_switch_to_10g_idle       1 Gb/s to 10 Gb/s between frames
test_switch_to_10g_cut        1 Gb/s to 10 Gb/s inside a frame
test_burst_gap_1g             RS_BURST_GAP_1G reset value and threshold, in words
test_false_carrier            one event per run on either path, two runs of one word in
                              consecutive clocks, nothing passed up
test_gmii_reset_mid_frame     GMII reset inside a 1 Gb/s frame: one cut, RS_RX_PATH,
                              10 Gb/s frame received meanwhile, frame starting at the
                              first edge after the release received whole
test_gmii_reset_frame_unseen  frame already in progress at the release ignored
test_core_reset_holds_gmii    core reset: 10 Gb/s path selected again, GMII side held
                              until ``core_ready``, lost words not counted
test_select_meets_gmii_reset  pulse and GMII reset in one clock: one cut
test_cut_held_start           reset while the Start word is held: SLD discard and cut
test_gmii_reset_keeps_1g      GMII reset inside a 1 Gb/s frame with the 1 Gb/s path kept:
                              Error word, idle in every clock, eof with ``err`` three
                              clocks later, one CNT_MAC_RX_FCS_ERR and one cut, the next
                              frame whole
============================= ==========================================================

The ONU build's ``test_gmii_select`` in the MAC framing tests checks that the
ONU ignores the GMII port and ``rx_sel``.
