Verification of downstream encryption
=====================================

The encryption tests drive ``gep_olt``, ``gep_onu`` and the end-to-end
wrapper ``tb_e2e`` at their ports only. Every expected value comes from the
encryption model in ``dv/model/crypt.py``, whose keystream is computed by the
AES of the ``cryptography`` package, and from the rules of the gep_crypt page
of the interface specification.

How the checks work
-------------------

At the OLT, a scoreboard in ``dv/env/cipher.py`` reads every frame on the
XGMII transmit pins. It takes the key code and the 14 IV bits from preamble
bytes 4 and 5, rebuilds the IV time from the OLT's local time at the DA with
the ONU's rule, and decrypts the span from byte 12 under the key that the
test's own commands made active at that IV time. The result must equal the
frame given to the ingress, FCS included. Frames of one LLID leave in order,
so each line frame is matched with the next frame sent to its LLID. The local
time is taken from the timestamp of each downstream MPCPDU, whose DA leaves
at phase 0, or from a TIME_NOW read where no MPCPDU is sent. The scoreboard
also checks that the IV time lies at most 2,048 TQ before the DA, that no IV
time repeats under one key, and that a blanked frame carries zeros after the
SA and ends with an Error character. The tests of ``test_olt_crypt_stretch``
hold the IV time to the departure bound of the gep_crypt page for the
programmed gap ratio, as the model computes it (``longest_delay_tq``).

Every key write and command is mirrored in the model, and the test checks
that PSLVERR or the TBL_STATUS error bit matches the model's answer. The
key-state table is read back and compared with the model, with the activation
time inside the TQ window of the command's APB access.

At the ONU, the tests build the encrypted frames themselves from the model's
keystream, with the key code and IV bits in bytes 4 and 5 and the CRC-8
computed over the bytes as sent. The model of the ONU decides for each frame
whether it is passed, decrypted or discarded, whether the CRYPT interrupt
rises and what CRYPT_ONU_LAST reads.

The line-rate tests send the same frame sizes in clear and then encrypted.
At the OLT each run is made without the gap stretch and again at
IPG_NUM/IPG_DEN = 32/223, with the accumulator cleared before each run. The
length of every frame on the line and the idle words before it must equal
exactly what the gap rule of the gep_mac page gives for the offered sizes,
computed by the test with the reference model's accumulator. A gap that
gep_crypt added, even to clear frames, therefore fails. At the ONU the test records the clock of every Start
word at the receive pins and of every frame's first and last egress beat.
The egress must keep the spacing of the pins, and every delay must be the
same with decryption on as with it off. gep_crypt delays every word by a
fixed number of clocks, so a gap or a variable delay that it added would
show as a difference.

Note that tshark's EPON dissector accepts a preamble only with 0x55 in
byte 4, which holds IV time bits 7:0 in an encrypted frame. The capture test
therefore hands tshark the clear frames and the encrypted frames whose IV
time ends in 0x55, and checks the FCS only of the clear ones. The CRC-8 of
every frame is also checked by the model.

Outcomes checked by the unit bench
----------------------------------

The unit bench of gep_crypt (``dv/tests/crypt``) checks exactly one outcome
for each case that the gep_crypt page used to leave open.

==========================================================  ==============================================
case                                                        outcome checked
==========================================================  ==============================================
announcement made in the clock before an access's answer    the frame uses the new key state
held announcement                                           decided as if made in phase 0 of the TQ that
                                                            takes it
phase 4 cancel that meets the take of a held announcement   the cancellation wins, and the next
                                                            announcement can take that TQ
expiry event lost at a full FIFO                            the CRYPT interrupt is raised
preamble lanes of ``tx_out``                                0x55, as gep_mac sent them
ONU register write answered in clock N                      applies to every frame whose Start word
                                                            entered in clock N - 1 or later
==========================================================  ==============================================

The bench takes its bounds from the table pipeline of the page: 56 clocks for
an access, 28 for a retirement, FIND_IRQ_TQ = 50 TQ from a find at an
announcement to its interrupt, and (LLID count + 1) x 64 + 96 clocks from a
key's lifetime to the sweep's interrupt. The last bound is counted from the
latest activation time that the command's answer window allows.

Note that the page does not say when an announcement waits for a free
context, nor when a context is freed, although such a wait moves the frame's
IV time. The OLT bench therefore holds an announcement back while all four
contexts may be in use. It counts a frame's context as in use until two
clocks after its ending word leaves gep_crypt, and the context of a
cancelled announcement until two clocks after its cancel. A cancel is placed
only where a second announcement, in the clock of the cancel, still finds a
context.

