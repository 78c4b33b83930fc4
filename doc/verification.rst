Verification of framing, downstream and resets
==============================================

The top-level tests drive ``gep_olt`` and ``gep_onu`` at their ports only. A
Python reference model, written from the interface specification and the EFM
Clause 65 Test Suite, gives every expected value. The model is the package
``gep_model`` in ``dv/model``:

============  ==============================================================
module        contents
============  ==============================================================
``rs``        CRC-8, the transmit mode rule, the eight preamble bytes, and the
              receive rules (SLD search, realignment, CRC-8 check, LLID
              filter of both builds, restored preamble)
``frames``    scapy builders for data frames and MPCPDUs, padding, FCS by
              ``zlib.crc32``, and a classifier for captured frames
``ipg``       the gap-stretch accumulator of the MAC page
============  ==============================================================

The other modules of ``dv/model`` model MPCP, the allocator, the timeline, the
burst monitor, the counters and the encryption. A unit has one model, and a
top-level test that needs a unit's rules uses the model of its unit tests. The
upstream verification page describes how the top-level tests use the
allocator's model.

The shared testbench in ``dv/env`` serves both builds. It runs ``clk`` at
3.2 ns and ``pclk`` at 10 ns, drives XGMII receive with the cocotbext-eth
``XgmiiSource`` and samples XGMII transmit every clock with its own monitor,
so that start cycles and idle words are exact. The AXI4-Stream ports use the
cocotbext-axi source and sink, and a passive monitor records every egress
beat with its TUSER. Registers are reached through the cocotbext-apb master,
and a second, cycle-exact APB access reports PSLVERR and wait states for the
reset tests. Register addresses are read from the offset and word columns of
the unit pages of the interface specification, and counter ids from
``gep_cnt_e``, so a register that the pages do not document fails the test
that needs it.

After every core reset the bench first sends one 4-byte frame on the ingress.
The ingress cannot tell whether its first beat after a reset starts a frame,
so it discards everything up to the first TLAST, and this frame closes that
window. Only the reset test leaves it out, because it checks the discard of
a frame cut by the reset.

Two small emulators complete the bench. The ONU responder answers the OLT's
discovery GATE with a REGISTER_REQ, the first GATE after a REGISTER with a
REGISTER_ACK and a REPORT, and every later GATE with a REPORT. It takes the
OLT's local time from the timestamp of each downstream MPCPDU, so its frames
arrive with an RTT of zero. It sets MISS_LIMIT to 0, DISC_PERIOD_TQ to 2,000,
DISC_LEN_TQ to 512 and MAX_RTT_TQ to 200, so that discovery windows are short
and a link is never deregistered for a window that the responder missed.
The first discovery window after a reset is placed at initialization with the
full 20 km stretch, before any register can be written, so the first
registration completes only after that window, about 70,000 clocks after
reset. The OLT emulator drives the ONU build through
discovery and registration with a time base of its own.

Running the tests
-----------------

Run one module from the repository root, for example::

   python3 dv/run_cocotb.py --top gep_olt --module test_olt_framing \
       --testdir dv/tests/top -f rtl/olt.f -f rtl/macros.f \
       --build build/verify_a/framing --seed 7 -G LLIDS=16

Use ``-G LLIDS=16`` for the OLT, which is the top-level size of the
requirements. The ONU build runs at its default. Every test has a cycle
watchdog, logs its progress with the clock count, and reports every failed
check at the end rather than stopping at the first one. Downstream captures
are written as ``olt_downstream.pcap`` and ``onu_upstream.pcap`` in the build
folder.

The unit tests run on the wrappers in ``dv/tb``, which bring each unit's
struct ports out as flat signals for cocotb. The wrappers share two modules.
``tb_cfg_port`` packs the flat configuration bus into ``gep_cfg_req_t`` and
unpacks ``gep_cfg_rsp_t``, and ``tb_usched_clock`` keeps a local time that the
test can load or hold and the unit can set. ``dv/run_cocotb.py`` adds the
files of ``dv/tb/common.f`` whenever it builds a wrapper from ``dv/tb``, so you
name only the wrapper itself with ``--src``.

The long tests spend most of their wall time in the Python that runs on
every clock, so the benches keep it small. Start clocks with
``impl="gpi"``, which leaves the toggling to the simulator. Wait for more
than a few clocks with ``rising_edges`` from ``dv/env/waits.py``. It sleeps
on one timer and returns at the same rising edge as ``ClockCycles``, but it
assumes a free-running clock, and at that edge it resumes after the
coroutines that await every edge. Keep ``ClockCycles`` where a test must act
before them. In a loop that runs every clock, look pins up
once (``Handles``), write an input only when its value changes, and test a
vector for unknown bits with ``resolvable`` rather than ``is_resolvable``,
which builds one object a bit.

The CRC-8 of every captured frame is checked twice: by the model, and by
tshark's EPON dissector, run as ``tshark -r FILE -o eth.fcs:Always -o
eth.check_fcs:TRUE``. The capture uses the EPON link type (259), and each
record starts at the SLD, which is where the dissector expects it. The check
fails when tshark or its EPON dissector is missing, when it decodes a
different number of frames, or when it reports any CRC-8 or FCS as bad.

Test plan
---------

All tests run on ``gep_olt`` unless the module name says ``onu``.

================================ ================================================ =======================================
test                             checks                                           cover points
================================ ================================================ =======================================
test_olt_framing.                preamble bytes 1 to 8 of every downstream frame  discovery GATE, REGISTER, normal GATE,
test_transmit_mode_llid          against the model, mode and LLID per frame kind, unicast data and broadcast data each
                                 FCS, CRC-8 by the model and by tshark            seen at least once
test_olt_framing.                the eight SLD patterns below at the receive      every pattern, accepted and discarded
test_sld_parsing                 pins: egress data and TUSER, or no egress frame  outcomes, realigned frame (case b),
                                 and one CNT_RS_SLD_DISCARD; a control character  SFD in byte 4 (case h)
                                 inside the preamble is discarded
