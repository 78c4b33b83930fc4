Known issues
============

Each line names a missed target, a step not yet run, a limit of a check, or
a test that fails, with its reason. A failing test is listed by its name in
double backquotes (module and test), and the test runner reports it without
failing the run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - MPCP sleep handshakes for ONU power saving
     - Later work of the requirements, not built. Neither build has RTL for it.
   * - 25G channel bonding
     - Later work of the requirements, not built. Neither build has RTL for it.
   * - Hardware multicast replication
     - Later work of the requirements, not built. Neither build has RTL for it.
   * - Size of the ONU layout
     - The ONU build has 96,857 cells after layout, past the 40,000 up to
       which a block is laid out whole, and ``make pnr VARIANT=onu`` still
       lays it out whole, as release 1.0 did with 62,489 cells.
   * - Layout of the OLT top level
     - The OLT build has about 90,000 cells, so ``make pnr VARIANT=olt``
       lays out its eleven units one by one against ``syn/unit.sdc``. The logic
       of the top level itself (the core reset synchronizer, the core-ready
       register and the wiring between the units, 137 µm² of cells in
       ``make synth VARIANT=olt LLIDS=512``) is not laid out, and the
       unit port delays count from the clock at each unit's own port, so the
       skew between the clock trees of two units is not timed.
   * - Proof depth of the downstream buffer
     - The frame and beat proofs of ``gep_dsq`` (``formal/dsq/conserve.sby``,
       tasks ``frame`` and ``beat``) are bounded at 26 and 22 clocks, short
       of the unit's longest sequence, a resumed read that crosses a cell
       (step 29 of the ``reach`` task). The frame-count and cell proofs reach
       it at 31 clocks. No k-induction of the buffer closed, so none of its
       proofs is unbounded. Longer traces are checked by the unit's
       assertions in simulation only.
   * - Proof depth of the upstream placement
     - The window-overlap and deadline proof of ``gep_usched_place`` is
       bounded at 10 clocks, which holds four back-to-back placements and a
       step of local time while windows are in flight, because k-induction
       did not close with the strengthening invariants listed in
       ``doc/formal.rst``.
   * - Proof depth of the scheduler's list step
     - The list proof of ``gep_dss`` (``formal/dss/list.sby``) runs to 16
       clocks with local time creeping and to 12 clocks with loads of local
       time, because its solver time grows about sevenfold a clock past 16
       since the calendar restarts at a load. It reaches R1 at step 14 and
       every cover point by step 16. Longer traces are checked by the unit's
       assertions in simulation only.
   * - Reach of the service pipeline proof
     - Software writes in the ``gep_dss`` service proof carry a rate of zero,
       so the token refill arithmetic is left to the unit tests, and its
       harness of two entries never reaches the broadcast entry, which is
       held in registers beside the tables.
   * - Counter events above the table rate
     - The counter table takes one event every two clocks. Bursts faster
       than that from several units (``gep_rs`` can send one event a clock
       while the line carries a Start in every word) fill a unit's
       four-entry FIFO, and the events that find it full are lost. Each loss
       is counted in CNT_LOST and raises CNT_EVT_LOST. Line-rate traffic
       stays below the table rate (host page).
   * - Engines that take one request at a time
     - ``gep_usched`` places one grant at most every 8 cycles and
       ``gep_dba`` spends 14 cycles on a granting visit. Both pages show that
       this is faster than the shortest window, but neither engine is
       pipelined.
   * - Several backlogged LLIDs at quanta below the frame size
     - With two or more LLIDs listed, a visit in debt sends nothing and takes
       about 12 cycles, so the line is idle while every listed LLID repays its
       debt one quantum a visit. Two backlogged LLIDs at a quantum of 33 with
       1,042-byte frames leave about 780 idle words after every second frame
       (the case ``test_lone_queue_after_other_empties`` of
       ``test_olt_lone_queue`` logs the gaps and checks only the lone part). The gep_dss page asks for quanta
       of at least the longest frame where line rate matters. Adding several
       quanta at once when every listed LLID is in debt would keep the shares
       but needs the whole list's state, so it was not done.
   * - REPORT at a grant released while the previous one is under way
     - The gep_mpcp page says that a grant released while gep_orpt is still
       taking the previous REPORT has its values sampled once that REPORT's
       last beat is presented. No test reaches this, because with matching
       guard and charge settings a REPORT ends long before the next grant is
       released. The REPORT after a grant without room is tested at the ONU
       top level, and the input FIFO drop and the restart of the delay line
       of ``gep_ogate`` by its unit tests.
   * - Checks of gep_crypt that the page leaves open
     - The unit bench accepts either outcome in the two cases that the
       gep_crypt page leaves open: a key whose age reaches the lifetime
       inside the answer window of the command that activated it, and the
       cycle at which the sweep finds an expired idle key within its bound.
       The lifetime of 2^31 TQ is reached by a step of the local time, not
       by running for 2^31 TQ. No test sends a data frame without an
       announcement, which fails an assertion by design. The page does not
       say when an announcement waits for one of the four keystream
       contexts, which moves its IV time, so the unit bench holds an
       announcement back while four contexts may be in use and no such wait
       is tested.
   * - Table pipeline bounds of gep_crypt
     - The answer bounds of a configuration access (56 clocks), a retirement
       (28 clocks) and an urgent sweep visit (27 clocks) come from reasoning
       and a bounded probe, not from an unbounded proof, and simulation
       checks them by assertions. The find interrupt bound of 50 TQ holds
       while no more than two retirements arrive meanwhile, and a long run
       of retirements interleaved with configuration accesses can hold off
       the checks of finds without bound. ``test_crypt_olt_sweep_under_load``
       loads the table pipeline every clock at 16 LLIDs only, and with the
       same load counts at every seed.
   * - First beat of a read that waits for the writer
     - The buffer page bounds this first beat from the cycle in which the
       writer writes the frame's first word, which is no port of the unit.
       ``test_dsq_resume_unlinked`` takes the latest cycle that the latency
       table allows, 8 cycles after the frame's first beat or after the
       frame ahead is known to be in the RAM. For a frame ahead read behind
       the writer that is its ``rd_done``, which can come a few cycles after
       its last word was written, so the check of a read resumed behind the
       writer is looser than the page by up to that delay. In the runs at
       seeds 1, 2, 3 and 7 these reads started at least 3 cycles inside the
       checked bound, and the other reads of the test 0 or 1 cycle inside
       it. The bound of 4 cycles after the request never decided a read of
       this test, because the estimated write always came later.
   * - Limits of the dual-rate top-level tests
     - Each run of the 1 Gb/s RTT sweep (``test_dualrate_rtt``) holds one
       relation between the GMII clock and the OLT's TQ boundary, and no
       test varies the PCS latency or measures RTT other than at a
       REGISTER_REQ. The efficiency run with both rates counts the 1 Gb/s
       FEC parity as used line time, because it takes the place of idle
       between frames. Without it the figure of the efficiency case with both
       rates is 96.0 %. In the phase of ``test_dualrate_paths`` with
       strobes forced late the burst monitor's counters are not checked,
       because the receiver model switches late behind such a strobe. The
       mutant row of ``gep_async_fifo`` is caught by the FIFO's own
       testbench only, because the packer writes at the earliest in the
       fourth GMII clock after the reset it shares with the FIFO's write
       side, which was reasoned from the RTL and not proved, and the packer
       (``gep_rs_gmii``), which came before the dual-rate lines were drawn
       from, has no row.
   * - Open points of the dual-rate specification
     - The reference documents of the project define neither the discovery
       information field, GMII nor the 1 Gb/s FEC, so those parts of the
       specification cite the standard from its clause numbers without a
       text to check them against. A PHY that uses the whole delay variation
       that the EFM Clause 65 Test Suite allows (test "Delay variation", 16
       ns) takes the 1 Gb/s RTT error past 1 TQ. The 1 Gb/s burst gap has a
       margin of about 3 words at the reset guards. Every counter id of an
       LLID row is in use, so the three new counters are specified in the
       global row only. The 1 Gb/s maximum frame (825 TQ) is larger than the
       reset maximum grant (512 TQ), so software must raise the grant of a
       1 Gb/s link.
   * - Checks of the dual-rate pieces
     - The packer drops a frame's tail and Terminate when RX_DV rises again
       within three bytes of its end, as the specified word grid requires.
       The proof of ``gep_async_fifo`` is bounded at 42 steps, and neither
       it nor the simulation models metastability. The placement proof with
       free rates is bounded at 8 clocks, one pair of windows with its gap,
       and that the rate-change gap is the least one is checked by an
       assertion and the unit tests only. The receive-select proof cuts the GMII crossing out and leaves the
       packer, the FIFO and the GMII-side reset free, so the crossing and
       the select are not proved together. The equivalence proofs of
       ``gep_rs`` and of the OLT build run with glitch and crossing checks
       off, because they have several clocks, the gate-level benches carry
       no 1 Gb/s traffic, and the layout check confirms that each clock of
       ``gep_rs`` drives a clock tree of its own but not which registers
       each tree reaches.
   * - CI time of release 1.2.3
     - The one clean-clone run of ``.ci/run`` on 8 cores took 3,096 s,
       against the target of about 30 minutes, with tests 1,421 s, proofs
       beside them 1,793 s and coverage 1,136 s. Every step took two to three
       times its release 1.2.2 figure, the unchanged steps as well, on a
       machine that ran the lint of release 1.2.2 slower than before, so the
       growth due to the release is not known. The 2-core run was not made,
       so the 75-minute limit on 2 cores is unmeasured for this release. The
       proofs then took longest, and the buffer proof of ``gep_dsq`` has
       since been split into tasks that take about 1.1 times their earlier
       time.
   * - Timing margins
     - The layout of ``gep_host`` meets setup by 11.5 ps, and only with
       100 ps of setup slack kept in hand through the layout repairs
       (``SETUP_SLACK_MARGIN`` in ``syn/pnr/config.mk``), on the path from a
       ``cnt_evt`` input port into the lost-event count, most of whose delay
       is the router's hold buffers on the input net. Registering the counter
       events at the unit's input would remove that path. The layout of
       ``gep_dsq`` keeps the same 100 ps in hand and meets setup by 120.1 ps.
       Without it, its path from the ``rd_req`` port into a queue table
       macro, mostly hold buffers on the input net as well, missed by
       37.3 ps. That port path is the same-cycle request handshake of the
       gep_dsq page. The layout of ``gep_dss`` meets setup by 37.1 ps.
       Synthesized alone against the 40 %
       port budgets, ``gep_dss`` misses by 123.3 ps on the path from its
       ``now_loaded`` port through the calendar's restart into the next slot
       end, and ``gep_mpcp`` meets them by 17.0 ps (``make synth UNIT=dss``
       and ``UNIT=mpcp``). Both builds meet the clock, because in them
       ``now_loaded`` comes from a register. The keystream issue decision of
       ``gep_crypt`` still comes combinationally from the context head in the
       issue clock.
   * - Bound of the retirement FIFO of gep_mpcp
     - The eight-entry FIFO between ``dsq_flushed`` and ``crypt_retire`` has
       no bound shown from the design. A long run of deregistrations, each
       answered by gep_crypt near its 28-clock limit, could in principle fill
       it. The assertion ``a_retire_room`` checks it in simulation, and no
       test reaches a full FIFO. The DEREG register and ``usmon_dereg`` have
       flow control, and ``dba_retired`` and ``crypt_retire_ack`` are bounded
       by the pacing of their sources (gep_mpcp page, Link pipeline).
   * - A request just after a core reset at a slow pclk
     - With pclk slower than about a third of the counter table's
       initialization (about 2 µs a cycle), an APB access launched just after
       a core reset can end with PSLVERR and still be performed by the core
       once it is ready. Release 1.2 had the same gap through ``core_ready``.
   * - Reach of the constraint check
     - ``make synth`` and ``make pnr`` fail on any warning of the timer's
       constraint check (``tools/README.rst``), which finds an unconstrained
       endpoint or a port without both delays. A clock crossing removed from
       timing by clock groups still leaves its endpoints timed against their
       own clock, so the check would not catch such a cut. The two crossings
       are bounded by maximum delays in both constraint files.
   * - Forwarding order of the link table
     - No unit test of ``gep_mpcp`` has two older writes to one LLID, three
       and two cycles before an event, with no write between. A probe that
       gave the older of them priority passed ``test_back_to_back_events``,
       and the assertion ``a_forward_newest`` is the only check of that
       order.
   * - Looseness of some checks
     - The drift test of ``test_corners`` bounds the polling gap by the pacing rules
       (47,575 clocks), about twice the largest gap seen, so it catches a link
       that is no longer polled but not a slower poll. ``test_host_counters``
       checks the lost-event count by conservation and rate, not cycle by
       cycle, because the host page does not fix the cycle at which a full
       FIFO refuses an event.
   * - Coverage counting
     - Verilator counts no case arm that ends in ``return`` inside a
       function, and no line of a package function called at run time, so
       such code in the packages of ``gep_dsq``, ``gep_host`` and
       ``gep_mpcp`` and in ``gep_usq_store`` is counted as missed although it
       runs.
   * - CRC-8 of encrypted frames in tshark
     - tshark's EPON dissector decodes a preamble only with 0x55 in byte 4,
       which holds IV time bits 7:0 in an encrypted frame. The capture test
       of ``test_olt_crypt`` hands it the clear frames and the encrypted
       frames whose IV time ends in 0x55, and it cannot check the FCS of an
       encrypted frame. The CRC-8 of every frame is also checked by the
       model.
