Verification of the ONU build and the end-to-end link
=====================================================

The ONU build (``gep_onu``) is tested at its ports against an OLT emulator,
and one end-to-end test joins an OLT build and two ONU builds through a fiber
model. Expected values come from the interface specification, the frame
formats of 10G-EPON MPCP and the Python models in ``dv/model``. No expected
value is read from the design.

ONU testbench
-------------

The ONU tests use the shared bench of ``dv/env`` with the OLT emulator. The
emulator sends every MPCPDU so that its timestamp is the TQ in which the DA
reaches the receive pins. The testbench also records, every clock, the
receive Start words, ``laser_en`` and any non-idle transmit word while the
laser is off. It takes the ONU's local time from the clock at which each
injected DA was seen at the pins, with phase 0 there, so a testbench offset of
a clock cannot hide a timestamp error.

Before the tests, each ONU is programmed as an OLT would program it:

=================  =======  ====================================================
register           value    reason
=================  =======  ====================================================
LASER              0x1010   laser-on and laser-off of 16 TQ advertised
OGATE_LASER_ON     16       same as advertised
OGATE_LASER_OFF    16       same as advertised
OGATE_SYNC         32       sync time of the REGISTER and the discovery GATE
OGATE_IDLE_RUN     8        reset value, used by the laser-off check
OGATE_TX_LEAD      2        Start word two clocks after the sof handshake
=================  =======  ====================================================

OGATE_TX_LEAD keeps its reset value in the registration test, which shows
the effect of that value.

The checks that apply to every grant are listed below. S and L are the
grant's start and length in TQ, and ON, SYNC and OFF are the values above.

====================  =========================================================
check                 rule
====================  =========================================================
laser on              ``laser_en`` rises in the clock of local time {S, 0}
first frame           no Start word at the pins before {S + ON + SYNC, 0}
last frame            every frame ends before {S + L - OFF, 0}
laser off             ``laser_en`` falls at {S + L - OFF, 0}, or up to
                      OGATE_IDLE_RUN clocks after the last word when it ends
                      later
light                 no non-idle word at the pins while ``laser_en`` is low
timestamp             every upstream MPCPDU leaves with its DA at phase 0 and
                      carries the local time of that clock, with 0 TQ error
====================  =========================================================

REPORT values are compared with a model of the eight queues. A frame of B
bytes counts ceil((max(B, 60) + 24) x 3748 / 2^16) TQ, and each of the four
queue sets holds the whole frames from the head whose bytes fit its
threshold (2,000, 4,000, 6,000 and 65,535 bytes). A queue that the bitmap
leaves out counts as 0.

ONU tests
---------

Run the ONU tests with::

  python3 dv/run_cocotb.py --top gep_onu --module test_onu_top --testdir dv/tests/onu \
      -f rtl/onu.f -f rtl/macros.f --build build/verify_onu/x --seed 7

===================================  ==========================================================
test                                 what it checks
===================================  ==========================================================
test_discovery_and_registration      REGISTER_REQ inside the discovery window with mode 0,
                                     LLID 0x7FFF and its fields, REGISTER, REGISTER_ACK then
                                     REPORT in the next grant with the new LLID, STATUS
                                     states, the grant and timestamp checks
test_reports_and_grants              REPORT values against the queue model in every grant,
                                     data frames byte for byte, queue order, strict priority
                                     among head frames that fit, every frame sent once
test_deregistering_register          a deregistering REGISTER for another port is ignored,
                                     one for the own port is obeyed, no answer to the old
                                     LLID, registration again with a new LLID
test_mpcp_timeout_case3              unicast GATEs keep the link for three timeouts,
                                     discovery GATEs alone do not, and the deregistration
                                     interrupt comes TIMEOUT after the last unicast DA
test_egress_delivery                 own LLID and broadcast frames reach the egress byte
                                     for byte with TUSER = LLID, frames for other LLIDs and
                                     mode 1 frames with the own LLID do not
test_core_reset_mid_traffic          core reset inside a frame on both streams, quiet ports
                                     in reset, PSLVERR without wait states in the first
                                     clock after it, a write in the first access after
                                     ready, null egress beat, discard of the cut ingress
                                     frame, registration lost
test_time_wrap                       grants that end at, start at and run across the 2^32 TQ
                                     wrap of local time, the grant checks, REPORT values
                                     against the queue model, frames byte for byte, REPORT
                                     timestamps on both sides of the wrap, link kept
===================================  ==========================================================