The bench plans each cancel by LLID and clock, and an announcement with no
frame behind it together with its cancel. A frame announced again after a
late cancel is planned as an announcement at a chosen clock with its Start
word a chosen number of clocks later. The bench drains only when every
planned word, announcement and cancel has been driven and taken by the
model, so no test ends while a cancel is still planned.

=================================================  ===================================================
unit test                                          what it checks
=================================================  ===================================================
test_crypt_olt.test_cancel_announcement            cancels of empty reads 1 to 14 clocks after their
                                                   announcement, and 24 cancels from phase 4 of an
                                                   announcement held behind another of the same TQ,
                                                   with the next announcement in the same clock or
                                                   later. At least 20 cancels must act in the clock
                                                   of their take.
test_crypt_olt.test_late_cancel_shortest_lead      16 cancels 40 to 60 clocks after the announcement,
                                                   when six blocks are written, each followed by the
                                                   same LLID announced again 0 to 3 clocks after the
                                                   cancel with its Start word 5 clocks later, half of
                                                   them behind an encrypted frame still leaving
test_crypt_olt.test_late_cancel_random_ages        36 cancels at ages of 1 to 6,000 clocks behind
                                                   encrypted frames, the frame announced again at
                                                   once while the frame ahead leaves, or after a
                                                   stretched gap and a control frame
test_crypt_olt.test_late_cancel_behind_long_frame  10 rounds of a 1,518-byte encrypted frame with
                                                   the next LLID announced 2 or 14 clocks after its
                                                   Start, cancelled by the 16-clock rule and
                                                   announced again in the next clock: every word of
                                                   both frames as the model gives, no block late
test_crypt_olt.test_late_cancel_key_change         a switch, a disable, an enable or an expiry
                                                   between a cancel and the announcement made again
                                                   acts on the frame
test_crypt_olt.test_late_cancel_retire             a frame whose announcement was cancelled before a
                                                   retirement and is made again after it leaves in
                                                   clear
test_crypt_olt.test_departure_bound_clear          a clear and a blanked frame that leave 2,100 TQ
                                                   after their announcement pass the departure bound
test_crypt_olt.test_crypt_olt_sweep_under_load     13 queues with a lifetime of 300 TQ under a load
                                                   that leaves the table pipeline no free clock for
                                                   2.5 sweep periods (see below): every expiry
                                                   interrupt within the sweep bound, 13 interrupts,
                                                   CRYPT_EXP_LOST and every key state as in the
                                                   model, and the load checked to have no pause
test_crypt_olt.test_crypt_olt_command_race         a command answered up to one clock after the
                                                   announcement acts on that frame, and one answered
                                                   three or more clocks after it does not
test_crypt_onu.test_crypt_onu_ctrl_race            a key enable answered in clock N acts on a frame
                                                   only if its Start word entered in clock N - 1 or
                                                   later
=================================================  ===================================================

Sweep under load
----------------

The sweep test makes every visit urgent. Three sources compete for the table
pipeline without a pause from the first enable until the last key is past
its bound:

* key writes, each requested after the one clock with ``valid`` low that
  the configuration bus requires between two requests;
* retirements of two spare LLIDs, each ``retire`` in the clock after the
  last ``retire_ack``, which fill that clock because a retirement is started
  ahead of an access;
* minimum frames of two clear queues at line rate, with three cancelled
  announcements of empty reads between two frames, so that about one
  announcement is taken per TQ.

The bench records the idle clocks of the bus and of the retirement port, and
the test fails if either exceeds its minimum under load. Finds are not used
as a source. A queue is found only once per expiry, a find would take the
expiry away from the sweep, and the page bounds a find's interrupt only
while at most two retirements arrive.

Control frames ahead of encrypted frames
----------------------------------------

gep_dss sends MPCPDUs and host frames ahead of data at every frame boundary,
and a data frame that one of them passes is announced to gep_crypt again
(gep_crypt page, Cancellation). The tests of ``test_olt_crypt_mix`` give the
scoreboard the departure bound of the gep_crypt page for the gap ratio in
force, as the model computes it (``longest_delay_tq``), in place of the limit
of 2,048 TQ. The IV lead of an encrypted frame is the time from its IV time
to the TQ in which its DA leaves the pins, and the scoreboard fails every
frame whose lead exceeds the bound. It also decrypts every frame under the
model, matches it with the next frame sent to its LLID and fails any IV time
used twice under one key. A fired assertion makes the simulator exit with an
error, which fails the case in the suite.

The four mix cases run at MAC_IPG_NUM/MAC_IPG_DEN = 0, 32/223, 8/1 and 16/1,
one ratio each, programmed after the registrations while the line is quiet.
Four links are registered, and three of them are encrypted with a key in both
slots. The fourth link is clear, and the broadcast queue is encrypted at 0
and 8/1 and clear at the other two ratios. Polling and discovery then run
with a discovery period of 2,000 TQ, together with these sources:

