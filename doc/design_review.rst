Design review
=============

The architecture was reviewed against the requirements before design work
began, by reviewers with no part in it, and a second review of the plan
followed. Each row below gives a failing case that held for the plan, its
severity, the fix, and the test or run that covers it. A row stays open until
that test exists and passes. The tests are named as module and test.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 12 30 13

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - LLID 5 is in service with no successor when LLID 9 is appended behind
       it. The write-back of 5's service state at the end of its visit
       rewrites the whole word, the link to 9 is lost, and 9 is never served
       again. A software write to 5's rate is undone the same way.
     - Hang of one LLID
     - The scheduler keeps links, service state and shaping parameters in
       three tables, each with one writer.
     - ``test_dss.test_dss_r1_append_during_service``, and the list and
       service pipeline proofs of ``formal/dss`` (``make formal``)
   * - R2
     - With one registered ONU, visits tens of cycles apart grant the same
       report again and again until the window ring fills. The ONU's grant
       list overflows and the link is deregistered.
     - Link lost
     - One outstanding window per LLID, a run-ahead limit on the timeline, and
       an ONU that advertises and holds at least four pending grants.
     - ``test_dba.test_r2_run_ahead_and_one_window``, ``test_review.test_r2_one_outstanding``
   * - R3
     - The REGISTER_ACK window is placed before the ONU's RTT is known, and the
       receive filter discards the REGISTER_ACK because the LLID is not yet
       registered. No ONU at a real distance registers.
     - Discovery hangs
     - RTT is measured on REGISTER_REQ and written to the timeline before the
       allocator hears of the registration, and the LLID is enabled for the
       filter when it is assigned.
     - ``test_mpcp_olt.test_registration_sequence_r3``, ``test_registration.test_register_ack_window``
   * - R4
     - A timed-out LLID is returned to the free ring while it is still polled,
       still has windows in the ring and frames in the buffer. A new ONU gets
       it, inherits the old report and frames, and later LLIDs drop out of the
       polling list.
     - Data to the wrong ONU
     - A retirement sequence (unlink, queue flush, scheduler drop) runs before
       the LLID is freed, and the generation carried by windows and reports
       makes stale entries count as empty.
     - ``test_mpcp_olt.test_retirement_r4_and_ring_exhaustion``, ``test_dsq.test_dsq_close_while_busy``, ``test_dss.test_dss_r4_flushed_llid``, ``test_review.test_r4_new_owner_clean``
   * - R5
     - MPCPDUs leave at any phase of a TQ, so the measured RTT spreads over
       2.4 TQ.
     - Target missed
     - Every MPCPDU leaves with its destination address at phase 0, the ONU
       loads phase 0 when it adopts a timestamp, and the OLT measures RTT in
       clocks and rounds.
     - ``test_mpcp_olt.test_rtt_rounding_r5``, ``test_registration.test_rtt_phases``
   * - R6
     - A core reset alone splices a half frame on ingress onto the next one,
       leaves a cut egress frame without TLAST, and stalls APB for the whole
       initialization.
     - Data corruption
     - Ingress discards to the first TLAST, egress starts with a null errored
       beat, and the bridge answers PSLVERR at once while the core is not
       ready.
     - ``test_dsq.test_dsq_reset_mid_frame``, ``test_olt_reset.test_core_reset_mid_traffic``, ``test_olt_reset.test_apb_reset_mid_access``, ``test_onu_top.test_core_reset_mid_traffic``
   * - R7
     - A stored time left for over 2^31 TQ reads as negative, and an idle LLID
       or the timeline's next free time waits tens of seconds.
     - Subscriber blocked
     - A refresh sweep restamps idle LLIDs, and the timeline pulls its next
       free time up to the local time.
     - ``test_dss.test_dss_r7_sweep``, ``test_usched.test_r7_pull_up``, ``test_review.test_r7_aged_times``
   * - R8
     - The shaper's wait and the ONU's fit test need a divide.
     - Timing
     - A programmed inverse rate and a programmed fixed-point stretch factor,
       one multiply each.
     - ``test_dss.test_dss_r8_calendar_wait``, ``test_orpt.packing_and_priority``
   * - R9
     - A GATE that waits the worst case finishes leaving the OLT exactly at
       the ONU's start time, so the ONU cannot act on it.
     - Window missed
     - The deadline leaves a programmed ONU processing allowance, and the
       lead covers the MPCP queue, a maximum frame and phase alignment, all
       with the FEC stretch.
     - ``test_usched.test_r9_deadline_lead``, ``test_review.test_r9_gate_deadlines``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 12 30 13

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - LLID 5 is retired while its frame is being sent from the second of six
       cells. The whole chain is spliced onto the free list, and the reader
       frees each cell a second time as it passes. Two later frames share a
       cell.
     - Data to the wrong ONU
     - The queue refuses new frames at once, and its chain is spliced only
       when neither the ingress nor the reader is inside a frame of it.
     - ``test_dsq.test_dsq_close_while_busy``
   * - S2
     - A link reports one queue set holding its whole 64 KiB backlog. No
       reported total fits a 488 TQ allowance, so the link gets only its
       REPORT slot, cycle after cycle.
     - Link starved
     - When no reported total fits, the allowance itself is granted once it
       covers at least one maximum frame.
     - ``test_dba.test_case2_backlog_gets_allowance``, ``test_review.test_case2_deep_queue``
   * - S3
     - A deregistered ONU is not told, keeps receiving GATEs for its old LLID,
       and collides with the next ONU given that LLID.
     - Data to the wrong ONU
     - A deregistering REGISTER is sent on every deregistration, the LLID is
       held off the free ring for longer than the ONU's MPCP timeout, and only
       unicast MPCPDUs restart that timeout.
     - ``test_mpcp_onu.test_onu_deregistration_case3``, ``test_onu_top.test_deregistering_register``, ``test_onu_top.test_mpcp_timeout_case3``, ``test_review.test_case3_dereg_quarantine``
   * - S4
     - The ONU sends data while the OLT receiver is still locking, so the
       head of every burst is lost. Whether the GATE length includes the
       guards was not stated.
     - Data loss
     - The GATE length includes laser-on, sync and laser-off. The ONU sends
       idle for laser-on plus sync before its frames and stops laser-off
       before the end. The receiver model has a lock time.
     - ``test_usched.test_case4_gate_length_and_rtt``, ``test_ogate.grant_order_and_timing``, ``test_review.test_case4_lock_time``
   * - S5
     - A host paused by XOFF is never released after a core reset, because
       flow control is signalled only by events.
     - Link stalled
     - Every queue open at registration sends an XON event.
     - ``test_dsq.test_dsq_open_sends_xon``, ``test_olt_reset.test_xon_after_core_reset``