test_olt_framing.                good CRC-8 accepted, a flipped CRC-8 bit or a    CRC-8 byte corrupted, covered byte
test_crc8_checking               flipped bit in bytes 4 to 7 discarded and        corrupted
                                 counted in CNT_RS_CRC8_DISCARD
test_olt_framing.                the seven OLT LLID cases below, egress and       each case
test_llid_parsing                CNT_RS_LLID_DISCARD in the frame's row
test_olt_downstream.             random frames of 64 to 1,518 bytes to three      every target LLID served
test_random_frames               registered LLIDs and broadcast, each compared
                                 byte for byte with the model (preamble, LLID,
                                 CRC-8, payload, padding, FCS), per-LLID order,
                                 gap at least 3 + E idle words with the FEC
                                 stretch 32/223
test_olt_downstream.test_latency first ingress beat to XGMII Start on an empty    worst of twelve samples reported
                                 queue, at most 24 clocks
test_olt_downstream.             150 minimum, 30 maximum and 20 mixed frames      back-to-back minimum and maximum
test_line_rate                   back to back: every gap exactly 3 + E idle       frames
                                 words, no frame lost
test_olt_downstream.             random tvalid gaps inside cut-through frames:    at least one underrun
test_underrun                    a cut frame matches the model up to its Error
                                 character, CNT_MAC_TX_UNDERRUN equals the cut
                                 frames, whole frames after the underruns
test_olt_downstream.             broadcast queue behind a 2 Gb/s shaper with      drop at the threshold, XOFF, XON
test_drops_xoff                  drop 24, XOFF 12 and XON 4 cells: sent plus
                                 CNT_DSQ_DROP equals offered, kept frames in
                                 order and exact, XOFF first, XOFF and XON
                                 alternate, XON last
test_olt_downstream.             frames to an LLID that never registered are      closed queue
test_closed_queue                dropped and counted in its row
test_olt_refill.                 refill sweep (below) of one registered LLID      frames on both sides of the 21-clock
test_refill_unicast_fec          with the stretch 32/223                          limit
test_olt_refill.                 the same with the stretch at its reset value 0   the same
test_refill_unicast_no_stretch
test_olt_refill.                 refill sweep of the broadcast queue with the     the same
test_refill_broadcast_fec        stretch 32/223
test_olt_refill.                 the same with the stretch at 0                   the same
test_refill_broadcast_no_stretch
test_olt_refill.                 refill sweep with frames to two registered       the same
test_refill_two_links_fec        LLIDs in turn, stretch 32/223
test_olt_refill.                 the same with the stretch at 0                   the same
test_refill_two_links_no_stretch
test_olt_refill.                 140 frames of 60 to 1,514 bytes, many ending     back-to-back run sent whole
test_back_to_back_no_stretch     near a cell end, back to back to one registered
                                 LLID and then to broadcast with the stretch at
                                 0: every frame exact, every gap 3 idle words
test_olt_reset.                  core reset alone with an ingress frame and an    unit access during reset, access in the
test_core_reset_mid_traffic      egress frame in flight: PSLVERR at once during   first cycle after it, ingress remainder,
                                 reset and in the first cycle after it,           null beat
                                 HOST_READY low, ``s_axis_tready`` low and the
                                 XGMII idle while the counter table initializes,
                                 the remainder of the cut frame discarded with
                                 one CNT_DSQ_RESET_DISCARD, a clean frame sent
                                 exactly, the first egress transfer a null beat,
                                 then a good upstream frame
test_olt_reset.                  APB reset alone in mid-access while twenty       aborted access, access in the first
test_apb_reset_mid_access        downstream frames flow: the aborted access does  cycle after the APB reset
                                 not complete, a write and read-back in the
                                 first cycle after it succeed, no frame lost
test_olt_reset.                  second review case 5: a link held by XOFF        XON at queue opening after reset
test_xon_after_core_reset        registers again after a core reset and its
                                 queue opens with an XON event
test_olt_time_load.              the first frame after a forward load of the      load forward, empty queue
test_bypass_after_forward_load   local time by 148,214 TQ leaves at most 24
                                 clocks after its first beat
test_olt_time_load.              a shaped broadcast frame waiting on the          load back, LLID on the calendar
test_calendar_after_backward_    calendar leaves within three calendar stays of
load                             the frame before it across a load 14,502 TQ back
test_olt_gate_deadline.          three registered links and a downstream full of  GATEs behind 2,000-byte frames
test_gates_meet_deadline_under_  2,000-byte frames with the stretch 32/223 and
full_load                        the reset lead: every GATE leaves by its
                                 deadline, or is missing and counted in
                                 CNT_DSS_GATE_LATE
test_olt_host_queue.             the line held by a stretched gap, 17 host frames ``TXQ_SEND`` refused
test_txq_full_while_line_held    of 14 to 120 bytes: the 17th TXQ_SEND ends with
                                 PSLVERR, the 16 others leave in order
test_olt_lone_queue.             24 frames to one registered LLID at quanta of 3  lone LLID below its frame size
test_lone_queue_small_quanta     to 36 with 1,042 to 1,681-byte frames, and two
                                 random pairs, the stretch at 0: every frame
                                 exact, every gap 3 idle words
test_olt_lone_queue.             two LLIDs at small quanta until one queue runs   LLID left alone in debt
test_lone_queue_after_other_     empty: the other's gaps 3 idle words from its
empties                          second frame alone on
test_olt_lone_queue.             quanta of at least the frame size, as a control  quantum at or above the frame
test_lone_queue_control          of the bench: every gap 3 idle words
test_olt_read_meets_reset.       reads of three unit registers met by a core      core reset at every clock of the
test_read_meets_core_reset       reset of 1 to 8 clocks in their last two pclk    answer window
                                 cycles, pclk 1 to 3.8 times the clk period: each
                                 ends with PSLVERR or the register's value