* data frames of 64 to 2,000 bytes (DA to the end of the payload) to every
  queue at random, with at most eight (three at 8/1 and 16/1) given to the
  ingress and not yet on the line, and random pauses;
* host frames of 14 to 2,000 bytes, half of them at least 1,800 bytes, each
  written to TXQ_DATA and sent with TXQ_SEND after a random wait, to a
  random link or to broadcast;
* the REGISTERs of an ONU that joins during the run, is deregistered with
  DEREG and registers again.

Every encrypted queue is switched to its other slot once at a random time,
one of them twice, and the slot left is loaded again after each switch.

A run of control frames between two data frames counts as passing a waiting
frame when the first ingress beat of the later data frame came at least 28
clocks (one scheduling decision and the fixed delay of gep_crypt) before the
first control frame of the run started. Each case logs the encrypted and
clear frames checked, the control frames of each kind that left between two
data frames, and the runs that passed a waiting frame. A mix case fails with
fewer than five such runs that hold an MPCPDU or fewer than two that hold a
host frame, so it cannot pass without the competition it is written for.

The burst case registers all 64 links of the build with AHEAD_LIMIT_TQ at
1,500, stops polling, waits until the last window granted has closed and
restores the reset value of AHEAD_LIMIT_TQ. While one encrypted link is
backlogged with 2,000-byte frames, polling and discovery are then enabled in
one write. The allocator grants a discovery window and every link at once,
and their GATEs win every frame boundary until the last one has left. The
case fails unless a run of MPCPDUs ahead of a waiting frame lasts at least as
long as the bound at ratio 0, and it logs the largest IV lead.

==========================================  =============================================================
test                                        what it checks
==========================================  =============================================================
test_olt_crypt_mix.test_mix_stretch_0       the mix at ratio 0: every data frame decrypts or matches in
                                            clear, in order per LLID, every host frame whole and in
                                            order, every IV lead within the bound, no IV time repeated,
                                            keys in activation order, a queue under two keys, GATEs,
                                            discovery GATEs and REGISTERs on the line, and the runs that
                                            passed waiting frames
test_olt_crypt_mix.test_mix_stretch_fec     the same at 32/223
test_olt_crypt_mix.test_mix_stretch_8       the same at 8/1
test_olt_crypt_mix.test_mix_stretch_16      the same at 16/1
test_olt_crypt_mix.                         a discovery GATE and a GATE for each of 64 links in one run
test_gate_burst_ahead_of_data               ahead of waiting 2,000-byte frames at ratio 0: every frame
                                            decrypts, every IV lead within the bound, the run lasts at
                                            least the bound
==========================================  =============================================================

Run the module with ``python3 dv/run_suite.py --variant olt --seed 7 --only
'^(test_olt_crypt_mix)$' --jobs 4``. The module was run at seeds 1, 2 and 7
on the simulator and at seed 7 under Verilator, on release 1.2.2 and on the
design with the announcement rules of the gep_dss page. A case simulates
about 75,000 to 155,000 clocks and takes about 40 to 60 seconds on the
simulator with four cases at a time. Note that at 8/1 the model gives 906 TQ, one more than
the page's formula, because it counts 518 + E clocks from the announcement
to the DA where the page counts 517 + E.

==========================================  ========  ==========================  ====================
case                                        bound     release 1.2.2, seed 7       with the mend, seeds
                                                                                  7, 1 and 2
==========================================  ========  ==========================  ====================
test_mix_stretch_0                          104 TQ    failed, lead 126 TQ         passed, 6, 6, 7 TQ
test_mix_stretch_fec                        118 TQ    failed, lead 122 TQ         passed, 19, 20, 20 TQ
test_mix_stretch_8                          906 TQ    failed, lead 1,709 TQ       passed, 743, 790,
                                                                                  797 TQ
test_mix_stretch_16                         1,707 TQ  failed, lead 4,468 TQ,      passed, 1,573, 1,454,
                                                      a_departure_bound fired     1,560 TQ
                                                      three times
test_gate_burst_ahead_of_data               104 TQ    failed, lead 334 TQ         passed, 6 TQ each
==========================================  ========  ==========================  ====================

The leads are the largest IV leads of each run. Verilator gave the same
figures at seed 7 on both designs, except that on release 1.2.2 the first
failure of a_departure_bound ended the run at 16/1. At seeds 1 and 2 release
1.2.2 failed every case but ``test_mix_stretch_0`` at seed 1, whose largest
lead was 103 TQ, so that case passes there as a regression case. At seed 1
a_departure_bound also fired at 8/1, with a lead of 2,130 TQ. The burst case
gives 334 TQ at every seed on release 1.2.2, more than the 260 TQ that its
gep_crypt page gave as the longest delay in the OLT at a gap stretch of 0.

