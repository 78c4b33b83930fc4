Interface specification
=======================

groton-epon is a 10G-EPON MAC subsystem built in two variants from one RTL
tree. The OLT build (``gep_olt``) serves up to 512 logical links on one
10 Gb/s downstream and one 10 Gb/s burst-mode upstream. The ONU build
(``gep_onu``) serves one logical link. Both run every port except APB from
one 312.5 MHz clock, the 32-bit XGMII clock for 10 Gb/s.

This page gives what you see at the ports of both builds. The pages of each
unit, included at the end, give its registers, tables and counters.

Parameters
----------

========== ======== ======= =====================================================
Parameter  Build    Default Meaning
========== ======== ======= =====================================================
``LLIDS``  OLT      512     Logical links served, 64 to 512 (a power of two).
``LLIDS``  ONU      64      Rows of the counter table. The ONU has one LLID.
========== ======== ======= =====================================================

Ports
-----

=================== ===== ======== ===== ==================================================
Port                Dir   Width    Build Function
=================== ===== ======== ===== ==================================================
``clk``             in    1        both  Core clock, 312.5 MHz.
``rst_n``           in    1        both  Core reset, active low, asynchronous assertion.
``pclk``            in    1        both  APB clock.
``presetn``         in    1        both  APB reset, active low.
``xgmii_txd``       out   32       both  XGMII transmit data, lane 0 in bits 7:0.
``xgmii_txc``       out   4        both  XGMII transmit control, one bit per lane.
``xgmii_rxd``       in    32       both  XGMII receive data, synchronous to ``clk``.
``xgmii_rxc``       in    4        both  XGMII receive control.
``s_axis_tdata``    in    32       both  Host ingress data, first byte in bits 7:0.
``s_axis_tkeep``    in    4        both  Valid bytes, contiguous from lane 0.
``s_axis_tlast``    in    1        both  Last beat of a frame.
``s_axis_tuser``    in    15 / 3   both  OLT: destination LLID. ONU: priority 0 to 7.
``s_axis_tvalid``   in    1        both  Ingress beat valid.
``s_axis_tready``   out   1        both  Ingress beat accepted.
``m_axis_tdata``    out   32       both  Host egress data.
``m_axis_tkeep``    out   4        both  Valid bytes.
``m_axis_tlast``    out   1        both  Last beat of a frame.
``m_axis_tuser``    out   16       both  Bit 15 error, bits 14:0 LLID of the frame.
``m_axis_tvalid``   out   1        both  Egress beat valid.
``m_axis_tready``   in    1        both  Egress beat accepted.
``xoff_valid``      out   1        OLT   Flow-control event valid for one cycle.
``xoff_llid``       out   15       OLT   LLID of the event.
``xoff_state``      out   1        OLT   1 XOFF (stop sending to this LLID), 0 XON.
``burst_start``     out   1        OLT   Burst-start strobe to the burst-mode receiver.
``laser_en``        out   1        ONU   Laser enable.
``paddr``           in    16       both  APB address.
``psel``            in    1        both  APB select.
``penable``         in    1        both  APB enable.
``pwrite``          in    1        both  APB write.
``pwdata``          in    32       both  APB write data.
``pstrb``           in    4        both  APB write strobes.
``pprot``           in    3        both  APB protection, ignored.
``prdata``          out   32       both  APB read data.
``pready``          out   1        both  APB ready.
``pslverr``         out   1        both  APB error.
``mdc``             out   1        both  MDIO clock.
``mdio_i``          in    1        both  MDIO data in.
``mdio_o``          out   1        both  MDIO data out.
``mdio_oe``         out   1        both  MDIO output enable.
``irq``             out   1        both  Interrupt, active-high level.
=================== ===== ======== ===== ==================================================

Clocks and resets
-----------------

``clk`` clocks both XGMII directions, both AXI4-Stream ports, the MDIO master
and every unit. The burst-mode PCS of the OLT hands received data over
synchronous to ``clk``, and the ONU is loop-timed. ``pclk`` clocks only the APB
side of the register bridge, which crosses into the core through a
request/acknowledge handshake.