test_olt_upstream.               random frames for three enabled LLIDs and        good and errored frames, every LLID
test_upstream_delivery           broadcast reach the egress in order with TUSER
                                 = LLID, one in five with a bad FCS never does
                                 and is counted in CNT_MAC_RX_FCS_ERR
test_olt_upstream.               random ``m_axis_tready`` gaps lose nothing, a    backpressure, buffer-full drop
test_upstream_backpressure       stalled egress drops whole frames: delivered
                                 plus CNT_USQ_DROP equals offered, delivered
                                 frames exact and in order
test_onu_framing.                ONU registration through the OLT emulator, then  REGISTER_REQ, REGISTER_ACK, REPORT and
test_onu_transmit_mode_llid      every upstream frame has mode 0 and the LLID of  data each seen
                                 its row, CRC-8 by the model and by tshark
test_onu_framing.                the five ONU LLID cases below, and the           each case
test_onu_llid_parsing            unregistered rule (mode 0 rejected, mode 1
                                 accepted)
test_onu_framing.                the eight SLD patterns on the ONU                every pattern
test_onu_sld_parsing
test_onu_framing.                good and corrupted CRC-8 on the ONU              both outcomes
test_onu_crc8_checking
test_onu_error_answer.           reads of SYNC_TIME_1G, an unknown gep_mpcp word  error answers
test_unknown_offset_reads_zero   and an absent unit end with PSLVERR and prdata 0
================================ ================================================ =======================================

The LLID filter of the OLT is opened for a test LLID by writing its link-table
entry (gep_mpcp table 0) in the registered state, which the MPCP page allows
for test. Downstream unicast queues open only at registration, so the
downstream tests register their links through the ONU responder.

Queue refill
------------

The refill tests place the first beat of each frame at a planned offset from
the end of the previous frame's minimum gap, which is the earliest clock at
which the next Start may appear on the XGMII (the clock of the Terminate word
plus 3 + E idle words, plus one). The bench predicts that clock from the
Starts seen so far and the model's E, and then uses the first ingress
handshake of each frame to work out the offset that the frame actually got.
The host never pauses inside a frame. Every test runs two plans:

* 38 frames of 200 to 1,514 bytes, each after the first given once the
  previous one was read as it was written, at offsets from 32 clocks before
  to 4 clocks after the end of the gap;
* 46 pairs of a frame of 600 to 1,514 bytes and a frame of 60 to 300 bytes
  given right behind it, so that the short frame is written while the long
  one is sent, with the next long frame at offsets from 40 clocks before to 4
  clocks after the end of the short frame's gap.

About half of the frames of the first plan and of the short frames have a
length that makes a frame packed behind them in the same queue start 1 to 6
words of 64 bits before a cell end of gep_dsq. With
one LLID or broadcast every frame goes to one queue, which empties and
refills around each offset. With two LLIDs the frames alternate between
them.

Each test checks every frame byte for byte against the model, the order of
each LLID, at least 3 + E idle words before each frame and no underrun, and
these two rules:

* a frame whose first beat is accepted 21 or more clocks before the end of
  the previous frame's minimum gap follows it after exactly 3 + E idle words
  (Downstream shared buffer, Next frame of the same queue);
* a frame whose first beat is accepted at or after the end of the gap starts
  on the XGMII at most 24 clocks after that beat, the latency target on an
  empty queue.

The 21 clocks are counted to the earliest Start clock, as in
``test_line_rate``. A test fails when fewer than five frames fall on either
side of the 21-clock limit, and every test logs the idle words over the
minimum for each offset reached.

SLD patterns
------------

The text copy of the EFM Clause 65 Test Suite (SLD parsing, procedure step 1)
lost every 0x55 byte and the LLID fields of its pattern table. What is left
is the outcome of each case, the position of some 0xD5 bytes, a 0x01 and a
lone D in case g, a 0x00 in case h, and the rule of the discussion: the SLD is
found in byte 3, or in byte 2 when one preamble byte was lost, and the frame
is discarded otherwise. The patterns were rebuilt from that rule so that each
case differs from a good preamble in one respect only. Bytes are given from
byte 1, which the XGMII carries as the Start character. LL LL stands for the
mode and LLID (mode 1, LLID 0x7FFF, which the OLT and an ONU both accept), and
CC for a CRC-8 that is correct over the five bytes from the SLD position, so
that only the SLD decides the outcome.

=====  ===========================  ========  ====================================================
case   bytes                        outcome   what it tests
=====  ===========================  ========  ====================================================
a      55 55 D5 55 55 LL LL CC      accept    the normal preamble
b      55 D5 55 55 LL LL CC         accept    one preamble byte lost, SLD in byte 2, realigned
c      55 55 55 55 55 LL LL CC      discard   no SLD
d      55 55 55 55 LL LL CC         discard   a byte lost and no SLD
e      55 55 55 D5 55 LL LL CC      discard   SLD in byte 4 only
f      55 55 55 55 D5 LL LL CC      discard   SLD in byte 5
g      55 01 D5 0D 55 LL LL CC      accept    bytes around the SLD are not 0x55 and must pass
                                              unaltered
h      55 55 D5 D5 00 LL LL CC      accept    0xD5 in byte 4 after a good SLD
=====  ===========================  ========  ====================================================

In case h the restored preamble is ``FB 55 55 D5 00 55 55 D5`` and the MAC
takes byte 4 as the SFD, as the suite's note expects. The frame that the host
receives therefore begins with ``00 55 55 D5``, and the test computes the FCS
over that frame. The table is kept in ``dv/tests/cases/sld_patterns.txt``.

LLID cases
----------

The suite's OLT procedure gives six cases. The seventh follows from the stated
rule that an LLID beyond the link table is never enabled.

======  =====  ==================  ========
case    mode   LLID                outcome
======  =====  ==================  ========
1       0      0x7FFF              accept
2       1      0x7FFF              accept
3       0      enabled (3)         accept
4       1      enabled (3)         accept
5       0      disabled (5)        discard
6       1      disabled (5)        discard
7       1      0x7FFE, beyond the  discard
               build's LLIDs