Every case reached its situation on both designs. With the mend at seed 7
the mix cases counted 88, 89, 22 and 10 runs with an MPCPDU and 8, 8, 7 and
6 with a host frame ahead of a waiting frame, and checked 165, 120, 25 and 9
encrypted frames. The burst case put 66 MPCPDUs over 1,654 clocks ahead of a
waiting frame on both designs and checked 18 encrypted frames. With
the allocator left off, in a run outside the suite, the mix case at ratio 0
and the burst case failed their checks of the competition.

Running the tests
-----------------

Run one module from the repository root, for example::

  python3 dv/run_cocotb.py --top gep_olt --module test_olt_crypt --testdir dv/tests/top \
      --build build/crypt --seed 7 -f rtl/olt.f -f rtl/macros.f -G LLIDS=64

The tests that need registered links register several ONUs in each discovery
window, so 16 links take about as long as one, about 75,000 clocks after
reset.

Test plan
---------

================================== =============================================================
test                               what it checks
================================== =============================================================
test_olt_crypt.                    three unicast LLIDs and broadcast encrypted, one LLID clear:
test_capture_decrypts              every frame decrypts to the frame sent, clear frames exact,
                                   tshark on the capture, no frame blanked
test_olt_crypt.                    16 LLIDs and broadcast switched twice under traffic: keys in
test_key_switch_16_links           order on the line, every frame announced after a switch's
                                   answer under the new key, no IV time repeated, the way back
                                   to an activated slot refused
test_olt_crypt.                    first AXI beat to XGMII Start on empty encrypted broadcast and
test_latency_encrypted             unicast queues, at most 24 clocks
test_olt_crypt.                    130 back-to-back minimum, odd-length and maximum frames sent
test_line_rate_encrypted           to the broadcast queue in clear, then the same sizes
                                   encrypted, each without the gap stretch and at 32/223:
                                   every frame exact, and every frame's length and gap on the
                                   line exactly as the gap rule gives
test_olt_crypt.                    time loaded 2,500 TQ before the wrap, IV times on both sides
test_time_wrap_encrypted           of it under one key, no repeat and no expiry
test_olt_crypt.                    every refused case of the error table, with no effect on the
test_refused_accesses              key state or on the frames, time load refused while a queue
                                   is enabled and accepted after the disable
test_olt_crypt.test_expired_key    frames blanked after the lifetime, CNT_CRYPT_BLANKED, one
                                   CRYPT_EXPIRED event, IRQ_STATUS bit 16, encryption again
                                   after a switch to a fresh key
test_olt_crypt.                    ten idle queues expired by the sweep within its bound, eight
test_sweep_expires_idle            events in the FIFO and two counted in CRYPT_EXP_LOST
test_olt_crypt.                    frames announced after a disable leave in clear, none
test_disable_mid_traffic           encrypted after the first clear one
test_olt_crypt.                    a retired LLID loses its key state, its next owner starts in
test_retire_and_reuse              clear and installs its own key
test_olt_crypt.                    core reset in mid-frame, PSLVERR in the first cycle after it,
test_core_reset_mid_frame          every key state zero, enable refused until a key is written
test_onu_crypt.                    both keys of both classes decrypted, CRYPT_ONU_LAST and the
test_onu_decrypt_and_last_index    interrupt on each new index, 0xD5 in bytes 4 and 5
test_onu_crypt.test_onu_discards   disabled key, reserved code and wrong key deliver no good
                                   frame, CNT_CRYPT_DISCARD and CNT_MAC_RX_FCS_ERR
test_onu_crypt.                    decryption off with any bytes 4 and 5 before and after
test_onu_decrypt_off               registration: frames delivered unaltered, nothing discarded
test_onu_crypt.                    deregistration clears both unicast key enables and keeps the
test_onu_dereg_clears_unicast      broadcast ones
test_onu_crypt.                    78 back-to-back minimum, odd-length and maximum frames injected
test_onu_decrypt_line_rate         in clear with decryption off, then encrypted with it on:
                                   every frame delivered exact, egress spacing equal to the
                                   spacing at the receive pins, and each frame's first and last
                                   egress beat as many clocks after its Start as with
                                   decryption off
test_e2e_crypt.                    OLT and two ONUs through the fiber, the OLT switches twice
test_e2e_key_switch                under traffic, the ONU's software reloads the old slot after
                                   CRYPT_ONU_LAST changes, every frame delivered in order
