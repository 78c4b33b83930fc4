Formal proofs
=============

The proofs run in SymbiYosys on small builds of each unit. Every harness
sits in ``formal/<unit>/`` with its ``.sby`` file, and ``formal/run.sh``
(``make formal``) runs them all and fails on any result but PASS. A bounded
proof (BMC) checks every trace from reset up to its stated depth in clocks. An
unbounded proof (k-induction) holds in every reachable state. Each property
is also written as concurrent SVA at the end of its RTL module, where the
unit tests check it in simulation at the full size.

Downstream buffer and scheduler
-------------------------------

Harnesses
~~~~~~~~~

You can shrink gep_dsq with three parameters: ``CELL_COUNT`` (default
``CFG.dsq_cells``), ``WORDS_PER_CELL`` (default 32) and ``ADMIT_FREE_CELLS``
(default 9). The harness ``formal_dsq`` builds it with 2 LLIDs, 4 cells of 4
words and an admission limit of 3 free cells. Its frames are at most 16 beats,
so that a frame needs at most two new cells, which keeps the rule that a frame
never runs out of cells midway. The host stream, the queue controls and the
read requests are free inputs with these limits:

* stalled beats and requests hold, and ``tkeep`` is contiguous on the last
  beat;
* only LLID 0 is opened and closed, and it is opened again only after its
  ``flushed``, so LLID 1 shows the drop at a closed queue;
* payload words carry 4 free bits, enough to tell frames apart;
* read requests name LLID 0, LLID 1 or the broadcast queue, and
  ``rd_ready`` is held high.

The harness counts every queue's frames from the pipeline operations alone,
follows one frame chosen by the solver (any of the first eight after the
reset discard) from the host stream to ``rd_done`` and ``rd_beat``, and keeps
an owner for every cell.

The harness ``formal_dss_list`` drives the list step of gep_dss with 3 LLIDs
and the broadcast entry. A visit end is issued only for an LLID that the
scheduler holds (taken by a dequeue or a bypass), ``sched_idle`` is asserted
only while it holds none, and local time moves by 0 or 1 TQ a clock with a
calendar slot of 1 or 2 TQ. A reference model keeps the active list, the 32
calendar slots and the held LLIDs as plain linked lists updated in step order.

The harness ``formal_dss_tx`` drives the transmit selection with three free
sources that hold stalled beats and start every frame with ``sof``.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 10 18 8 8

   * - property
     - unit
     - kind
     - result
     - run time
   * - The frame count read at every queue operation equals admissions less reads and flushes
     - gep_dsq
     - bounded, depth 23
     - pass
     - 4 min 27 s
   * - A chosen frame is admitted for its own LLID and leaves once with its own length, or is flushed or dropped
     - gep_dsq
     - bounded, depth 23
     - pass
     - 4 min 27 s
   * - No flush while the writer or the reader is inside a frame of the closing queue
     - gep_dsq
     - bounded, depth 23
     - pass
     - 4 min 27 s
   * - A cell is handed out only while free and returned only while owned, a flush returns exactly the queue's cells, and no owned cell is at either end of the free list or in the prefetch
     - gep_dsq
     - bounded, depth 23
     - pass
     - 4 min 27 s
   * - Free, returning and owned cells add up to the buffer
     - gep_dsq
     - bounded, depth 23
     - pass
     - 4 min 27 s
   * - The listed flag is set exactly for an LLID that is listed, on the calendar or held
     - gep_dss
     - bounded, depth 18
     - pass
     - 37 s
   * - No LLID is linked twice into the active list or the calendar
     - gep_dss
     - bounded, depth 18
     - pass
     - 37 s
   * - Every dequeue returns the reference head, so an append behind the LLID in service survives its write-back (design review R1)
     - gep_dss
     - bounded, depth 18
     - pass
     - 37 s
   * - A bypass passes only an empty active list
     - gep_dss
     - bounded, depth 18
     - pass
     - 37 s
   * - At a frame boundary an MPCPDU goes first (or is discarded when late), then a host frame, then data
     - gep_dss
     - unbounded, k-induction of 6
     - pass
     - 1 s
   * - Frames reach the MAC whole, from one source at a time
     - gep_dss
     - unbounded, k-induction of 6
     - pass
     - 1 s

Run times are wall-clock times of one run on the build machine, with other
jobs sharing it. The ``cover`` tasks of ``formal/dsq/conserve.sby`` (5
minutes) and ``formal/dss/list.sby`` (15 seconds) show what the depths reach:

=================================================================  ==========  =====
trace                                                              unit        step
=================================================================  ==========  =====
a bypass hands a queue straight to the scheduler                   gep_dss     9
a queue becomes non-empty while its LLID is in service             gep_dss     9
a dequeue after a calendar slot was released                       gep_dss     17
a closed queue is flushed with its cells                           gep_dsq     22
the chosen frame is flushed                                        gep_dsq     22
the chosen frame's read ends                                       gep_dsq     22
=================================================================  ==========  =====

A read that crosses a cell boundary takes longer than the gep_dsq depth, so
cell crossings are checked only by the same assertions in simulation. The
harness checks on ``rd_done`` and ``rd_beat`` also fall past the depth, so
only the length that the reader counts at the read end is proved.

Each harness fails on a one-line fault of its unit: a flush that ignores the
writer (step 17), a non-empty message that links an LLID already listed (step
10), and an MPCPDU that yields to a host frame (step 3).

Limits
~~~~~~

The bounded proofs say nothing about traces longer than their depth, and in
gep_dsq most of the depth is spent on table initialization and the four-stage
queue pipeline. Software access is left out of the gep_dsq and list harnesses, so thresholds
keep their reset values and no table read competes with the datapath. The
service pipeline of gep_dss (deficit, tokens and the refresh sweep) is not in
a proof, because its correctness is arithmetic that the unit tests check
against the DRR model.

Allocator and upstream timeline
-------------------------------

The grant limit is proved on ``gep_dba_grant`` and the timeline invariants on
``gep_usched_place``, each inside a harness in ``formal/dba`` and
``formal/usched`` that leaves every input free within the documented ranges.
The harness of the placement starts from any local time, so windows that cross
the 2^32 wrap are included.

============================================================= ============= ==========================
Property                                                      Unit          Kind
============================================================= ============= ==========================
No grant exceeds the reported total or the peak allowance     gep_dba       unbounded (k-induction, 8)
No grant exceeds the reported total or the peak allowance     gep_dba       bounded, depth 12
No two windows overlap at the OLT, guards included            gep_usched    bounded, depth 10
Every GATE request leaves its lead before the deadline        gep_usched    bounded, depth 10
============================================================= ============= ==========================

``make formal`` runs every task side by side and fails unless each ends in
PASS.
