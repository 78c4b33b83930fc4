MAC framing (gep_mac)
=====================

gep_mac turns the transmit frame stream into XGMII words for gep_rs and turns
the words that gep_rs passes up into receive frame streams. On transmit it adds
the preamble, pads short frames, inserts MPCPDU timestamps, appends the FCS and
stretches the inter-packet gap for the PCS's FEC parity. On receive it finds the
SFD, checks and strips the FCS, checks the frame size, classifies the frame and
stamps it with its arrival time. gep_mac has no tables and raises
``init_done`` in the first clock after reset.

Transmit
--------

A frame arrives on ``tx_beat`` from the DA to the end of the payload. gep_mac
sends ``FB 55 55 55 55 55 55 D5``, the frame, zero padding up to 60 bytes, the
FCS and a Terminate, then idle. Frames are never held inside gep_mac: the
Start word leaves as soon as the first beat is taken, and each later beat is
taken in the cycle it is needed.

================================================ =================
event, counted from the sof handshake in clock c clock
================================================ =================
Start word on ``rs_tx`` (with ``rs_tx_meta``)    c + 1
Start word on gep_rs's ``xgmii_tx``              c + 2 + P
DA's first byte on ``xgmii_tx``                  c + 4 + P
================================================ =================

P is the fixed latency of a unit placed between gep_mac and gep_rs, given to
gep_mac as the parameter TX_PATH_CLOCKS. In the OLT build gep_crypt sits
there and P is CRYPT_TX_LATENCY = 7. In the ONU build and in the unit
testbench P is 0. So gep_mac and gep_rs together add two clocks to the
downstream latency, up to the Start word at the pins, and gep_crypt adds
seven more in the OLT build.

``rs_tx_meta`` (``gep_tx_meta_t``) is valid with the Start word and holds
the frame's LLID, ``data`` copied from ``tx_beat.data`` of the sof beat, and
``pre45`` = 0x5555. gep_crypt replaces ``pre45`` of an encrypted frame, and
gep_rs sends it as preamble bytes 4 and 5. gep_mac keeps ``tx_ready`` high from the sof
handshake until it has taken the eof beat. Nothing of a frame is kept before its sof
handshake, so the source can lower ``tx_valid`` before it (gep_dss withdraws
a GATE that would leave past its deadline). A clock inside a frame without
``tx_valid`` is an underrun. gep_mac then sends ``FE FD 07 07`` (Error,
Terminate, idle) in place of the missing word, counts CNT_MAC_TX_UNDERRUN,
pulses IRQ_MAC_ERROR and takes and discards the remaining beats up to eof. A
frame whose eof beat has ``err`` set is ended the same way in place of that
beat, without a counter event or interrupt, so the receiver drops it.

``tx_ready`` is low while ``core_ready`` is low, from the eof handshake until
the gap after the frame has been sent, and while an MPCPDU waits for its phase.
It depends in the same clock on ``tx_beat.mpcpdu`` and on the phase of
``now``, and never on ``tx_valid``. Every other term comes from a flop.

Timestamps
----------

A frame with ``tx_beat.mpcpdu`` set is an MPCPDU. Its DA leaves the XGMII
transmit pins D = 4 + P + ``tx_delay_clocks`` clocks after its sof handshake
(``tx_delay_clocks`` is 0 in the OLT build, P as above). gep_mac takes the sof of an
MPCPDU only in a clock whose phase is

  HOLD_PHASE = (5 - D mod 5) mod 5

so the DA leaves at phase 0, after a hold of at most four clocks. It writes
the timestamp

  T = now.tq + floor(D / 5) + (1 if D mod 5 is not 0, else 0)