test_olt_crypt_stretch.            one keyed link, allocator off, gap ratio 2,640/165. Three
test_host_in_stretched_gap         2,000-byte frames are offered back to back, and a 2,000-byte
                                   host frame is sent with TXQ_SEND 300 clocks after the first
                                   frame ends, inside its gap. The line must carry data, data,
                                   host, data, every data frame must decrypt, and every IV time
                                   must lie within 1,707 TQ of its DA
test_olt_crypt_stretch.            three links polled by the allocator with LEAD_TQ at 2,600,
test_gates_in_stretched_gaps       gap ratio 16/1, nine frames of 64 to 2,000 bytes to the keyed
                                   link and 2,000-byte host frames throughout. Every frame
                                   decrypts within 1,707 TQ, and at least three GATEs and two
                                   host frames leave between two frames of the backlogged queue
test_olt_crypt_stretch.            as above with the reset lead, 72 frames and host frames of
test_control_frames_fec_ratio      60 to 2,000 bytes, at 32/223: every frame decrypts within
                                   118 TQ, at least four GATEs and two host frames leave between
                                   two frames of the backlogged queue
test_olt_crypt_stretch.            the same without the stretch, within 104 TQ
test_control_frames_unstretched
test_olt_crypt_stretch.            one keyed link at 16/1. A host frame is sent while a lone
test_frame_behind_held_host        data frame is on the line, and a second data frame is offered
                                   100 clocks after the first one ends, while the host frame
                                   waits out the stretched gap. The second frame must enter at
                                   least 1,000 clocks before the host frame's Start, and both
                                   data frames must decrypt within 1,707 TQ, with the host frame
                                   between them
================================== =============================================================

In these tests a data frame counts as backlogged when its first ingress beat
came at least 32 clocks before the frame ahead of it ended on the line. Its
announcement was then made before that frame's last beat left gep_dss, so a
GATE or host frame that leaves between the two has passed an announced frame.
Each test logs how many encrypted frames it checked, the longest IV lead and
how many control frames passed announced frames, and every host frame must
leave whole, in TXQ_SEND order and with its LLID.

Run the module with ``python3 dv/run_suite.py --variant olt --seed 7 --only
'^(test_olt_crypt_stretch)$' --jobs 4``. On the present RTL every case passed
at seeds 1, 2 and 7 on the simulator and at seed 7 under Verilator, and
``test_host_in_stretched_gap`` also passed at 512 LLIDs (``-G LLIDS=512``) at
seed 7. The figures at seed 7 were as follows.

===============================  =========  ==========  =========  ==================
case                             encrypted  longest     bound      wall time,
                                 frames     IV lead                simulator
===============================  =========  ==========  =========  ==================
test_host_in_stretched_gap       3          1,607 TQ    1,707 TQ   16 s
test_gates_in_stretched_gaps     9          1,700 TQ    1,707 TQ   51 s
test_control_frames_fec_ratio    72         111 TQ      118 TQ     29 s
test_control_frames_unstretched  72         97 TQ       104 TQ     35 s
test_frame_behind_held_host      2          1,607 TQ    1,707 TQ   16 s
===============================  =========  ==========  =========  ==================

In the run at 16/1, 5 host frames and 15 GATEs left between 8 pairs of
backlogged frames. At 32/223 it was 5 host frames and 63 GATEs between 71
pairs, and without the stretch 5 host frames and 56 GATEs between 71 pairs.

Frames that wait after their announcement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test_olt_crypt_passed`` keys one registered link and turns the allocator
off, except in its last case. Each case sets up one way in which an announced
data frame can wait, and checks at the pins that every data frame of the link
leaves whole and encrypted, decrypts under the model with the key that the
test's own commands made active at its IV time, leaves in the order it was
offered, and has its IV time within ``longest_delay_tq`` of the case's gap
ratio. Host frames must leave whole and in TXQ_SEND order. An assertion that
fires fails the run, so a_departure_bound of gep_crypt is checked as well.

Each case also checks that it reached its situation, and logs the clocks that
show it, so it cannot pass without it. In the table, P is a 2,000-byte data
frame of the link and H a 2,000-byte host frame.

========================================  ======================================================
case                                      situation
========================================  ======================================================
test_frame_announced_while_host_waits     at 16/1, H is queued while P is sent, so it is
                                          selected at P's end and waits out P's gap. The first
                                          beat of a 2,000-byte frame D to the empty queue is
                                          driven 3 clocks after P's eof handshake, which is
                                          placed 13 clocks before P's Terminate at the pins
                                          (gep_mac page). D's first beat must come before H's
                                          sof, and the line must carry P, H, D
test_short_frames_read_ahead              at 16/1, H waits behind P and a 1,000-byte host frame
                                          is queued behind H. Two 60-byte frames D1 and D2 enter
                                          the ingress once H is on the line. Both must be in the
                                          buffer before H's eof, and the line must carry P, H,
                                          the second host frame, D1, D2
