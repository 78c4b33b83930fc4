# Upstream test failures

Each entry gives the test, the seed, the stimulus, what was expected and what was seen.

## test_review.test_r9_gate_deadlines, seed 7: downstream frames cut after 16 bytes

- Stimulus: eight ONUs at 2.0 to 2.7 km registered and polled. The testbench then offers back-to-back 1,518-byte frames on `s_axis` (DA 02:aa:00:00:00:ff, EtherType 0x88b6), each to a random registered LLID, holding `s_axis_tvalid` high through every frame and waiting only on `s_axis_tready`. 208 frames are offered over 80,000 clocks.
- Expected: every downstream frame leaves the XGMII whole with a good FCS.
- Seen: 27 of the frames, to LLIDs 0 to 7, leave with only 24 bytes (8 preamble bytes, DA, SA and EtherType) and end with an error character, the signature of a transmit underrun, first at clock 131,508. The host never paused inside a frame. The R9 checks themselves held: every GATE left before its deadline and CNT_DSS_GATE_LATE stayed 0.