Downstream encryption
---------------------

The encryption added after the release was reviewed in the same way, against
the requirements and the whole plan.

.. list-table::
   :header-rows: 1
   :widths: 5 40 12 30 13

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - LLID 9 is enabled with ONU A's key. A registers again under a new LLID,
       9 times out and is retired, and ONU B is given 9. B's first frames
       leave under A's key, readable by A and discarded by B, and B's key
       cannot be installed because the active slot refuses writes.
     - Traffic leaks between subscribers
     - gep_crypt is a step of retirement. It disables the queue, zeroes both
       keys, clears the loaded bits and the expiry, and acknowledges before
       the LLID is freed. The ONU clears its unicast key enables when it
       deregisters.
     - ``test_olt_crypt.test_retire_and_reuse``, ``test_onu_crypt.test_onu_dereg_clears_unicast``
   * - E2
     - A key is activated at T = 10,000. Software then loads 2^32 - 1,000 to
       set up the wrap test, and 11,000 TQ later the IV times of the first
       frames come round again under the same key. The signed age reads
       negative, so the key never expires, and a lifetime of 2^31 never
       expires either.
     - Keystream reuse, silent
     - The age is the unsigned 32-bit difference, the lifetime is at most
       2^31 TQ, the sweep visits every queue well within 2^16 TQ, and a time
       load is refused while any queue is enabled.
     - ``test_olt_crypt.test_refused_accesses``, ``test_olt_crypt.test_time_wrap_encrypted``, ``test_olt_crypt.test_sweep_expires_idle``, ``test_olt_crypt.test_key_switch_16_links``
   * - E3
     - Near the end of key 0's lifetime software switches to slot 1 and
       straight back. The switch restamps the activation time and clears the
       expiry, so key 0 runs a second lifetime and its IV times repeat. A
       disable and enable does the same, and an enable after reset uses the
       all-zero key.
     - Keystream reuse or a public key
     - Each slot has a loaded bit, set by a key write and cleared at
       activation. An enable or switch to a slot that is not loaded is
       refused.
     - ``test_olt_crypt.test_refused_accesses``, ``test_olt_crypt.test_key_switch_16_links``, ``test_olt_crypt.test_expired_key``, ``test_olt_crypt.test_core_reset_mid_frame``
   * - E4
     - An ONU out of reset with no key receives a frame for its LLID with a
       good CRC-8 and 0xD5 or 0x00 in byte 5. The reference rule passes the
       byte up unaltered, but the plan read it as key 1 or the reserved code
       and discarded the frame, so an ONU might never register.
     - Interoperability rule broken
     - A decryption enable, clear at reset. While it is clear, bytes 4 and 5
       pass unaltered and the test suite's receive cases run unchanged.
     - ``test_onu_crypt.test_onu_decrypt_off``, ``test_framing.test_rx_preamble_code_off``, ``test_onu_framing.test_onu_sld_parsing``, ``test_onu_framing.test_onu_llid_parsing``, ``test_onu_framing.test_onu_crc8_checking``
   * - E5
     - Three AES rounds in series take 4 to 6.6 ns against the 3.2 ns clock,
       and with one round a clock the first keystream block comes about 13
       cycles after the announcement, which the 24-cycle latency budget did
       not carry.
     - Clock or latency target missed
     - Three interleaved engines of one round a clock. The round unit is
       synthesized alone first, and the 13 cycles are in the latency budget
       of the specification.
     - ``make synth UNIT=crypt_round``, ``test_olt_crypt.test_latency_encrypted``