Both resets assert asynchronously and release synchronously. A core reset
alone clears all core state, and each unit then writes every one of its SRAM
tables to its reset value. No port accepts a transfer until that is done:
``s_axis_tready`` and ``m_axis_tvalid`` stay low and the XGMII transmitter
sends idle. While the core is in reset or initializing, the APB bridge answers
every access at once with ``pslverr``. Once the core is ready:

* the ingress discards beats up to and including the first ``s_axis_tlast``
  and counts one drop, because the host may have been in mid-frame when the
  core reset;
* the first egress transfer is a null beat (``m_axis_tkeep`` zero,
  ``m_axis_tlast`` set, error bit set in ``m_axis_tuser``), so a sink that saw
  a frame cut by the reset closes it as errored;
* the downstream queue of every LLID opens at its next registration with an
  XON event, so a host that still holds an XOFF from before the reset resumes.

A reset of the APB domain alone aborts the access in flight at the bridge,
which ignores the stale acknowledge. Traffic continues meanwhile.

Time
----

The local time is a 32-bit count of time quanta (TQ, 16 ns, exactly five
clocks) with a phase from 0 to 4. Every comparison of times is modular. A
timestamp carried in an MPCPDU is the local time at which the first byte of
its destination address leaves the XGMII transmit pins. Every MPCPDU leaves
with its destination address at phase 0. The arrival time of a received frame
is the local time and phase at which the first byte of its destination address
was at the XGMII receive pins. Both hold with gep_crypt on the transmit path of
the OLT and on the receive path of the ONU, because its latency is fixed and
counted in. Software cannot load the OLT's time while any queue is encrypted.
The load is then answered with ``pslverr`` (MPCP page).

XGMII framing
-------------

Start (0xFB) is always in lane 0. The transmitted preamble is shown below,
byte 1 first. The CRC-8 uses G(x) = x^8 + x^2 + x + 1, starts from 0x00 for
every frame and covers bytes 3 to 7.

======= ============================== ====================================
Byte    Transmitted                    Restored on receive
======= ============================== ====================================
1       Start (0xFB, control)          Start
2       0x55                           0x55
3       SLD (0xD5)                     0x55
4, 5    0x55, or key code and IV time  as received, or 0x55
6       mode and LLID bits 14:8        0x55
7       LLID bits 7:0                  0x55
8       CRC-8                          SFD (0xD5)
======= ============================== ====================================

The OLT sends mode 0 with a unicast LLID and mode 1 with LLID 0x7FFF
(broadcast data, discovery GATE and REGISTER). The ONU sends mode 0. Note that
the row for unicast data in the Clause 65 test suite (Mode and logical_link_id
transmission, observable result d) lists mode 1, which contradicts the rule
stated in the same test and the suite's own ONU accept rule. The stated rule is
implemented.

Bytes 4 and 5 of an encrypted frame carry its key code and IV time, and an
ONU with decryption enabled restores 0x55 in them (gep_crypt page). While no
queue is encrypted and decryption is off, both are 0x55 on transmit and pass
up unaltered on receive.

On receive, the SLD is taken from byte 3, or from byte 2 when one preamble byte
was lost, in which case the data are realigned by one byte. A frame with
neither is discarded. A frame whose CRC-8 fails is discarded. The OLT then
ignores the mode bit, accepts LLID 0x7FFF and accepts any other LLID that is
registered. The ONU accepts mode 0 with its own LLID and mode 1 with 0x7FFF or
any LLID but its own. Every discard is counted by cause. Idle, errors and
noise between upstream bursts are normal at the OLT and raise no fault.

AXI4-Stream ports
-----------------

Frames on both streams run from the destination address to the end of the
payload. The FCS is added on transmit and removed on receive, and short
frames are padded on transmit. ``tkeep`` is all ones except on the last beat.
The host must keep ``s_axis_tvalid`` asserted through a frame once it starts,
because a downstream frame may be sent cut-through. A gap inside a frame that
the transmitter catches up with ends the frame on the XGMII with an error
character, and the underrun is counted.

On the OLT, the egress carries only complete frames with a good FCS (store and
forward). On the ONU, the egress is cut-through, and an errored or truncated
frame is marked by the error bit on its last beat.