======  =====  ==================  ========

The suite's ONU procedure gives four cases. The fifth is the rule's explicit
broadcast case.

======  =====  ==================  ========
case    mode   LLID                outcome
======  =====  ==================  ========
1       0      own (5)             accept
3       0      other (9)           discard
4       1      own (5)             discard
5       1      other (9)           accept
6       1      0x7FFF              accept
======  =====  ==================  ========

The case numbers follow the suite's procedure steps, where step 2 is the
observation.

Mode and LLID on transmit
-------------------------

======================  ======  =================
OLT frame               mode    LLID
======================  ======  =================
discovery GATE          1       0x7FFF
REGISTER                1       0x7FFF
normal GATE             0       the link's LLID
unicast data            0       the link's LLID
broadcast data          1       0x7FFF
======================  ======  =================

The suite's OLT results (Mode and logical_link_id transmission, observable
result d) give unicast data with mode 1. That contradicts the rule stated in
the same test, that the OLT sets mode 0 on a unicast channel, and the suite's
own ONU accept rule, under which an ONU discards a mode 1 frame that carries
its own LLID. The stated rule decides, so the tests expect mode 0 for unicast
data. Every ONU frame is expected with mode 0: REGISTER_REQ with 0x7FFF, and
REGISTER_ACK, REPORT and data with the ONU's LLID.

Cover points
------------

A test counts a cover point when it sees the condition, through ``cover()`` of
``dv/env/cover.py``, and the counts go to ``cover_points.json`` in the test's
build folder. ``make coverage`` reads them for every cover point of the four
verification pages and fails on one that was neither hit nor listed under
Cover points not reached with its reason. The names below and in the other
three pages are the only list of cover points.

===================================  ================================  ======================================
cover point                          test                              condition
===================================  ================================  ======================================
``olt_tx_discovery_gate``            test_transmit_mode_llid           discovery GATE sent
``olt_tx_register``                  test_transmit_mode_llid           REGISTER sent
``olt_tx_gate``                      test_transmit_mode_llid           normal GATE sent
``olt_tx_unicast_data``              test_transmit_mode_llid           unicast data frame sent
``olt_tx_broadcast_data``            test_transmit_mode_llid           broadcast data frame sent
``olt_sld_case_a``                   test_sld_parsing                  SLD case a gave its outcome at the
                                                                       egress
``olt_sld_case_b``                   test_sld_parsing                  SLD case b gave its outcome at the
                                                                       egress
``olt_sld_case_c``                   test_sld_parsing                  SLD case c gave its outcome at the
                                                                       egress
``olt_sld_case_d``                   test_sld_parsing                  SLD case d gave its outcome at the
                                                                       egress
``olt_sld_case_e``                   test_sld_parsing                  SLD case e gave its outcome at the
                                                                       egress
``olt_sld_case_f``                   test_sld_parsing                  SLD case f gave its outcome at the
                                                                       egress
``olt_sld_case_g``                   test_sld_parsing                  SLD case g gave its outcome at the
                                                                       egress
``olt_sld_case_h``                   test_sld_parsing                  SLD case h gave its outcome at the
                                                                       egress
``olt_crc8_good``                    test_crc8_checking                good CRC-8 accepted
``olt_crc8_byte_corrupted``          test_crc8_checking                corrupted CRC-8 byte discarded
``olt_crc8_covered_byte_corrupted``  test_crc8_checking                corrupted covered byte discarded
``olt_llid_case_1``                  test_llid_parsing                 LLID case 1 counted as the model says
``olt_llid_case_2``                  test_llid_parsing                 LLID case 2 counted as the model says
``olt_llid_case_3``                  test_llid_parsing                 LLID case 3 counted as the model says
``olt_llid_case_4``                  test_llid_parsing                 LLID case 4 counted as the model says
``olt_llid_case_5``                  test_llid_parsing                 LLID case 5 counted as the model says
``olt_llid_case_6``                  test_llid_parsing                 LLID case 6 counted as the model says
``olt_llid_case_7``                  test_llid_parsing                 LLID case 7 counted as the model says
``olt_ds_llid_served``               test_random_frames                a frame to a target LLID sent
``olt_ds_latency_sampled``           test_latency                      twelve latency samples taken
``olt_ds_back_to_back``              test_line_rate                    back-to-back run sent with no frame
                                                                       lost
``olt_ds_underrun``                  test_underrun                     a frame cut by an underrun
``olt_ds_drop_threshold``            test_drops_xoff                   a frame dropped at the threshold
``olt_ds_xoff``                      test_drops_xoff                   XOFF event
``olt_ds_xon``                       test_drops_xoff                   XON event
``olt_ds_closed_queue``              test_closed_queue                 frames to a closed queue dropped and
                                                                       counted
``olt_ds_refill_unicast_fec``        test_refill_unicast_fec           five frames or more on each side of
                                                                       the 21-clock limit
``olt_ds_refill_unicast_zero``       test_refill_unicast_no_stretch    the same
``olt_ds_refill_broadcast_fec``      test_refill_broadcast_fec         the same
``olt_ds_refill_broadcast_zero``     test_refill_broadcast_no_stretch  the same
``olt_ds_refill_two_links_fec``      test_refill_two_links_fec         the same
``olt_ds_refill_two_links_zero``     test_refill_two_links_no_stretch  the same
``olt_ds_back_to_back_zero``         test_back_to_back_no_stretch      both back-to-back runs sent whole
``dsq_resume_cell_end_linked``       test_dsq_resume_linked            read resumed at a used-up cell whose
                                                                       linked cell holds the whole next frame
``dsq_resume_cell_end_unlinked``     test_dsq_resume_unlinked          read resumed at a used-up cell 3 to 5
                                                                       clocks after the next frame's first
                                                                       beat, before its first word can be
                                                                       written
``dsq_resume_near_cell_end``         test_dsq_resume_cell_end          read resumed 1, 5 or 6 words before a
                                                                       cell end, queue state as the model has
                                                                       it