Dual-rate upstream
------------------

The dual-rate upstream was reviewed in the same way, against the requirements
and the whole plan. The last column names the tests that cover each row now
that the RTL implements it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 12 30 13

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - The 1 Gb/s PCS holds a whole FEC codeword (about 2.04 us) and the
       10 Gb/s PCS about 0.2 us. With RTT taken at the MAC, a 1 Gb/s window
       placed after a 10 Gb/s one turns its laser on about 1.3 us before the
       10 Gb/s ONU's last bit arrives, and one strobe lead is late for every
       1 Gb/s burst or early into the previous 10 Gb/s one.
     - Frames lost every cycle
     - A receive delay D per rate from the optical receiver to gep_rs, taken
       off the arrival before RTT, so that RTT and every window time are in
       fiber time. A strobe lead per rate, the receive select at each window's
       start plus its D, a gap of the difference of the D values rounded up
       to whole TQ where the earlier window's D is larger, and each window's
       D added in gep_usmon.
     - Unit tests ``test_usched.test_rate_change_gap``, the receive-select and
       strobe cases of ``test_usched``, ``test_usmon.test_rate_outcomes`` and
       ``test_mpcp_olt.test_rtt_both_rates``, and at the top level
       ``test_dualrate.test_register_and_traffic``, which registers and
       carries traffic of both rates in adjacent windows at the smallest
       guards, and ``test_dualrate_paths.test_unequal_strobe_leads``
   * - D2
     - A fiber RTT of 999.85 TQ puts the DA on the GMII 7.2 ns after its
       arrival, and the crossing takes its extra clock, so with the nominal
       delay the OLT measures 1,001 TQ, an error of 1.15 TQ.
     - Target missed (RTT within 1 TQ)
     - The reset value of the 1 Gb/s D is the nominal latency plus 2 clocks
       (653 clocks), which leaves at most 0.8 TQ with every term stated. The
       RTT test moves the fiber length in steps under 8 ns at two GMII clock
       phases.
     - ``test_mpcp_olt.test_rtt_both_rates`` at the reset D with a phase
       borrow, and at the top level ``test_dualrate_rtt.test_rtt_sweep_early_phase``
       and ``test_dualrate_rtt.test_rtt_sweep_late_phase``, which move the
       fiber RTT in steps of one clock (3.2 ns) at 0, 10 and 20 km, and
       ``test_dualrate_paths.test_rtt_1g_steps_early_phase`` and
       ``test_dualrate_paths.test_rtt_1g_steps_late_phase``, which check each
       step at 0 and 2 km against the bounds of the receive-path terms
   * - D3
     - With both discovery rates enabled and the 1 Gb/s window first, the
       ONU build answers the 1 Gb/s window at 10 Gb/s. Its REGISTER_REQ is
       lost, it waits through the 10 Gb/s window for a REGISTER that never
       comes, and in the field it destroys the 1 Gb/s REGISTER_REQs it
       overlaps. It also sent no capability bits for the rate check.
     - Registration fails
     - The ONU answers only a discovery GATE with the 10 Gb/s window-open bit
       and sends 0x0022 (10 Gb/s capability and attempt bits). The end-to-end
       test runs with both discovery rates enabled.
     - ``test_mpcp_onu.test_onu_discovery_rates``, and
       ``test_end_to_end.test_end_to_end_both_rates``, which opens the
       1 Gb/s discovery window first and checks that the ONU build never
       answers it, registers at 10 Gb/s and carries traffic both ways
   * - D4
     - The receiver routes each burst to the PCS of its window's rate, so a
       10 Gb/s burst in a 1 Gb/s window reaches a PCS that cannot lock, and
       no frame start appears on either path. A count of wrong-rate frame
       starts could never fire.
     - Diagnostic that never fires
     - No such count. A burst at the wrong rate is seen nowhere and its
       window closes missing.
     - ``test_dualrate.test_receive_faults``

