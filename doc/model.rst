MPCP model checks
=================

The registration protocol and the link-table pipeline of gep_mpcp were
model-checked in Murphi before their RTL was written. The models are in
``model/`` and ``make model`` runs them with rumur (``model/run.sh``). They
run outside CI. ``model/run.sh --variants`` also checks that each weakened
variant listed below gives a counterexample, so the properties are known to
be able to fail.

Registration protocol
---------------------

``model/mpcp_reg.m`` has one OLT, two ONUs and two LLIDs, the smallest size
at which two REGISTER_REQs collide in one discovery window and an LLID can
pass from one ONU to the other. Each ONU has its own downstream channel of
two frames, because the downstream is a broadcast, and both ONUs share one
upstream channel of two frames. Any frame in either direction can be lost.

The OLT opens a discovery window, and ONUs that saw its discovery GATE may
answer inside it or back off. One REGISTER_REQ in a window takes the head of
the free ring and a REGISTER goes out. Two collide and both are lost. The OLT
sends unicast GATEs to pending and registered links, and an ONU answers the
first one with REGISTER_ACK and later ones with REPORT. Any enabled link can
be deregistered at any time, which covers the MPCP timeout, ``usmon_dereg``,
drift and software. Deregistration sends the deregistering REGISTER, the
retirement messages from gep_dba and gep_dsq arrive in either order, and the
quarantine then runs before the LLID returns to the ring. An ONU can drop its
own registration (drift), and it times out when no unicast MPCPDU arrives.

Time is a tick that advances the ONU timeout and the quarantine counters. A
tick happens only when no frame is in flight and no timer has expired, which
models propagation that is short against the timeouts and timers that fire
when they are due. The model checks these properties:

.. list-table::
   :header-rows: 1

   * - property
     - meaning
   * - no LLID believed by two ONUs
     - ownership
   * - an ONU's LLID is not enabled for another ONU
     - an old owner never shares an LLID with a new owner at the OLT
   * - every LLID is on the ring exactly once or in use
     - nothing lost or duplicated
   * - assertions in the receive rules
     - a message that a state does not expect is an error
   * - deadlock
     - checked by rumur

With the ONU timeout at one tick and the quarantine at two, the model
explores 5.6 million states in about 45 s on eight threads and finds no
error.

Link pipeline
-------------

``model/mpcp_pipe.m`` is the read-modify-write pipeline cycle by cycle, with
the SRAM returning the old word when a read and a write meet, the source FIFOs
for received MPCPDUs and deregistrations, the round-robin issue left free, a
cycle in which the RS lookup takes the read port, and forwarding from the
write in S3 and the two writes before it. As in the RTL, the forwarding source
is chosen while the event is in S1, from the write that S2 makes in that
cycle, the write port and the write of one cycle earlier, and S2 takes the
entry from the chosen source without comparing LLIDs. Two LLIDs and a one-bit
generation are enough, because an event can only meet events on its own LLID
or on one other. Every event checks in S2 that the forwarded entry equals the
entry that one-at-a-time processing in issue order would give, and a REPORT
that follows a deregistration of its LLID by one cycle must be dropped. Covers
show that REPORTs are both passed and dropped. The model explores 0.3 million
states in about a second.

Findings and decisions
----------------------

Each finding below was a counterexample or a choice the models forced, and
each became a rule of the MPCP interface specification and a directed test in ``dv/tests/mpcp/``.

.. list-table::
   :header-rows: 1

   * - finding
     - rule
     - test
   * - A quarantine no longer than the ONU timeout lets an LLID reach a second
       ONU while the first ONU, which lost its deregistering REGISTER, still
       uses it (variant ``reg_short_quarantine``).
     - QUARANTINE must exceed the ONU's MPCP timeout.
     - ``test_retirement_r4_and_ring_exhaustion`` (OLT),
       ``test_onu_deregistration_case3`` (ONU)
   * - Broadcast MPCPDUs that restart the ONU timeout keep a stale ONU alive
       forever (variant ``reg_broadcast_restarts_timeout``).
     - Only MPCPDUs with the ONU's own LLID restart the timeout.
     - ``test_onu_deregistration_case3``
   * - An ONU answered a discovery window from the GATE of an earlier window
       and then received a second REGISTER.
     - The ONU sends REGISTER_REQ only at ``grant_exec`` of the window and
       ignores a REGISTER unless it waits for one.
     - ``test_onu_short_window_and_nack``, ``test_onu_deregistration_case3``
   * - A deregistering REGISTER for an earlier LLID of a re-registered ONU
       dropped its new registration. This loses a link but breaks no safety
       property, and was found while writing the model.
     - The ONU acts on it only when the port is its current LLID.
     - ``test_onu_deregistration_case3``
   * - Forwarding from fewer than three writes loses the update of an event
       issued one to three cycles earlier (variants ``pipe_forward_2``,
       ``pipe_forward_1``, ``pipe_forward_0``).
     - S2 forwards from S3 and the two writes before it.
     - ``test_back_to_back_events``, ``test_stale_report_after_dereg``

What the models leave out
-------------------------

The protocol model leaves out RTT, drift measurement, the timestamps and the
content of GATE and REPORT, the pending-registration limit and the counters.
The OLT's own timeout is folded into deregistration at any time, so its value
is not checked. One quarantine and one ONU timeout value are checked, not the
general inequality. The pipeline model leaves out the timeout scanner's
timing, retirement and quarantine (a deregistered entry can register again
at once), table access from software, the notification queue and its
back-pressure, and the entry fields other than state and generation.