``olt_reset_access_in_reset``        test_core_reset_mid_traffic       unit access during the core reset
                                                                       ended with PSLVERR
``olt_reset_access_first_cycle``     test_core_reset_mid_traffic       unit access in the first cycle after
                                                                       it ended with PSLVERR
``olt_reset_ingress_remainder``      test_core_reset_mid_traffic       remainder of the cut ingress frame
                                                                       discarded
``olt_reset_null_beat``              test_core_reset_mid_traffic       null beat first on the egress
``olt_apb_reset_aborted_access``     test_apb_reset_mid_access         access aborted by the APB reset
``olt_apb_reset_first_access``       test_apb_reset_mid_access         write in the first cycle after the APB
                                                                       reset
``olt_reset_xon_at_open``            test_xon_after_core_reset         XON when the queue opened after the
                                                                       reset
``olt_us_good_frame``                test_upstream_delivery            good frame delivered
``olt_us_fcs_error``                 test_upstream_delivery            frame with a bad FCS sent
``olt_us_every_llid``                test_upstream_delivery            every target LLID delivered
``olt_us_backpressure``              test_upstream_backpressure        every frame delivered under random
                                                                       backpressure
``olt_us_buffer_full_drop``          test_upstream_backpressure        whole frames dropped with the egress
                                                                       stalled
``onu_tx_register_req``              test_onu_transmit_mode_llid       REGISTER_REQ sent
``onu_tx_register_ack``              test_onu_transmit_mode_llid       REGISTER_ACK sent
``onu_tx_report``                    test_onu_transmit_mode_llid       REPORT sent
``onu_tx_data``                      test_onu_transmit_mode_llid       data frame sent
``onu_llid_unregistered_mode_0``     test_onu_llid_parsing             mode 0 rejected while unregistered
``onu_llid_unregistered_mode_1``     test_onu_llid_parsing             mode 1 accepted while unregistered
``onu_llid_case_1``                  test_onu_llid_parsing             ONU LLID case 1 counted as the model
                                                                       says
``onu_llid_case_3``                  test_onu_llid_parsing             ONU LLID case 3 counted as the model
                                                                       says
``onu_llid_case_4``                  test_onu_llid_parsing             ONU LLID case 4 counted as the model
                                                                       says
``onu_llid_case_5``                  test_onu_llid_parsing             ONU LLID case 5 counted as the model
                                                                       says
``onu_llid_case_6``                  test_onu_llid_parsing             ONU LLID case 6 counted as the model
                                                                       says
``onu_sld_case_a``                   test_onu_sld_parsing              SLD case a gave its outcome at the
                                                                       egress
``onu_sld_case_b``                   test_onu_sld_parsing              SLD case b gave its outcome at the
                                                                       egress
``onu_sld_case_c``                   test_onu_sld_parsing              SLD case c gave its outcome at the
                                                                       egress
``onu_sld_case_d``                   test_onu_sld_parsing              SLD case d gave its outcome at the
                                                                       egress
``onu_sld_case_e``                   test_onu_sld_parsing              SLD case e gave its outcome at the
                                                                       egress
``onu_sld_case_f``                   test_onu_sld_parsing              SLD case f gave its outcome at the
                                                                       egress
``onu_sld_case_g``                   test_onu_sld_parsing              SLD case g gave its outcome at the
                                                                       egress
``onu_sld_case_h``                   test_onu_sld_parsing              SLD case h gave its outcome at the
                                                                       egress
``onu_crc8_good``                    test_onu_crc8_checking            good CRC-8 accepted
``onu_crc8_corrupted``               test_onu_crc8_checking            corrupted CRC-8 discarded
===================================  ================================  ======================================

Dual-rate pieces
----------------

The asynchronous FIFO and the GMII packer of the dual-rate upstream are
tested alone, because no build instantiates them yet. ``tb_async_fifo`` runs
the write side at 8 ns and the read side at 3.2 ns, and a scoreboard checks
that every word arrives once, in order and unchanged. ``tb_rs_gmii`` drives
the packer with the GMII source of cocotbext-eth and with a byte driver for
the error cases, and compares every written word and its cycle with a model
of the packer table of the gep_rs page.

=====================================  ==========================================================
test                                   checks
=====================================  ==========================================================
test_async_fifo.test_gmii_rate_*       a word every 4 write clocks against a reader that pops at
                                       most every 10 clocks, at a random phase and with read
                                       edges on, just after and just before the write edges;
                                       the latency from write to ``rd_valid`` of 3 or 4 read
                                       clocks
test_async_fifo.test_full_rate_bursts  bursts at the full write rate against readers of several
                                       speeds
test_async_fifo.                       exactly 4 words held, ``wr_drop`` on every refused write
test_write_when_full_is_refused
test_async_fifo.test_write_reset_*,    a reset of one side alone in mid-traffic: both sides
test_async_fifo.test_read_reset_*      empty at once, no stale word, writes offered from the
                                       release on refused at the first two write edges
test_rs_gmii.test_frame_phases         frames of 64 to 1,518 bytes started at each of the four
                                       byte phases of the word grid
test_rs_gmii.test_back_to_back         frames with the shortest gaps
test_rs_gmii.test_error_in_frame,      RX_ER inside a frame in each lane, and on the first byte
test_rs_gmii.test_error_first_byte
test_rs_gmii.test_false_carrier        runs of one and several bytes, two runs in one word
test_rs_gmii.test_restart_after_*      RX_DV rising again right after a Terminate
test_rs_gmii.test_reset                reset in mid-frame and a frame in the first cycle after it
test_rs_gmii.test_random_stream        random frames, gaps and errors
=====================================  ==========================================================

Dual-rate receive path
----------------------

