# Top-level test failures

Each entry gives the failing test with its seed, the stimulus, the expected
behaviour with its source in the specification, and what the testbench saw.
OLT runs use `-G LLIDS=16`, ONU runs the default build.

## Buffered broadcast frames leave cut by an Error character

- Test: `test_olt_downstream.test_drops_xoff`, seed 7.
- Stimulus: allocator CTRL = 0, broadcast shaping entry (gep_dss table 0,
  index 0x7FFF) with quantum 2,000, rate 4,096, inverse rate 64 and bucket
  4,000, DSQ_BCAST_DROP = 24, DSQ_BCAST_XOFF = 12, DSQ_BCAST_XON = 4. Then 30
  frames of 1,000 bytes to LLID 0x7FFF, offered back to back. `s_axis_tvalid`
  never falls inside a frame. All 30 are taken by clock 8,900, and the only
  clocks without `s_axis_tready` are runs of 3 to 5 clocks after each last
  beat.
- Expected: every admitted frame leaves whole, because with a steady host no
  underrun happens (Downstream shared buffer, Read protocol). Frames sent plus
  CNT_DSQ_DROP equal 30.
- Seen: 11 frames whole, 17 counted drops, and two admitted frames cut on the
  XGMII long after their last beat was written: the 19th from clock 14,145
  with 8 bytes after the preamble before the Error character, the 28th from
  clock 15,424 with 32 bytes.

## ONU sends the frame that closes the ingress after a core reset

- Test: `test_onu_framing.test_onu_transmit_mode_llid`, seed 7.
- Stimulus: both resets, HOST_READY reads 1, then one beat of 4 zero bytes
  with TLAST and TUSER 0 on the ingress. Then discovery and registration as
  LLID 5, three data frames of 100, 150 and 200 bytes on priority 0, and a
  GATE with a 2,000 TQ grant.
- Expected: after the core is ready the ingress discards beats up to and
  including the first TLAST and counts one drop (Interface specification,
  Clocks and resets), so only the three data frames go upstream. The
  Priority queues page does not state the rule for the ONU ingress, so either
  the ONU or the interface page must change.
- Seen: a fourth data frame of 60 zero bytes (the 4-byte frame, padded) leaves
  upstream at clock 9,086 with mode 0 and LLID 5, ahead of the three data
  frames.

## ONU stops at time 0 under Verilator from random initial state

- Test: every test of `test_onu_framing` run with `--sim verilator`, seed 7
  (the runner passes `+verilator+rand+reset+2`).
- Stimulus: at time 0 the testbench drives `rst_n` and `presetn` low and
  every APB input to 0, and starts the clocks 1 ns later.
- Expected: no assertion fires while `presetn` is low (tests must pass from
  random initial state of every flop).
- Seen: `gep_onu.u_host.u_apb.a_pready_in_access` fails at time 0 and the
  simulation stops with `$stop`, so all four tests fail. The OLT build under
  Verilator with the same seed does not hit it.