test_retirement_while_frame_waits         at 16/1, a 60-byte frame D enters while P is sent and
                                          waits behind H. A DEREG of the link is written once H
                                          has started. D must have entered before the DEREG and
                                          leave after it, behind H and the deregistering
                                          REGISTER, and the key state must read zero once the
                                          link entry shows the queue step done
test_host_pause_before_first_words        without the stretch, the host drives the first beat of
                                          a 1,000-byte frame and holds ``s_axis_tvalid`` low for
                                          10,500 clocks, more than 2,048 TQ, before the rest.
                                          The pause is measured at the pins
test_late_gate_ahead_of_frame             at 16/1, with polling on and LEAD_TQ at its reset
                                          value, five 2,000-byte frames are offered at once.
                                          Every GATE_LATE interrupt is taken from ``irq`` with
                                          only that bit enabled. At least two boundaries between
                                          frames of the backlog must have a discard and no
                                          frame sent between them
========================================  ======================================================

The reset lead covers a 2,000-byte frame at 32/223 only (timeline page, Lead
and deadline), so at 16/1 a GATE that waits behind a frame and its gap goes
late. That is how the last case discards GATEs at the top level.

Note that the pins do not show whether gep_dss has requested D2 while H is
sent, so the second case checks only that both frames are in the buffer by
then.

The pages promise that a frame of a retiring link leaves encrypted under the
link's old key. A frame keeps the key state of its last announcement, and
gep_mpcp retires the queue in gep_crypt only after gep_dsq reports it
flushed, which is after gep_dss has taken every beat of every frame read from
it (gep_crypt page, Retirement, and gep_dsq page, Opening and closing
queues). The retirement case therefore fails if D leaves in clear, leaves
blanked or never leaves.

Run the module with::

  python3 dv/run_suite.py --variant olt --seed 7 --only '^(test_olt_crypt_passed)$' --jobs 3

The module was run at seed 7 on release 1.2.2 and on the present RTL, in the
simulator and under Verilator, with the same outcome on both. The leads are
those of the frames that waited, and the times are wall seconds in the
simulator with three cases at a time.

=====================================  ==================================  ==================  ====
case                                   release 1.2.2                       present RTL         time
=====================================  ==================================  ==================  ====
test_frame_announced_while_host_waits  failed, lead 3,310 TQ,              passed, 1,607 TQ    17 s
                                       a_departure_bound fired
test_short_frames_read_ahead           failed, leads 2,558 and 2,609 TQ,   passed, 807 and     18 s
                                       a_departure_bound fired             54 TQ
test_retirement_while_frame_waits      failed, lead 3,367 TQ,              passed, 56 TQ       17 s
                                       a_departure_bound fired
test_host_pause_before_first_words     failed, lead 2,103 TQ against       passed, 3 TQ        13 s
                                       104 TQ, a_departure_bound fired
test_late_gate_ahead_of_frame          passed, 1,609 TQ at most            passed, 1,609 TQ    17 s
                                                                           at most
=====================================  ==================================  ==================  ====

On release 1.2.2 the retirement case's D still left encrypted under the old
key, because gep_crypt had copied the key at its only announcement, but the
link entry showed the queue step done 150 clocks after the DEREG, while D
still had 8,600 clocks to wait. On the present RTL the queue step was seen
done 447 clocks after D's Start. In the late-GATE case 22 GATEs were
discarded and none was sent, and 3 of the 4 boundaries had a discard ahead
of an announced frame. The situation checks of the first three cases were
also shown to fail in runs outside the suite, with D driven 9,000 clocks
after P's eof, with D1 and D2 offered 600 clocks into H, and with the DEREG
written after D had started.

Cover points
------------

The encryption tests count these cover points through ``cover()``, and
``make coverage`` reads them with those of the other verification pages.

