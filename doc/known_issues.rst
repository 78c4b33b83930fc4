Known issues
============

Each line names a missed target, a step not yet run, or a test that fails,
with its reason. A failing test is listed by its name in double backquotes
(module and test), and the test runner reports it without failing the run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``test_olt_downstream.test_line_rate``
     - Run alone (``--testcase test_line_rate``), the second of a run of
       back-to-back broadcast frames leaves after 7 idle words where the
       stretched minimum gap is 5, although its first beat entered 28 clocks
       earlier, because the buffer offers its first beat only 11 clocks after
       the first frame's end. Inside its whole module, where earlier tests
       shift its start, the test passes, and the suite runs it that way. The
       likely cause, not yet confirmed, is that the first frame's read ends
       with the queue reported empty while the second frame is still being
       admitted, so the second waits for a new scheduling decision.
   * - Area scaling
     - The target is under 5 % more standard-cell area from 64 to 512 LLIDs.
       ``make synth VARIANT=olt LLIDS=64`` and ``LLIDS=512`` give 13,490 and
       14,712 µm², which is 9.1 %. About two thirds of the growth is the read
       multiplexers of the RAM wrappers, which tile deep tables over 128-deep
       macros, mostly the host's counter table of (LLIDs + 1) x 32 words. It
       has not been reworked yet.
   * - Clock of the ONU build
     - ``make synth VARIANT=onu LLIDS=64`` misses 3.2 ns by 239.1 ps on
       ``u_ogate.released_count`` to ``u_ogate.list``. Two attempts on that
       path gave -70.2 ps at best and were not kept, because the same RTL
       varies between -14.7 and -239.1 ps with the rest of the build.
   * - Layout
     - ``make pnr VARIANT=onu`` routes the ONU build but leaves router DRC
       violations near the macros and the power grid: 4,681 with a macro halo
       of 2 um, 2,682 with 6 um and 30 % utilization (the settings now kept).
       The flow then stops at its final report, so routed timing, the
       equivalence check of the routed netlist, the gate-level test and the
       start from unknown values have not been run. The OLT build has not been
       laid out.
   * - Counter table size
     - The host's counter table takes 129 of the 145 macros of
       ``gep_host`` at 512 LLIDs. A single-port table with alternate read and
       write cycles would need far fewer macros and still keep up with the
       event rate.
   * - Line and branch coverage
     - ``make coverage`` is not part of CI. Both suites under Verilator, with
       random initial state, cover 97.8 % of RTL lines and 88.2 % of branches,
       so the branch goal of 90 % is missed. No exclusions are made, and the
       cover points of the test plan are not yet collected. Two OLT
       top-level tests fail only under Verilator, so the target stops after
       the OLT suite: ``test_corners.test_drift`` reports that an ONU is no
       longer polled (not yet analysed), and ``test_corners.test_report_after_dereg``
       counts a REPORT lost in a collision with the test's own unscheduled
       burst as missing, because its tally leaves collisions out.
   * - Formal depth
     - The window-overlap and deadline proof of ``gep_usched`` is bounded at
       10 cycles, because the pipelined placement made each step slower. The
       buffer conservation proof of ``gep_dsq`` is bounded at 23 cycles, so
       reads across a cell boundary are checked only in simulation. The
       service pipeline of ``gep_dss`` has no proof.
   * - Engines that take one request at a time
     - ``gep_usched`` places one grant at most every 8 cycles and ``gep_dba``
       spends 14 cycles on a granting visit. Both pages show that this is
       faster than the shortest window, but neither engine is pipelined.