``test_rs_dualrate`` drives both receive paths of ``tb_mac_rs`` in the OLT
build: XGMII words at the pins, and GMII bytes on ``gmii_rx_clk`` at 125 MHz
with its rising edges 0.2 ns or 1.4 ns after a ``clk`` edge. A byte driver
sets RXD, RX_DV and RX_ER as the GMII of IEEE Std 802.3 Clause 35 encodes
them, between two rising edges, and the tests pulse ``rx_sel`` and both
resets at chosen clocks. The model in ``dualrate_env.py`` is written from the
gep_rs page and the top-level page. It packs the sampled bytes by the packer
table, places every word at its pin-equivalent clock, applies the receive
select with its cuts and the idle words of the 1 Gb/s path while the GMII side
is in reset, and then the receive rules of the reference model
(``RsReceiver``). From that it gives every word on ``mac_rx`` with its clock
and ``mac_rx_valid``, the sideband of every Start word, the gep_rs counter
events with their clocks, the burst events with their arrival times, and the
frames and counters of gep_mac. Where the pages leave a clock open (a
discarded 1 Gb/s Start word, a false-carrier event, a cut event), the check
accepts a short range of clocks instead. The grid of idle words between a reset
of the GMII side and its first frame is also left open, and so is
``burst_first`` of the first frame after a GMII reset alone. On the gep_mac
side the timing tests check that a 1 Gb/s word leaves on ``rx_beat`` two clocks
after the third valid word behind it, and the clocks of the gep_mac counter
events are not checked.

Every test passes at seeds 1, 2, 3 and 7 on the simulator and at seeds 1 and 2
on Verilator with the GMII path of gep_rs in place.

=========================================== ===================================================
test                                        checks
=========================================== ===================================================
test_gmii_sld_patterns                      the eight SLD patterns of the suite on the 1 Gb/s
                                            path, restored preamble, discards
test_gmii_llid_filter                       the seven OLT LLID cases on the 1 Gb/s path
test_gmii_length_phases                     frames ending in each lane, the Terminate in lane 0
                                            of the next word among them, realigned frames
test_gmii_rx_er                             RX_ER in the preamble (SLD discard), after it
                                            (errored frame, a runt when it leaves fewer than
                                            64 bytes) and on the first byte (ignored)
test_gmii_false_carrier                     one CNT_RS_FALSE_CARRIER per run, two runs in one
                                            word in consecutive clocks, with either path
                                            selected
test_select_unselected_path                 frames of the path that is not selected never reach
                                            ``mac_rx``, ``meta_rate`` of both paths
test_select_switch_idle                     a switch each way between frames at the exact word
                                            boundary, a pulse naming the selected path,
                                            ``burst_first`` after a switch
test_select_cut                             FE 07 07 07 and CNT_RS_RX_CUT for a frame in
                                            progress on either path, and the SLD discard of a
                                            frame cut before its second word
test_burst_gap_1g                           RS_BURST_GAP_1G against the 1 Gb/s run on both
                                            sides of the limit, RS_BURST_GAP set apart
test_timing_1g_early_phase,                 one ``mac_rx_valid`` per 1 Gb/s word, the Start word
test_timing_1g_late_phase                   and second word in consecutive clocks, every other
                                            word ``RX_LATENCY`` after its pin-equivalent clock,
                                            arrival of normal and realigned frames, beat timing
test_timing_10g_unchanged                   every XGMII word ``RX_LATENCY`` after the pins with
                                            GMII traffic, before and after a 1 Gb/s visit
test_gmii_reset_mid_frame                   a GMII reset alone in mid-frame (cut, counted), the
                                            transmit and 10 Gb/s paths going on, RS_RX_PATH
test_core_reset_fifo                        a core reset with a 1 Gb/s frame in flight (lost,
                                            not counted), RS_RX_PATH before ``core_ready``
test_first_edge_after_reset                 RX_DV rising on the first edge after each reset
                                            ends (received whole) and already high at the
                                            release (ignored)
test_select_meets_gmii_reset                an ``rx_sel`` pulse from two clocks before to six
                                            after a GMII reset, which meets its arrival at the
                                            core side in one of them: one end and one count
test_random_windows                         random windows of both rates with faulty frames,
                                            noise on the other path and switches that cut the
                                            last frame of a window
=========================================== ===================================================

Downstream encryption
---------------------

gep_crypt has a unit testbench of its own, ``dv/tb/tb_crypt.sv``, which
flattens the unit's struct ports and builds either variant (``-GVARIANT=0``
with ``-GLLIDS=16`` for the OLT, ``-GVARIANT=1`` for the ONU). The tests in
``dv/tests/crypt`` drive XGMII words as gep_mac and gep_rs hand them over, a
local time of one TQ per five clocks, the configuration bus, the
announcements, the ends of reads on ``rd_done`` and the retirement requests.
Every expected value comes from ``dv/model/crypt.py``, which is written from
the gep_crypt page alone. It
encrypts counter blocks with the AES of the ``cryptography`` package and
holds the key state, the commands and their refusals, the IV time of each
announcement with its cancellation, expiry with the unsigned age, the expiry
FIFO, retirement and the ONU's decryption rules.
Its pytest, ``dv/tests/crypt/test_crypt_model.py``, ties that AES to FIPS-197
Appendix C.1 and to the four blocks of NIST SP 800-38A F.5.1
(CTR-AES128.Encrypt), and ``make test`` runs it before the suite.

The OLT bench compares every word of ``tx_out`` with the model's word for the
word that entered exactly CRYPT_TX_LATENCY clocks earlier, and the sideband
of every Start word. The ONU bench does the same at CRYPT_RX_DELAY. The
benches also check the counter events, the CRYPT interrupt, ``any_enabled``,
``decrypt_en``, the answer bound of every configuration access (56 clocks)
and of ``retire_ack`` (28 clocks), and every read against the model.

The gep_crypt page fixes one outcome wherever a command, a cancellation or a
register write meets an announcement or a Start word, and the benches check
that outcome alone (the table of ``doc/verification_crypt.rst``). Two cases
stay open in the page, and the bench accepts each allowed outcome and no
other:

* A key whose age reaches the lifetime inside the answer window of the
  command that activated it may be found expired or not by a frame at that
  boundary.