==================================  ===============================  ===========================================
cover point                         test                             condition
==================================  ===============================  ===========================================
``crypt_olt_decrypts``              test_capture_decrypts            an encrypted frame of the capture decrypted
``crypt_olt_switch_seen``           test_key_switch_16_links         three key indices seen across the switches
``crypt_olt_latency``               test_latency_encrypted           broadcast and unicast latency measured
``crypt_olt_line_rate``             test_line_rate_encrypted         every frame spaced by the gap rule
``crypt_olt_iv_wrap``               test_time_wrap_encrypted         IV times before and after the 2^32 wrap
``crypt_olt_active_write_refused``  test_refused_accesses            write to the active key refused
``crypt_olt_time_load_refused``     test_refused_accesses            time load refused while encrypted
``crypt_olt_blanked``               test_expired_key                 a frame blanked for an expired key
``crypt_olt_sweep_expiry``          test_sweep_expires_idle          the sweep filled the expiry FIFO
``crypt_olt_disable_mid_traffic``   test_disable_mid_traffic         clear frames followed encrypted ones
``crypt_olt_retired_zeroed``        test_retire_and_reuse            key state of a retired LLID zero
``crypt_olt_llid_reused``           test_retire_and_reuse            the retired LLID given to a new ONU
``crypt_olt_reset_first_access``    test_core_reset_mid_frame        access in the first cycle after reset
``crypt_onu_decrypt_off``           test_onu_decrypt_off             bytes 4 and 5 passed with decryption off
``crypt_onu_discards``              test_onu_discards                disabled key and reserved code discarded
``crypt_onu_decrypt_both_classes``  test_onu_decrypt_and_last_index  unicast and broadcast frames decrypted
``crypt_onu_dereg_clears``          test_onu_dereg_clears_unicast    deregistration cleared the unicast keys
``crypt_onu_line_rate``             test_onu_decrypt_line_rate       decrypted frames spaced as clear ones
``crypt_olt_host_in_gap``           test_host_in_stretched_gap       the host frame passed an announced frame
``crypt_olt_gate_in_gap``           test_gates_in_stretched_gaps     a GATE passed an announced frame at 16/1
``crypt_olt_control_fec``           test_control_frames_fec_ratio    GATEs and host frames passed at 32/223
``crypt_olt_control_no_stretch``    test_control_frames_unstretched  GATEs and host frames passed unstretched
``crypt_olt_behind_held_host``      test_frame_behind_held_host      both data frames checked
==================================  ===============================  ===========================================

Cover points not reached
------------------------

None.

Results
-------

All 16 tests passed at seed 7 on the simulator and on Verilator, with every
assertion on, on the integration before gep_crypt's fixed latency grew from
4 to 7 clocks. On the final RTL the OLT and ONU encryption tests and the
end-to-end test were run again at seed 7 on the simulator, and all passed.
The downstream latency with encryption on is 22 clocks for both the
broadcast queue and the unicast queues, against the target of 24. The
end-to-end test first failed on the final RTL because it began to watch the
OLT's line in the middle of a frame, and it now watches from the reset on.
After the engines began to take their first round key in the clock of the
issue, every encryption test (the unit and top-level tests of both builds and
the end-to-end test) passed again at seed 7 on the simulator and under
Verilator.

At seed 1 two OLT unit tests then failed, both in the RTL. In
``test_crypt_olt_cut_frames`` a frame to LLID 1 was cut after 16 bytes, its
blocks beyond the cut were stopped, and the next frame's block 0 took a
freed engine in the clock after the ending word entered the transmit path,
4 clocks before the next Start. The block then reached the XOR stage a clock
late, because a finished block was usable only in the clock after its bank
write, 12 clocks after its issue, where the schedule allows 11. The bank now
passes a block to the XOR stage in the clock of its write. In
``test_crypt_olt_commands_meet_traffic`` an announcement found the key of
queue 2 expired and blanked its frame, a switch of the queue ran in the
table pipeline before the check of that find, and the check then saw the
new key, so no event and no interrupt followed. A switch, disable or
retirement now reports such a find itself. The bound on the interrupt of a
find at an announcement (FIND_IRQ_TQ) was added to the gep_crypt page, and
the bench allows it.

With both fixes, ``test_crypt_olt`` and ``test_crypt_onu`` passed whole at
seeds 1, 2, 3 and 7 on the simulator, except
``test_crypt_olt.test_cancel_announcement`` at seed 3 (known issues), and
both passed at seed 7 under Verilator. ``test_olt_crypt`` passed at seed 7
on the simulator, and the proof of the announcement tables passed at its
depths. Of the four mutant rows of ``gep_crypt``, rows 38, 40 and 41 were
killed, and row 39 survived as before and was proved equivalent again.
``test_onu_crypt`` and the end-to-end test passed at seed 7 on the simulator.

The longest cases are the end-to-end test (about 100,000 clocks, most of
them before the first registration) and the tests that register links
(about 80,000 clocks).

The cancellation failure at seed 3 was in the bench. Its last cancel was
still planned four clocks ahead when the old drain ended the test, and the
RTL had not yet seen it. With the drain fixed, the test passed at seed 3 on
the RTL of that time, before the page fixed its open outcomes.

The runs below were made on the RTL with the guaranteed sweep slot and on
the page that fixes the open outcomes and gives the table pipeline. You run
a unit module with ``python3 dv/run_suite.py --variant olt --seed 7 --jobs 2
--only test_crypt_olt`` (``--variant onu`` and ``test_crypt_onu`` for the ONU),
adding ``--sim verilator`` for Verilator, and a single top-level case with
``dv/run_cocotb.py`` as shown under Running the tests, adding ``--testcase``.