Register map
------------

The APB address selects a unit with bits 15:12 and a 32-bit register with
bits 11:2. Unit 0 is the host interface, which also gives indirect access to
every per-LLID table. An access to a unit that the build does not contain
answers ``pslverr``.

===== ========= =========================================
Unit  Base      Block
===== ========= =========================================
0     0x0000    Host interface (``gep_host``)
1     0x1000    Reconciliation sublayer (``gep_rs``)
2     0x2000    MAC (``gep_mac``)
3     0x3000    Downstream buffer (``gep_dsq``), OLT
4     0x4000    Downstream scheduler (``gep_dss``), OLT
5     0x5000    MPCP engine (``gep_mpcp``)
6     0x6000    Allocator (``gep_dba``), OLT
7     0x7000    Upstream timeline (``gep_usched``), OLT
8     0x8000    Burst monitor (``gep_usmon``), OLT
9     0x9000    Upstream buffer or ONU egress (``gep_usq``)
10    0xA000    Grant execution (``gep_ogate``), ONU
11    0xB000    Priority queues (``gep_orpt``), ONU
12    0xC000    Encryption (``gep_crypt``)
===== ========= =========================================

``irq`` is high while any of the 17 bits of IRQ_STATUS is set together with
its bit in IRQ_ENABLE (host page). Bits 0 to 15 come from the other units and
the host, and bit 16 (CRYPT) from gep_crypt in both builds.

Dual-rate upstream
------------------

The OLT build can also serve 10/1G-EPON asymmetric ONUs, which receive the
same 10 Gb/s downstream and send their bursts at 1 Gb/s on the upstream
wavelength of the 10 Gb/s ONUs. The dual-rate burst-mode receiver hands each
burst to one of two PCSs. The 10 Gb/s PCS delivers it on ``xgmii_rx`` as
before, and the 1 Gb/s PCS (1000BASE-PX) delivers it on the GMII receive
port. gep_rs packs the GMII bytes into XGMII words, so everything behind it
is one datapath for both rates. Both PCSs are testbench models.

Every window on the upstream timeline has one rate, and every registered LLID
has the rate of the discovery window in which it registered. All times stay
in TQ at both rates. A TQ carries 20 bytes at 10 Gb/s and 2 bytes at 1 Gb/s,
so REPORT values, grants and RTT keep their meaning, and only the overheads
of a burst are programmed per rate.

The ONU build stays a 10 Gb/s ONU. It answers only discovery GATEs that open a
10 Gb/s window (MPCP page).

Ports
~~~~~

=================== ===== ===== ===== ==================================================
Port                Dir   Width Build Function
=================== ===== ===== ===== ==================================================
``gmii_rx_clk``     in    1     OLT   GMII receive clock, 125 MHz.
``gmii_rx_rst_n``   in    1     OLT   GMII receive reset, active low, asynchronous
                                      assertion.
``gmii_rxd``        in    8     OLT   GMII receive data, sampled on the rising edge
                                      of ``gmii_rx_clk``.
``gmii_rx_dv``      in    1     OLT   GMII receive data valid (RX_DV).
``gmii_rx_er``      in    1     OLT   GMII receive error (RX_ER).
``burst_rate``      out   1     OLT   Rate of the window announced by ``burst_start``,
                                      0 for 10 Gb/s and 1 for 1 Gb/s.
=================== ===== ===== ===== ==================================================

The GMII port follows the 1000 Mb/s GMII of IEEE Std 802.3 (Clause 35).
``burst_rate`` changes only in a cycle in which ``burst_start`` pulses and
holds the rate of that strobe's window until the next strobe. It is 0 after
a core reset.

Clocks and resets
~~~~~~~~~~~~~~~~~

``gmii_rx_clk`` clocks only the GMII input registers, the packer and the
write side of an asynchronous FIFO of four words in gep_rs. It must be locked
in frequency to ``clk``, because both derive from the OLT's one reference, but
its phase is free. Every path between the two clocks passes through the
synchronizer wrapper, and the constraints bound each direction to one core
period.