* The sweep may find an expired idle key at any time up to (LLID count + 1)
  x 64 + 96 clocks after its age reaches the lifetime.

==========================================  ===================================================
test                                        checks
==========================================  ===================================================
test_crypt_olt_known_answer                 a frame under the FIPS-197 key, registers and key
                                            state after reset, ``any_enabled``
test_crypt_olt_line_rate                    200 back-to-back frames of 64, 1,518 and random
                                            sizes on four encrypted queues, broadcast, clear
                                            queues and control frames, announced 10 clocks
                                            ahead of the Start word
test_crypt_olt_cut_frames                   frames cut by gep_mac's underrun word (Error,
                                            Terminate, idle) at any word, on encrypted, clear
                                            and expired queues, and the frames behind them
test_crypt_olt_busy_tables                  250 frames announced 10 to 45 clocks ahead while
                                            software reads and writes the tables without a
                                            pause and an idle LLID is retired
test_crypt_olt_one_announcement_per_tq      two announcements in one TQ, and announcements at
                                            phase 4, which carry the TQ of their own clock
test_crypt_olt_commands_meet_traffic        key writes and switches at random times against
                                            steady traffic on one queue, lifetime 300 TQ, so
                                            that commands, announcements and the sweep meet
                                            (at seed 1 a switch runs before the find of an
                                            announcement is recorded)
test_crypt_olt_disable_in_traffic           disable and enable with a new key while frames
                                            of two queues flow
test_crypt_olt_expiry                       blanked frames, an idle key found by the sweep,
                                            the switch that clears expiry, ten expiries into
                                            the 8-entry FIFO and CRYPT_EXP_LOST, the broadcast
                                            queue in the global counter row
test_crypt_olt_age_unsigned                 expiry across the time wrap, and a lifetime of
                                            2^31 reached by a step of the local time
test_crypt_olt_retire                       retirement of an enabled, an expired and an idle
                                            queue, a retirement while a frame announced under
                                            the old key is in flight, and a new key after it
test_crypt_olt_reset_in_frame               core reset in mid-frame, an access in the first
                                            clock after it, idle until the next Start, zeroed
                                            tables
test_crypt_olt_refusals                     every refusal of the errors table, each followed
                                            by key-state reads that show no effect
test_crypt_olt_command_race                 switches and disables answered from 24 clocks
                                            before to 15 clocks after an announcement of the
                                            same queue, and the old slot rewritten while the
                                            frame is in flight
test_crypt_olt_sweep_race                   switches and announcements placed from 12 clocks
                                            before to 12 clocks after the sweep visit that
                                            finds the key expired
test_cancel_announcement                    about 280 frames on encrypted and clear queues
                                            among about 130 announcements cancelled by a
                                            0-byte ``rd_done`` 1 to 14 clocks later, while
                                            held for their TQ or taken, with the next
                                            announcement in the same clock (also in phase 4)
                                            or later, and ``rd_done`` with a byte count after
                                            every frame
test_crypt_onu_decrypt_off                  bytes 4 and 5 of any value pass unaltered, no
                                            frame discarded, keys enabled but decryption off
test_crypt_onu_codes                        codes 01, 10, 11 and 00 in both classes, disabled
                                            keys, a multicast LLID, a rejected frame, a wrong
                                            key that leaves a bad FCS
test_crypt_onu_iv_rebuild                   IV times across 2^14 boundaries, across the 2^32
                                            wrap and 15,000 TQ old
test_crypt_onu_last_index                   CRYPT_ONU_LAST and the interrupt over a sequence
                                            of indexes in both classes
test_crypt_onu_deregister                   deregistration clears both unicast enables only
test_crypt_onu_reset                        core reset clears every key and register, an
                                            access in the first clock after it
test_crypt_onu_line_errors                  encrypted frames ended early by an Error
                                            character, as gep_rs passes a line error up, and
                                            the frames behind them
test_crypt_onu_iv_window_edges              IV times at both edges of the rebuild window and
                                            one TQ beyond each
test_crypt_onu_refusals                     writes to read-only registers, offsets not listed
                                            and table accesses
test_crypt_onu_ctrl_race                    a key enable written from 11 clocks before to 9
                                            clocks after the Start word of a frame that needs
                                            the key
==========================================  ===================================================

Every test of ``test_crypt_olt`` (15) and ``test_crypt_onu`` (10) passed at
seed 7 on the simulator and under Verilator from random initial state, run
with ``python3 dv/run_suite.py --variant olt --only test_crypt --seed 7`` and
the same for ``onu``, each also with ``--sim verilator``. The OLT tests were
also run at seed 1 on the simulator, where every test passed as well. After
the fixes to the keystream bank and to the report of an expiry found at an
announcement, every test of both modules passed at seeds 1, 2 and 7 on the
simulator and at seed 7 under Verilator, and at seed 3 every test but
``test_cancel_announcement`` (known issues). At seed 7,
``test_cancel_announcement`` cancelled 127 announcements (10 of them held
for their TQ) among 275 frames, and 122 (13 held) among 265 at seed 1. The
ONU tests were last run at seed 1 before ``rd_done`` was connected.
``init_done`` rose 17 clocks after a core reset at 16 LLIDs, and the preamble
lanes of ``tx_out`` kept 0x55. In the runs before ``rd_done`` was connected,
every configuration access was answered within 11 clocks under load.

Results
-------

Before the refill tests were added, every test case of both suites passed at
seed 7, on the simulator (``make test VARIANT=olt SEED=7`` and ``make test
VARIANT=onu SEED=7``) and under Verilator from random initial state (``make
coverage SEED=7``). The runner starts each test case as a job of its own, so a
test's result does not depend on the tests that ran before it in its module.
It starts the end-to-end cases first, then the top-level cases, then the
unit cases. Where ``python3 dv/run_suite.py --record`` has written run times
into ``dv/tests/durations.tsv``, it starts the longest cases first instead,
and a case not listed there before them.
The OLT suite has 154 test cases and the ONU suite 76.