The modules ``test_large_charges`` and ``test_stretched_gap`` run on the same
bench. Each grant has a chosen room after its guards, and every frame must
start where the gep_orpt page allows and end before the grant's laser-off
time.

===================================  ==========================================================
test                                 what it checks
===================================  ==========================================================
test_report_charge_past_4096_bytes   with ORPT_MPCP_BYTES 4,000 and ORPT_OVERHEAD 128 the
                                     REPORT, charged 237 TQ, waits through grants of 40 to
                                     238 TQ and goes in one of 243 TQ
test_host_charge_past_4096_bytes     with ORPT_HOST_BYTES 4,067 a queued host frame, charged
                                     240 TQ, waits through grants of 92 to 241 TQ and goes
                                     behind the REPORT in one of 259 TQ
test_frames_end_by_laser_off_with_   MAC_IPG 32/223, a 1,915-byte frame and a 220-byte frame
fec_gap                              behind it in grants one TQ apart: both end before
                                     laser-off and leave in order
===================================  ==========================================================

The OLT emulator of ``test_time_wrap`` adds an offset to every timestamp and
grant start it sends, so the ONU's local time reaches the wrap a few thousand TQ
after registration. For the second wrap the test clears DRIFT_DEREG_EN, moves
the offset back while no grant is listed, and sets the bit again.

Unit tests of the grant list and the time wrap
----------------------------------------------

These tests sit in ``test_ogate`` and ``test_orpt`` beside the tests that the
unit pages list, and run on the same benches.

===============================  ==============================================================
test                             what it checks
===============================  ==============================================================
change_reorders_list             with two grants listed, one write to OGATE_DELAY,
                                 OGATE_LASER_ON, OGATE_SYNC, OGATE_TX_LEAD or OGATE_LASER_OFF,
                                 then a grant that sorts just before the first, decided in each
                                 clock from four before to four after the first one's release,
                                 and one that sorts before the second but is released after it.
                                 Every release, the laser clock by clock and the drop count
                                 against the decision rule
write_meets_release_and_arrival  a write in the clock before, of and after a listed grant's
                                 release and laser-off leaves that grant as it was, a grant
                                 presented with the write takes the old or the new value, and
                                 one presented eight clocks after the write takes the new one
exec_kind_flag_and_length        ``grant_exec`` carries the kind and force-report flag of each
                                 grant, and length zero once ON, SYNC and OFF reach L
laser_force_and_status           LASER_FORCE holds ``laser_en`` high with nothing listed and
                                 the detector on or off, and OGATE_STATUS bit 8 reads
                                 ``laser_en`` inside and outside a grant's laser window
grant_over_wrap                  grants that end 8, 30 and 60 TQ past the 2^32 TQ wrap, start
                                 at it, start in its last clock and end at it. Every data frame
                                 ends inside the grant, no head frame that still fitted after
                                 the last frame is left behind (12 TQ of slack for the MAC gap
                                 and the decision latency), REPORT values against the model
mpcp_wait_and_charges            the first data frame starts more than ORPT_MPCP_WAIT clocks
                                 after the pulse for 0, 7, 16 and 31, and an MPCPDU or host
                                 frame waits for a grant that holds its charged length
                                 (ORPT_MPCP_BYTES or ORPT_HOST_BYTES) plus ORPT_TAIL, whatever
                                 its real length
===============================  ==============================================================

The grant list model of ``test_ogate`` gives each grant the register values of
its arrival. The ogate page says only that a grant behind one with a later
release is released late. The model releases it one clock after the grant
ahead of it, as the later of two equal starts is, and the design does so in
every case run. A grant presented less than eight clocks after a write may
take either value, because the page fixes only the values from the eighth
clock on.

Cover points
------------

The cover points are counted as described in the verification page of
framing, downstream and resets.

===================================  ===============================  ======================================
cover point                          test                             condition
===================================  ===============================  ======================================
``onu_report_in_grant``              test_discovery_and_registration  one REPORT in a grant after
                                                                      registration
``onu_report_queued``                test_reports_and_grants          REPORT with queued data equal to the
                                                                      model
``onu_dereg_other_port``             test_deregistering_register      REGISTER for another port ignored
``onu_dereg_own_port``               test_deregistering_register      REGISTER for the own port obeyed
``onu_link_kept_by_gates``           test_mpcp_timeout_case3          link kept by unicast GATEs
``onu_timeout_dereg``                test_mpcp_timeout_case3          link lost at the MPCP timeout
``onu_egress_own``                   test_egress_delivery             frame to the own LLID delivered
``onu_egress_broadcast``             test_egress_delivery             broadcast frame delivered
``onu_reset_mid_frame``              test_core_reset_mid_traffic      core reset inside an ingress frame
``onu_reset_null_beat``              test_core_reset_mid_traffic      null beat first on the egress
===================================  ===============================  ======================================