A reset of either domain resets both sides of the FIFO, and each side takes
the two resets through a reset synchronizer of its own clock for that
purpose.

* A reset of the GMII domain alone empties the FIFO. If the 1 Gb/s path is
  selected and a frame from it is in progress, gep_rs ends that frame with an
  Error character and counts it (CNT_RS_RX_CUT). The 10 Gb/s path, the
  downstream, the registers and every table go on.
* A core reset also holds the GMII side in reset until the core is ready, so
  a 1 Gb/s frame held in the FIFO or arriving during the reset is lost
  without a count.
* The GMII side leaves reset on the second rising edge of ``gmii_rx_clk``
  after ``gmii_rx_rst_n`` is high and the core is ready. A frame whose RX_DV
  rises at the next edge or later is received whole. A frame whose RX_DV was
  already high is ignored up to its end, because its start was not seen.

Receive delay and fiber time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each rate has a receive delay D, in clocks, from the optical receiver's input
to the ``xgmii_rx`` pins or to the point of gep_rs that stands for them on the
1 Gb/s path. D is programmed in gep_usched (RX_DELAY_10G and RX_DELAY_1G,
host page). gep_mpcp subtracts the D of a frame's path from its arrival before
it computes RTT, so RTT, every window time and the no-overlap rule are in
fiber time at the optical receiver for both rates. That is where two bursts
must not overlap, because a burst leaves the fiber D earlier than it reaches
gep_rs.

The reset value of the 10 Gb/s D is 0, the latency of the testbench's
10 Gb/s PCS model, so every 10 Gb/s time and figure of release 1.1 holds
unchanged. The reset value
of the 1 Gb/s D is 653 clocks. It is the nominal latency of the 1 Gb/s path
plus 2 clocks, worked out as follows.

============================================================ ===============
Term                                                         Clocks
============================================================ ===============
1 Gb/s PCS model, fixed latency P (2,048 ns, one 255-byte    640
FEC codeword and one byte)
gep_rs, from the GMII edge that takes a word's lane-0 byte   10
to the write of that word (four ``gmii_rx_clk`` cycles)
gep_rs, from the first ``clk`` edge after the write to the   1
point that stands for the pins
Nominal latency                                              651
Middle of the variable terms below, rounded to a clock       2
1 Gb/s D, reset value                                        653
============================================================ ===============

If your PCS has another latency, program D = P / 3.2 ns + 13.

The 1 Gb/s RTT carries terms that the 10 Gb/s path does not have. They are
one-sided, which is why D lies 2 clocks above the nominal latency.

========================================================= ==================
Term                                                      Error
========================================================= ==================
The PCS hands a byte to the first ``gmii_rx_clk`` edge at 0 to 2.5 clocks
or after its arrival plus P, which depends on the fiber
length modulo 8 ns
The first ``clk`` edge after the write of a word comes up 0 to 1 clock
to 1 clock after the write, because the two clocks are
locked in frequency but not in phase
D above the nominal latency                               -2 clocks
Arrival less D against the fiber time                     -2 to +1.5 clocks
Rounding of a whole number of clocks to the nearest TQ    at most 0.4 TQ
RTT error                                                 at most 0.8 TQ
========================================================= ==================

The budget assumes that a 1 Gb/s ONU, as a 10 Gb/s one, sends every MPCPDU
with its DA at a TQ boundary of its local time, and that the PCS adds no
variation of its own beyond the byte quantization above. Note that the EFM
Clause 65 Test Suite (test "Delay variation") allows 16 bit times of
variation through a PHY, which is 16 ns or 1 TQ at 1 Gb/s. A PHY that uses
that whole allowance takes the RTT error past 1 TQ.

For example, count clocks from the TQ boundary of an MPCPDU's timestamp, let
a rising edge of ``gmii_rx_clk`` fall at clock 0.25 (0.8 ns) so that its edges
are at 0.25 + 2.5k, and let the fiber RTT be 4,999.25 clocks (999.85 TQ). The
DA is then on the GMII at the edge at 5,640.25, its word is written at
5,650.25, the first ``clk`` edge after that is 5,651, the arrival is 5,652, and
5,652 - 653 = 4,999 clocks round to 1,000 TQ.