into bytes 16 to 19 (counting the DA as byte 0), most significant byte first,
where ``now.tq`` is sampled in the clock of the sof handshake. T is therefore
the local time at which the DA's first byte is at the pins. The FCS is computed
after the insertion. In the OLT build, with gep_crypt on the transmit path,
D is 4 + CRYPT_TX_LATENCY = 11, HOLD_PHASE is 4 and T is ``now.tq + 3``. In
the ONU build D is 4 + ``tx_delay_clocks``. D mod 5 and D / 5 come from a
multiply by a constant, exact for D below 16,384, and the value of
``tx_delay_clocks`` takes three clocks to reach them, so change it only while
no MPCPDU is sent. The time base must not be loaded between the handshake and
the DA's departure. Data frames are never held.

Inter-packet gap
----------------

At least three idle words follow the word that holds the Terminate, so every
gap is at least 12 bytes, counting the idle lanes of the Terminate word. The
gap then grows by E extra idle words, taken from a running accumulator A that
is cleared by reset:

#. At the end of frame n, A = A + B x IPG_NUM, where B is the frame's length
   in bytes from the DA through the FCS, padding included. For a frame cut by
   an underrun, B is four times the number of words sent between the preamble
   and the Error word.
#. While A is at least 4 x IPG_DEN, gep_mac sends one more idle word and
   subtracts 4 x IPG_DEN from A. E is the number of such words, so
   E = floor(A / (4 x IPG_DEN)) with A taken after step 1.

The remainder stays in A for the next frame, so over many frames the gap grows
by exactly B x IPG_NUM / IPG_DEN bytes per frame, rounded to whole words. When
IPG_NUM or IPG_DEN is 0, E is 0 and A is held at 0. The Start word of the next
frame follows the last idle word at the earliest, so the number of idle words
between the Terminate word and the next Start word is at least 3 + E.

Transmit counters
-----------------

=================== ======= ==============================================
counter             LLID    event
=================== ======= ==============================================
CNT_MAC_TX_DATA     frame's one per frame sent whole whose ``mpcpdu`` flag
                            is clear, amount = B
CNT_MAC_TX_UNDERRUN frame's one per frame cut by an underrun
=================== ======= ==============================================

Receive
-------