End-to-end test
---------------

The wrapper ``dv/tb/tb_e2e.sv`` holds one ``gep_olt`` with ``LLIDS`` = 64 and
two ``gep_onu``, with every port brought out under the prefixes ``olt_``,
``onu0_`` and ``onu1_``. All three share ``clk``, ``pclk`` and both resets,
because the ONUs are loop-timed. The runner names every source of the two
build lists once. Run the test with::

  python3 dv/run_cocotb.py --top tb_e2e --module test_end_to_end --testdir dv/tests/onu \
      -f rtl/olt.f -f rtl/onu.f -f rtl/macros.f --src dv/tb/tb_e2e.sv \
      --build build/verify_onu/e2e --seed 7

The fiber delays the downstream words to each ONU by 5 us per km, in whole
clocks. Upstream, every word that an ONU sends with ``laser_en`` high enters
the burst-mode PCS model of ``dv/env`` after the same delay. The model sends
idle where no light arrives, turns overlapping light into error characters
and loses everything in the first 140 clocks of each burst, its lock time,
which is 20 clocks shorter than the sync time. The ONUs sit at 0.5 and 2 km,
which keeps the run near two minutes of wall clock.

The test programs a discovery period of 4,000 TQ with 256 TQ windows, sets
MAX_RTT_TQ to the larger fiber RTT plus 64 TQ and the allocator's lead limit
to match, and then checks:

* both ONUs discover and register with different LLIDs;
* the RTT in each link entry of the OLT is within 1 TQ of the fiber's
  round trip;
* broadcast and unicast downstream frames reach the right ONUs byte for byte
  with the right TUSER;
* upstream frames of both ONUs reach the OLT egress byte for byte with the
  ONU's LLID in TUSER;
* no bursts collide after registration, no frame byte is lost in the lock
  time, no word is sent without light, and both links stay registered.

A second case, ``test_end_to_end_both_rates``, runs the same flow with both
discovery rates enabled at the OLT. The wrapper brings out the GMII receive
port and ``burst_rate`` of ``gep_olt`` for it. The GMII port is held idle out
of reset with its clock running, and the receiver model feeds the 10 Gb/s PCS
only while the rate of the last strobe is 10 Gb/s, so light in a 1 Gb/s
window is lost as it would be at a real dual-rate receiver. The gep_dba page
puts the 10 Gb/s window of a discovery pair first, so the case opens its
first discovery period with DISC_RATES = 2 and sets DISC_RATES = 3 once that
GATE has left. Each ONU therefore sees a 1 Gb/s discovery GATE first. The
case checks, beside the checks above:

* every discovery GATE names one window rate and carries 0x0013 or 0x0023
  with the sync time of its rate, and the first one opens a 1 Gb/s window;
* no burst of either ONU reaches the receiver inside a 1 Gb/s discovery
  window, every REGISTER_REQ carries 0x0022 and arrives inside a 10 Gb/s
  discovery window, and both links have rate 0 in the OLT's link table;
* every discovery window has a strobe with its own rate within 2 clocks of
  its start less the strobe lead, and no upstream word reaches the receiver
  while it is set to 1 Gb/s;
* CNT_MPCP_RATE_DROP stays 0.

At seed 1 both cases pass on the simulator and under Verilator.

Results
-------

Before the tests of the grant list and the time wrap were added, every test
of the ONU suite passed at seed 7, on the simulator
(``make test VARIANT=onu SEED=7``) and under Verilator from random initial
state (``make coverage SEED=7``), the end-to-end test included: both ONUs
register, and the frames of each ONU reach the OLT egress with the ONU's LLID.

The modules ``test_ogate``, ``test_orpt`` and ``test_onu_top`` were then run in
full at seeds 7, 11 and 23 on both, with::

  python3 dv/run_suite.py --variant onu --sim verilator --seed 7 --jobs 3 \
      --only "test_ogate|test_orpt|test_onu_top"

Every test passes except ``test_ogate.change_reorders_list``, which fails on
the list-order assertion of ``gep_ogate`` (known issues). The end-to-end test
and the other ONU modules were not run again.

