# ONU top-level and end-to-end failures

Each case gives the test and seed, the stimulus, the expected behaviour with
its source in the specification, and what the testbench saw. ONU runs use the
default build, the end-to-end run uses the OLT with `LLIDS=64`.

## REPORT carries no queue values

- Test: `test_onu_top.test_reports_and_grants`, seed 7.
- Stimulus: ONU registered as LLID 0x15, then 40 data frames of 60 to 1,514
  bytes on random priorities (no queue above 6,000 bytes), the ingress idle
  for 400 clocks, then GATEs with one grant of 80 to 900 TQ each.
- Expected: each REPORT carries, for queue set s and queue q, the length in
  TQ of the whole frames from the head of q whose bytes add up to no more than
  ORPT_THRESHOLD(s) (ONU priority queues, REPORT values). The first REPORT
  should read set 0 = 66, 118, 85, 69, 82, 77, 40, 84 TQ for queues 0 to 7.
- Seen: four queue sets with every value absent (bitmap 0) in every REPORT.
  The MPCP page (ONU operation) sends the `busy` bitmap of `onu_report` as
  the report bitmap, while the priority queue page defines `busy` as "a
  boundary has not settled", so a settled queue is never reported. The OLT
  then sees totals of zero and never grants data (see the end-to-end case).
  The two pages must be reconciled.

## Frames start during the sync time with the reset value of OGATE_TX_LEAD

- Test: `test_onu_top.test_discovery_and_registration`, seed 7.
- Stimulus: OGATE_TX_LEAD left at its reset value 16, OGATE_LASER_ON = 16,
  OGATE_SYNC = 32, OGATE_LASER_OFF = 16. GATEs with one grant of 90 to 300 TQ.
- Expected: the first frame of a grant starts at the pins no earlier than
  {S + ON + SYNC, 0} (Grant execution, second review case 4). The MAC page
  puts the Start word at gep_rs's output two clocks after the sof handshake,
  so the transmit latency that OGATE_TX_LEAD describes is 2 clocks.
- Seen: in every grant the REPORT's Start word reaches the pins 7 clocks
  (its DA 5 clocks) before laser-on plus sync time ends, for example grant
  start TQ 2377, Start at clock 12,119. With OGATE_TX_LEAD = 2 every other
  test keeps its frames inside the data part of the grant.

## ONU ingress keeps the tail of a frame cut by a core reset

- Test: `test_onu_top.test_core_reset_mid_traffic`, seed 7.
- Stimulus: a 1,500-byte frame on priority 0 in mid-frame when `rst_n`
  falls for 40 clocks. The host resumes and ends it with TLAST once
  `s_axis_tready` rises, then sends a 300-byte frame. The ONU registers again
  and gets a 1,500 TQ grant.
- Expected: the ingress discards beats up to and including the first TLAST
  after initialization (Interface specification, Clocks and resets), so only
  the 300-byte frame goes upstream.
- Seen: a 1,248-byte frame (the tail of the cut frame) goes upstream ahead of
  the 300-byte frame. The same rule is broken at start-up, where the one-beat
  closing frame of the testbench leaves upstream as a 60-byte frame.

## No upstream data reaches the OLT end to end

- Test: `test_end_to_end.test_end_to_end`, seed 7.
- Stimulus: `tb_e2e` with the OLT and two ONUs at 0.5 and 2 km. Both ONUs
  register (LLIDs 0 and 1, measured RTTs 312 and 1,250 TQ against 312.4 and
  1,250 TQ of the fiber), then 8 frames of 60 to 1,500 bytes enter each ONU
  ingress on random priorities, with the allocator's reset allowances.
- Expected: polling grants each link the reported queue-set totals that fit
  its allowance (Allocator, Grants), so all 16 frames reach the OLT egress
  with TUSER = the ONU's LLID.
- Seen: after 150,000 clocks of steady polling (22 and 18 bursts) no frame
  has reached the OLT egress. This follows from the empty REPORTs above,
  which give every link a data part of zero.