Arrival of a 1 Gb/s frame
~~~~~~~~~~~~~~~~~~~~~~~~~

The arrival of a received frame is the local time and phase of the point
that stands for the pins, taken for the word that holds the first byte of the
DA. On the 1 Gb/s path the lanes of one word were taken 8 ns (2.5 clocks)
apart, and the reference of a word is its lane 0. A frame with its SLD in
byte 3 has its DA in lane 0, so its arrival is exact. A realigned frame (SLD
in byte 2) has its DA in lane 3 of the second word, and its arrival is taken
8 clocks after that word's, which leaves an error of 0.5 clock inside the
budget above. At 10 Gb/s the arrival is as before.

Discovery
~~~~~~~~~

gep_dba opens one discovery window for each rate enabled in DISC_RATES every
discovery period, the 10 Gb/s window first and the 1 Gb/s window right
behind it. Each discovery GATE carries the sync time of its own rate and the
discovery information of its own window. A REGISTER_REQ is checked against
the rate of the path it arrived on, which is the rate of its window, and a
REGISTER_REQ that fails the check is dropped and counted
(CNT_MPCP_RATE_DROP). The ONU retries in a later window. The REGISTER carries
the sync time of the link's rate.

The project's reference documents do not define the discovery information
field. The block uses the layout below in the discovery GATE and in
REGISTER_REQ, which is the 10G-EPON one of IEEE Std 802.3 (Clause 77). Bits
that the table does not name are sent as programmed and ignored on receive.

=== ======================================= =====================================
Bit Discovery GATE (OLT)                    REGISTER_REQ (ONU)
=== ======================================= =====================================
0   OLT can receive at 1 Gb/s               ONU can send at 1 Gb/s
1   OLT can receive at 10 Gb/s              ONU can send at 10 Gb/s
4   this window is a 1 Gb/s window          registration attempt at 1 Gb/s
5   this window is a 10 Gb/s window         registration attempt at 10 Gb/s
=== ======================================= =====================================

The OLT sets exactly one of bits 4 and 5 in each discovery GATE. With the
reset values its 10 Gb/s discovery GATE carries 0x0023 and its 1 Gb/s one
0x0013. The ONU build sends 0x0022.

Registers and counters
~~~~~~~~~~~~~~~~~~~~~~

The per-rate registers sit in free offsets of units 1, 5, 6 and 7 of the map
above, and the host page lists them with their fields and reset values. At
the reset values the 10 Gb/s behaviour is that of release 1.1, except that
the discovery information now carries capability bits, which the OLT sends
and checks. The three new counters (CNT_RS_RX_CUT, CNT_RS_FALSE_CARRIER and
CNT_MPCP_RATE_DROP) are kept in the global row only, under counter ids 32 to
34. No interrupt bit is added.

Test models
~~~~~~~~~~~

The testbench's receiver model routes each burst to the PCS of the rate on
``burst_rate`` at its strobe, from the window's start on, so a burst at the
wrong rate reaches neither path. The 1 Gb/s PCS model drives a byte whose first
bit reached the receiver at time t for the first ``gmii_rx_clk`` edge at or
after t + P and decodes FEC with RS(255,239), so every frame on the line is
longer than on the GMII by 16 bytes for each started 239 bytes of the frame
and its 8-byte preamble. Where two
1 Gb/s bursts overlap it drives RX_ER with RX_DV, as the 10 Gb/s model drives
error characters. The testbench
keeps ``gmii_rx_clk`` edges away from ``clk`` edges, because coincident edges
would leave the crossing to the simulator's order of events. It runs at two
phases, with a rising edge 0.2 ns or 1.4 ns after a ``clk`` edge, so that the
crossing term of the budget comes near both of its ends.

Targets with both rates
~~~~~~~~~~~~~~~~~~~~~~~

These targets are added to those of the README, which gives the measured
figures and the tests that measure them.

================================ =====================================================
Target                           Figure
================================ =====================================================
Upstream efficiency, both rates  At least 93 % of granted time carries frames and their
                                 gaps, with the 32 saturated LLIDs split into 24 at
                                 10 Gb/s and 8 at 1 Gb/s, random 64 to 1,518-byte
                                 frames and a 250 us cycle. Granted time excludes the
                                 laser, sync and rate-change guards.