==============================================  ==========  =========  ================
test                                            simulator   seeds      result
==============================================  ==========  =========  ================
``test_crypt_olt``, 16 cases                    simulator   1, 2, 3,   16 passed each
                                                            7
``test_crypt_olt``, 16 cases                    Verilator   7          16 passed
``test_crypt_onu``, 10 cases                    simulator   1, 2, 3,   10 passed each
                                                            7
``test_crypt_onu``, 10 cases                    Verilator   7          10 passed
``test_olt_crypt.test_line_rate_encrypted``     simulator   1, 2, 3,   passed each
                                                            7
``test_olt_crypt.test_line_rate_encrypted``     Verilator   7          passed
``test_onu_crypt.test_onu_decrypt_line_rate``   simulator   1, 2, 3,   passed each
                                                            7
``test_onu_crypt.test_onu_decrypt_line_rate``   Verilator   7          passed
==============================================  ==========  =========  ================

At every seed all 130 encrypted frames at the OLT left with the lengths and
gaps of the clear run, 129 of the gaps at the minimum of three idle words,
in 11,992 clocks for either run. At the ONU every one of the 78 frames
reached the egress 30 clocks after its Start word with decryption on and
off. At seed 7 ``test_cancel_announcement`` cancelled 146 announcements,
43 of them held for their TQ and 32 of those in the clock of their take,
among 324 frames. In its first form, which passed on the RTL before the
guaranteed sweep slot as well, ``test_crypt_olt_sweep_under_load`` made 326
key writes back to back with 133 frames announced, and every access was
answered within 10 clocks.

Each new timing check was also shown to fail, in runs outside the suite at
seed 7. At the OLT, an expected gap one idle word longer for one frame, and
a pause of the AXI ingress in the encrypted run, both failed the spacing
check. At the ONU, an expected delay one clock longer for one frame, a first
egress beat recorded one clock late for one frame, and ``m_axis_tready``
held low for one clock at three points between frames of the decrypted run
all failed. In the unit
bench, a model in which the cancel from phase 4 loses, a model that applies
an access after the announcement of the clock before, and a sweep bound of
120 TQ in place of 236 each failed their tests.

The sweep test was then given the load described under Sweep under load,
and the OLT line-rate test the exact gap rule. They were run as follows, on
the RTL with the guaranteed sweep slot unless the table says otherwise. The
RTL before that slot was run from a scratch copy of that revision's rtl/
outside the repository tree, with the same testbench.

====================================================  ===============  ==========  =========  ================
test                                                  RTL              simulator   seeds      result
====================================================  ===============  ==========  =========  ================
``test_crypt_olt``, 16 cases                          current          simulator   1, 2, 3,   16 passed each
                                                                                   7
``test_crypt_olt``, 16 cases                          current          Verilator   7          16 passed
``test_crypt_olt.test_crypt_olt_sweep_under_load``    before the slot  simulator   1, 2, 3,   failed each
                                                                                   7
``test_crypt_olt.test_crypt_olt_sweep_under_load``    before the slot  Verilator   7          failed
``test_olt_crypt.test_line_rate_encrypted``           current          simulator   1, 7       passed each
====================================================  ===============  ==========  =========  ================

At every seed the sweep test kept the load for 2,738 clocks, 2.5 sweep
periods of 1,088 clocks. It made 225 key writes, 268 retirements and 522
announcements in 547 TQ, 391 of them empty reads. The slowest access was
answered in 19 clocks, and the last of the 13 interrupts came 192 TQ after
the last key reached its lifetime, against the bound of 236 TQ. On the RTL
before the slot the test failed at every seed on both simulators. No
interrupt came while the load lasted, every one of the 13 expiries missed
its bound (the first at TQ 0x121f), and by the end of the test 4 interrupts
had come for 13 expiries. CRYPT_EXP_LOST read 0 where the model gave 5, and
the key states read back showed the expired flag clear.

The line-rate test passed at seeds 1 and 7. In each of the four runs all 130
frames left with the lengths and gaps of the gap rule. Without the stretch
129 gaps were at three idle words and a run took 11,992 clocks. At 32/223
every gap was stretched, with 1,945 idle words in all, and a run took
13,550 clocks. Clear and encrypted runs gave the same figures.

The exact gap check was shown to fail in a run outside the suite at seed 7,
with the expected gaps computed for 32/224 while the MAC ran at 32/223. In
both the clear and the encrypted run 53 of the 130 frames then differed, the
first being frame 17 with 6 idle words before it where 5 were expected.