Encryption announcements
------------------------

The rule that bounds the time from a data frame's encryption announcement to
its departure was reviewed in the same way, against the requirements and the
whole plan, before its RTL was written. The plan cancelled an announcement
when a control frame was selected ahead of its frame and announced the frame
again before its selection. The rows give what the review found in that plan.

.. list-table::
   :header-rows: 1
   :widths: 5 40 12 30 13

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - At a gap stretch of 16, a 2,000-byte host frame is selected at the end
       of a 2,000-byte frame and waits out its stretched gap. A data frame
       announced in that wait is never cancelled, because nothing is selected
       while it is live, and it leaves 3,311 TQ after its IV time.
     - Assertion stop, IV time too old
     - An announcement is cancelled when an MPCPDU or host frame starts,
       that is at its sof handshake with gep_mac, not at its selection.
     - ``test_dss.test_dss_ann_made_while_control_waits``, ``test_olt_crypt_passed.test_frame_announced_while_host_waits``, ``test_olt_crypt_stretch.test_host_in_stretched_gap``, ``formal/dss/ann.sby``
   * - A2
     - gep_dsq sends ``rd_done`` when a frame's last word is read, up to 16
       beats before it leaves. Two 60-byte frames of one queue are read and
       announced while a host frame is sent, and a GATE then wins the
       boundary. The one cancel hits the younger announcement, and the first
       frame leaves on an announcement that the GATE passed.
     - Frames lost at the ONU, assertion stop
     - gep_dss takes no request while a frame that it requested has not been
       selected, so at most one announcement is live.
     - ``test_dss.test_dss_ann_short_frames_done_first``, ``test_olt_crypt_passed.test_short_frames_read_ahead``, ``formal/dss/ann.sby``
   * - A3
     - A GATE discarded as late sends nothing, so after it the MAC may be
       idle. A frame announced again after the discard starts 3 clocks after
       its announcement, one short of what the keystream schedule needs.
     - Assertion stop
     - A data frame is selected only once its announcement is old enough
       for the Start word to reach gep_crypt 5 clocks after it. The discard
       of a late GATE cancels a live announcement as a control frame's start
       does, because the GATEs behind it can be late too and each discard
       takes the selection for its beats.
     - ``test_dss.test_dss_ann_late_gate_discarded``, ``test_dss.test_dss_ann_lead_after_again``, ``test_olt_crypt_passed.test_late_gate_ahead_of_frame``, ``formal/dss/ann.sby``
   * - A4
     - An encrypted link is deregistered while its last frame, already read,
       waits behind a host frame with its announcement cancelled. The queue
       is flushed at once, gep_crypt disables it and zeroes its keys, and the
       frame is announced again and leaves in clear.
     - Plaintext of an encrypted link on the fiber
     - gep_dsq sends ``flushed`` only after the last beat of every frame read
       from the queue has left, and gep_mpcp retires the keys only after
       ``flushed``.
     - ``test_dsq.test_dsq_close_held_frame``, ``test_dsq.test_dsq_close_random_held``, ``test_olt_crypt_passed.test_retirement_while_frame_waits``, ``test_crypt_olt.test_late_cancel_retire``
   * - A5
     - The host sends a frame's first beat and then pauses for 40 us. The
       frame is announced, gep_dsq waits for the writer, and with no control
       traffic nothing cancels the announcement, which ages past the bound.
       This held for the release before the plan as well.
     - Assertion stop, frame lost after 246 us
     - An announcement whose first beat has not come within 16 clocks is
       cancelled and made again once the beat is there.
     - ``test_dss.test_dss_ann_first_beat_timeout``, ``test_olt_crypt_passed.test_host_pause_before_first_words``, ``formal/dss/ann.sby``
   * - A6
     - A cancel can now come after every block of the cancelled frame has
       been written to its bank, and the specification freed a bank only when
       a frame's last word left.
     - Specification gap
     - A cancel frees the context and its bank when it takes effect and
       drops the blocks still in the engines. The frame in progress takes
       every free engine while its bank has room, because in the unit tests
       the context opened by the announcement made again won the engines on
       its deadlines and the frame in progress missed a block.
     - ``test_crypt_olt.test_late_cancel_shortest_lead``, ``test_crypt_olt.test_late_cancel_random_ages``
   * - A7
     - With encryption off, a gap stretch above 16 is allowed, and a clear
       frame behind a 2,000-byte frame leaves more than 2,048 TQ after its
       announcement, so the departure assertion fires on a legal setting.
     - Assertion stop on a legal setting
     - The departure bound is asserted for encrypted frames only.
     - ``test_crypt_olt.test_departure_bound_clear``