==========================================  ======================================
measurement                                 result
==========================================  ======================================
downstream latency, first AXI beat to       22 clocks in each of 12 samples
XGMII Start, empty broadcast queue          (target 24)
downstream latency, empty unicast queues    22 clocks worst of 48 samples
of 16 registered LLIDs                      (target 24)
line rate, back-to-back frames with the     every gap exactly 3 + E idle words
stretch 32/223
==========================================  ======================================

The seven tests of ``test_olt_refill`` were run alone with ``python3
dv/run_suite.py --only test_olt_refill --seed N``, at seeds 1, 2 and 7 on the
simulator and, with ``--sim verilator``, at seeds 1, 3 and 7 under Verilator.
Under Verilator at seed 2 every test stopped at time 0, before any frame was
sent, on the assertion ``a_no_overfill`` of ``gep_host_rxq`` from the random
initial state, so seed 3 was run in its place. At seeds 1 and 7 both
simulators logged the same checks at the same clocks. The results of those
runs:

==================================  =========================================
test                                result
==================================  =========================================
test_refill_unicast_fec             passes at every seed
test_refill_broadcast_fec           passes at every seed
test_back_to_back_no_stretch        passes at every seed
test_refill_unicast_no_stretch      fails at every seed (known issues)
test_refill_broadcast_no_stretch    fails at every seed (known issues)
test_refill_two_links_no_stretch    fails at every seed (known issues)
test_refill_two_links_fec           fails at seeds 1, 2 and 3, passes at seed
                                    7 (known issues)
==================================  =========================================

In every run each frame not cut by an underrun left whole and in order, and
each frame that entered after the end of the previous gap, other than behind
a cut frame, started within the 24-clock latency target.

A read resumed from a kept position at the end of a cell now starts in the
cell that the writer has linked to it (Downstream shared buffer, Next frame
of the same queue). Before that change a frame that followed a frame read as
it was written, and started a new cell, left one idle word late at the
28-clock limit. Since the change the seven tests pass at seed 7 on the
simulator, and test_refill_unicast_no_stretch and
test_refill_broadcast_no_stretch also pass at seeds 1, 2 and 3 on the
simulator and at seed 7 under Verilator. In these two tests at seeds 1, 2, 3
and 7 on the simulator, the tightest frames inside the limit had their first
beat offered to gep_dss in the last clock that let them leave at the gap, so
the limit holds with no clock to spare.

Coverage
--------

Run ``make coverage`` for line, branch and cover point coverage. It runs the
suite of each build under Verilator with ``--coverage-line`` and
``--coverage-user`` from random initial state, merges the runs of each build,
and then checks each build against its own RTL: the files of ``rtl/olt.f`` for
the OLT and of ``rtl/onu.f`` for the ONU, without the macro models. Either
build fails under 90 % of lines or under 90 % of branches. The target also
fails when a test case of the build lists left no coverage data, when the
Verilator suite has a failure that ``doc/known_issues.rst`` does not list,
and when a cover point is missed without a reason. The seed is set with
``SEED`` (CI uses 7).

The report prints the files with the most missed branches. The merged data
of each build is kept in ``build/coverage/olt`` and ``build/coverage/onu``,
and ``annotated`` there holds every source with its counts, where a line
marked ``%000000`` was never reached. Each Verilator model is built once in
``build/models`` and shared by every test that compiles the same sources with
the same parameters.

A line or branch is counted once for its place in the source, and it is
covered when any instance of any parameter set reached it, so a branch that
only a unit bench takes counts as covered in the build whose suite runs that
bench. The figures below come from one clean run of ``make coverage SEED=7``
in CI order, in which every test case of both suites passed apart from
``test_olt_refill.test_refill_two_links_no_stretch``, which is listed in the
known issues. All 98 cover points of the three pages were hit.

=====  ========================  ========================
build  lines                     branches
=====  ========================  ========================
OLT    95.2 % (4,736 of 4,973)   95.0 % (1,853 of 1,950)
ONU    92.0 % (3,501 of 3,805)   92.5 % (1,401 of 1,514)
=====  ========================  ========================

An earlier run counted the branches once per instance, as
``verilator_coverage --write-info`` gives them, and found 93.6 % for the OLT
and 86.0 % for the ONU, so the ONU build would miss the goal counted that way.

Exclusions
~~~~~~~~~~

Code is excluded only when it can never run in a correct design or in that
build: assertion-only code, the default arm of a complete case statement, and
code that a parameter removes but Verilator still instruments. The pragma
``/* verilator coverage_off */`` opens an excluded region and
``/* verilator coverage_on */`` closes it. The opening line must end with a
comment that gives the reason, and every pragma must have its row here (file,
what, reason), because the report compares the two and fails on a
difference.

===========================  ==========================  ==========================================
file                         what                        reason
===========================  ==========================  ==========================================
rtl/common/gep_pkg.sv        gep_clog2 and gep_cfg_make  evaluated only at elaboration, for
                                                         parameters, so no simulation reaches them
rtl/crypt/gep_crypt_pkg.sv   the S-box table function    evaluated only at elaboration, for the
                                                         S-box constant, so no simulation reaches it
rtl/dba/gep_dba.sv           default arm of the engine   every encoding of state_e has its own arm
                             state
rtl/host/gep_host_apb.sv     default arm of the APB      both encodings of apb_state_e have their
                             state                       own arm
rtl/host/gep_host_bridge.sv  default arm of the bridge   only the six named states are ever stored
                             state
===========================  ==========================  ==========================================

Verilator does not count a case arm or an ``if`` that ends in ``return``
inside a function, although the function runs, and it counts no line of a
package function that is called at run time. Such code (``keep_bytes`` and
``keep_mask`` of the queue packages, ``unit_present`` and ``last_keep`` of
``gep_host_pkg``, ``mac_byte`` of ``gep_mpcp_pkg``, ``keep_mask`` of
``gep_usq_store``) is left in the figures as missed rather than excluded.