RTT of 1 Gb/s links              Within 1 TQ of the fiber model from 0 to 20 km. At 0,
                                 10 and 20 km the test takes ten fiber RTTs one clock
                                 apart at each of the two GMII clock phases, which
                                 moves the fiber length in steps under 8 ns.
GMII receive clock               125 MHz at the ASAP7 slow corner.
Area growth, 64 to 512 LLIDs     Under 5 %, unchanged. The rate is one bit in tables
                                 that are already in SRAM.
================================ =====================================================

Common wrappers
---------------

Asynchronous FIFO
~~~~~~~~~~~~~~~~~

``gep_async_fifo`` carries words from one clock domain into another. It is
written for the 1 Gb/s receive path of the dual-rate upstream, where it takes
32-bit XGMII-format words from ``gmii_rx_clk`` (125 MHz) into ``clk`` inside
gep_rs of the OLT build. Its read and write pointers cross
in gray code through the synchronizer wrapper, and each side takes its reset
from a reset synchronizer of its own clock.

========== ================== =====================================================
Parameter  Default            Meaning
========== ================== =====================================================
``data_t`` ``gep_xgmii_t``    Type of one word (36 bits by default).
``DEPTH``  4                  Words stored, a power of two of at least 4.
========== ================== =====================================================

============ ===== ============ ============================================================
Port         Dir   Clock        Function
============ ===== ============ ============================================================
``wr_clk``   in                 Write clock.
``wr_rst_n`` in    (any)        Write-side reset, active low, asynchronous.
``wr_en``    in    ``wr_clk``   Offer ``wr_data`` in this clock.
``wr_data``  in    ``wr_clk``   Word to write.
``wr_full``  out   ``wr_clk``   No word can be taken in this clock.
``wr_drop``  out   ``wr_clk``   ``wr_en`` with ``wr_full``. The word is not stored.
``rd_clk``   in                 Read clock.
``rd_rst_n`` in    (any)        Read-side reset, active low, asynchronous.
``rd_valid`` out   ``rd_clk``   A word is at ``rd_data``.
``rd_data``  out   ``rd_clk``   Oldest word not yet taken.
``rd_pop``   in    ``rd_clk``   Take the word at ``rd_data`` in this clock.
============ ===== ============ ============================================================

A word offered with ``wr_en`` while ``wr_full`` is low is stored at that
``wr_clk`` edge. The FIFO holds exactly ``DEPTH`` words. Words leave in the
order they were stored, each once. ``rd_data`` holds its word while
``rd_valid`` is high and ``rd_pop`` is low, and you must raise ``rd_pop`` only
while ``rd_valid`` is high. A word stored into an empty FIFO raises
``rd_valid`` after the third ``rd_clk`` rising edge that follows the storing
``wr_clk`` edge. Where the first of those edges falls inside the capture
window of the synchronizer, it is the fourth. The simulator does not model
that window and measures three.

At the rates of the 1 Gb/s path the FIFO never fills. The writer offers at most
one word every 4 ``wr_clk`` cycles and the reader takes at most one every 10
``clk`` cycles, and ``wr_full`` stays low with ``DEPTH`` at 4.

A word offered while ``wr_full`` is high is refused. It is
not stored, nothing already stored changes, and ``wr_drop`` is high in that
clock so that the writer can count the loss. No assertion fails, because the
refusal is defined behavior.

A reset of either side resets both sides, because a pointer that
returns to zero on one side alone would let the other side read or overwrite
stale words. Both sides enter reset as soon as either reset is asserted.
``rd_valid`` falls, ``wr_full`` rises and every stored word is discarded.
While a side is held in reset it takes no word and presents none, so every
word offered then is refused with ``wr_drop``. Each side leaves reset on the
second edge of its own clock at which both resets are high, so neither reset
input needs a synchronous release. Both sides come back empty, and the first
two words offered after the release of either reset are refused.

Unit pages
----------

.. toctree::
   :maxdepth: 1
   :glob:

   interface/*