gep_mac takes the frame after the SFD, which is byte 8 of a frame from gep_rs,
or byte 4 when byte 4 is 0xD5 (the EFM Clause 65 Test Suite's SLD case h).
The frame ends at the first word that holds a control character. When that
character is a Terminate the last four bytes before it are the FCS.
gep_mac checks the FCS, removes it and delivers the frame on ``rx_beat`` with
one of three valid signals selected by the EtherType in bytes 12 and 13.

========== ===================
EtherType  valid
========== ===================
0x8808     ``rx_mpcp_valid``
0x8809     ``rx_host_valid``
other      ``rx_data_valid``
========== ===================

``llid``, ``arrival`` and ``phase`` of ``rx_beat`` are valid on sof. Arrival
and phase give the local time of the clock in which the DA's first byte was on
``xgmii_rx`` at gep_rs. That clock is two clocks after the Start word was at the
pins, or one clock after it for a realigned frame and for an SFD in byte 4.
gep_mac computes it from ``now``, the fixed latency of gep_rs and the fixed
latency R of a unit placed between gep_rs and gep_mac, given as the parameter
RX_PATH_CLOCKS. In the ONU build gep_crypt sits there and R is
CRYPT_RX_DELAY = 13, so the arrival of a frame that reaches ``rs_rx`` in
clock a is 13 clocks earlier than without gep_crypt, and the time adoption
and the RTT stay exact. In the OLT build and in the unit testbench R is 0.
The time base must not be loaded while a frame is between the pins and
gep_mac. At 10 Gb/s a word
leaves on ``rx_beat`` five clocks after it was on ``rs_rx``, and consecutive
beats of a frame leave in consecutive clocks.

gep_mac takes a word from ``rs_rx`` only in a clock in which ``rs_rx_valid``
is set, and every step of its receive side (framing, FCS, size checks,
classifier, counters and burst events) moves on with the valid words alone.
gep_rs sets ``rs_rx_valid`` in every clock on the 10 Gb/s path and in the ONU
build, so the timing above holds there unchanged. In general a word leaves on
``rx_beat`` two clocks after the third valid word behind it was on ``rs_rx``,
so on the 1 Gb/s path beats and counter events follow the spacing of the
words on ``rs_rx``. A frame that gep_rs cuts on a reset of the GMII side is
followed by idle words in every clock, so its eof beat leaves three clocks
after the Error word was on ``rs_rx``.
gep_mpcp, gep_usq and the host receive queue take each beat on its own valid
and accept any number of clocks between beats.

The arrival of a 1 Gb/s frame is that of the word that holds the DA's first
byte, whose pin-equivalent clock is ``RX_LATENCY`` + R clocks before it was on
``rs_rx``. For a realigned frame the DA is in lane 3 of the second word, so
the arrival is taken 8 clocks after that word's pin-equivalent clock. An SFD
in byte 4 puts the DA in lane 0 of the second word, and its arrival is that
word's. ``rx_beat.rate`` carries ``rs_rx_meta.rate`` of the frame and is
valid on sof.

A frame's length L is counted from the DA through the FCS. The eof beat has
``err`` set, and the frame counted, as follows (the first matching row
applies).

============================================ ====================
condition                                    counter
============================================ ====================
L greater than MAC_MAX_FRAME                 CNT_MAC_RX_OVERSIZE
L below 64                                   CNT_MAC_RX_RUNT
FCS mismatch, or the frame ended in a        CNT_MAC_RX_FCS_ERR
control character other than Terminate,
or a new Start cut it short
none (good frame) to the data destination    CNT_MAC_RX_DATA,
                                             amount = L
============================================ ====================

An oversize frame is ended on ``rx_beat`` with ``err`` within its first
MAC_MAX_FRAME bytes, and the rest of it is discarded. A frame of four bytes or
fewer produces no beat and is only counted. All counters use the LLID from
``rs_rx_meta`` and are given when the frame's last word has passed the checks,
at most two clocks after its eof beat. Receive and transmit events then share
a queue of four events in front of ``cnt_evt``, which passes one event a clock
and adds two clocks when it is empty.

Frames with ``rs_rx_meta.rejected`` set produce no beat and no counter event.

Burst events
------------

Every frame that gep_rs passes up, rejected or not, produces one
``burst_evt`` with the frame's LLID, arrival, phase and ``burst_first`` from
gep_rs, and ``accepted`` set unless the frame was rejected by the LLID filter.
The event is valid for one clock, before the frame's sof beat.

Registers
---------

Offsets are byte addresses in unit window 2. gep_mac has no tables. A table
access, or an access to any other offset, ends with an error. Writes to a
read-only register are ignored. Every register access is answered in the
cycle after the request.

======  ==============  ====  =====  ====================================================
offset  name            type  reset  fields
======  ==============  ====  =====  ====================================================
0x000   MAC_MAX_FRAME   RW    2000   bits 15:0, largest good frame, bytes from DA to FCS
0x004   MAC_IPG_NUM     RW    0      bits 15:0, gap stretch numerator
0x008   MAC_IPG_DEN     RW    1      bits 15:0, gap stretch denominator
0x00C   MAC_TX_TIMING   RO    note   bits 15:0, timestamp offset in TQ (T - now.tq),
                                     bits 18:16, HOLD_PHASE
======  ==============  ====  =====  ====================================================

MAC_TX_TIMING follows D (see Timestamps). It reads 0x0004_0003 in the OLT
build and 0x0001_0001 in the ONU build with no delay line.

MAC_MAX_FRAME applies from the next word received, so change it only while
no frame arrives. Change MAC_IPG_NUM and MAC_IPG_DEN only between frames.
Writing 0 to either clears the accumulator. A write of 0 to either during a
stretched gap ends the gap. For the FEC of 10G-EPON,
RS(255,223), program IPG_NUM = 32 and IPG_DEN = 223. In an OLT that
encrypts, keep IPG_NUM at most 16 times IPG_DEN, because a stretched gap
lies between a frame's announcement to gep_crypt and its departure, which
gep_crypt must keep within its departure bound (gep_crypt page). gep_mac
does not check this limit.

Unit tests
----------

The unit tests drive gep_mac and gep_rs joined directly, with P and R at 0 and
the transmit sideband passed straight through, in a flat wrapper
(``dv/tb/tb_mac_rs.sv``), in both builds. The figures with gep_crypt in place
are checked by the top-level tests. Expected values come
from Python: ``zlib.crc32`` for the FCS, a bitwise CRC-8, the accumulator rule
above, and the testbench's own time counter. Run them with::

  python3 dv/run_cocotb.py --sim verilator --top tb_mac_rs --module test_framing \
      --build build/framing/olt -f rtl/common.f --src rtl/rs/gep_crc8.sv \
      --src rtl/rs/gep_rs_gmii.sv --src rtl/rs/gep_rs_rx_select.sv \
      --src rtl/rs/gep_rs.sv --src rtl/mac/gep_crc32.sv --src rtl/mac/gep_mac_tx.sv \
      --src rtl/mac/gep_mac_rx.sv --src rtl/mac/gep_mac.sv --src dv/tb/tb_mac_rs.sv \
      --testdir dv/tests/framing -G VARIANT=0 --seed 1

Use ``-G VARIANT=1`` for the ONU build. Every test passes in both builds with
seeds 1 to 3 under Verilator, from random initial flop values and with the
assertions on.

============================= ==========================================================
test                          checks
============================= ==========================================================
test_registers                resets, read-back, error answers, MAC_TX_TIMING
test_tx_frames                preamble, mode, LLID, CRC-8, padding, FCS, three idle
                              words, Start two clocks after the sof handshake, counters
test_ipg_stretch              idle words after 39 frames against the accumulator rule
test_timestamp_olt_delay      stamp equals time at the pins, DA at phase 0, across the
                              2^32 wrap
test_timestamp_delay_line     the same with a 37-clock delay line
test_tx_underrun              Error and Terminate in place of the missing beat, counter,
                              interrupt, next frame intact
test_tx_errored_frame         eof with ``err`` ends in Error and is not counted
test_tx_crc8_tshark           tshark's EPON dissector accepts every CRC-8 and FCS
test_rx_sld_patterns          the eight SLD patterns, restored preamble, delivered frame
test_rx_crc8_and_latency      CRC-8 discard, nine-clock latency of every word
test_rx_llid_filter           the OLT's seven and the ONU's five LLID cases, plus one
test_rx_checks_and_classifier classifier, FCS, runt, oversize, arrival and burst events
test_rx_realigned_arrival     lost preamble byte, arrival one clock earlier
test_rx_noise_between_bursts  noise, Error and idle between bursts: nothing passed up,
                              nothing counted
test_burst_first              BURST_GAP threshold on both sides of the limit
test_loopback                 transmit looped to receive
test_reset_mid_traffic        core reset inside frames both ways, clean frames after
test_rx_preamble_code         decryption enabled: bytes 4 and 5 of codes 10 and 11
                              restored to 0x55, clear and code 00 passed up, sideband
                              as received
test_rx_preamble_code_off     decryption disabled: bytes 4 and 5 passed up unaltered
test_gmii_select              after a 1 Gb/s select the OLT takes the GMII frame and
                              the ONU the XGMII frame, ``mac_rx_valid`` always set in
                              the ONU
============================= ==========================================================

The OLT's 1 Gb/s receive path through gep_rs and gep_mac has its own module,
``test_framing_gmii``, on the same wrapper. The reconciliation sublayer page
lists its tests. Run it as above with ``--module test_framing_gmii`` and
``-G VARIANT=0``.

The whole list also passes in both builds under the simulator at seed 7. A
mutation run was not done.
