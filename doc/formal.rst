Formal proofs
=============

The proofs run in SymbiYosys on small builds of each unit. Every harness
sits in ``formal/<unit>/`` with its ``.sby`` file, and ``formal/run.sh``
(``make formal``) runs them all side by side and fails on any result but PASS,
so an undecided induction, an unreached cover or a missing tool fails the run. A
bounded proof (BMC) checks every trace from reset up to its stated depth in
clocks. An unbounded proof (k-induction of k) holds in every reachable state.
Each property is also written as concurrent SVA at the end of its RTL module,
where the unit tests check it in simulation at the full size. The harnesses
use immediate assertions, because that is what the Yosys front end takes, and
read internal state through hierarchical references.

The four invariants of the requirements map onto the proofs as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - invariant
     - proof
     - kind
   * - No two upstream windows overlap at the OLT, guards included
     - ``formal/usched/place.sby``
     - bounded, depth 10
   * - Every GATE leaves before its deadline
     - ``formal/usched/place.sby``
     - bounded, depth 10
   * - No grant exceeds the LLID's report or peak allowance
     - ``formal/dba/grant.sby``
     - unbounded, k-induction of 8
   * - Every queued frame leaves once or is counted as dropped
     - ``formal/dsq/conserve.sby``
     - bounded, depth 23

Allocator and upstream timeline
-------------------------------

The grant limit is proved on ``gep_dba_grant`` and the timeline invariants on
``gep_usched_place``, each inside a harness in ``formal/dba`` and
``formal/usched`` that leaves every input free within the documented ranges.
The placement harness starts from any local time, so windows that cross the
2^32 wrap are included. Local time moves one TQ every five clocks, the
allocator grants only while ``next_free`` is less than 2^19 TQ ahead, and
grants start two clocks after reset.

An induction of the placement does not close as the harness stands, because
the pipeline registers and ``next_free`` are free in its first step. It needs
these invariants in addition: the pipeline is empty until grants start, each
stage's window spans exactly its sizes, starts at or after the end of the
window ahead of it and ends at or before ``next_free``, the sampled time lead
is one TQ more than the lead unless local time has just moved, and
``next_free`` stays within 2^20 TQ of local time while a window is in the
pipeline. With them the base case of a 4-step induction passed, but neither
yices nor bitwuzla decided the induction step within 10 minutes, ABC's PDR did
not converge, and the extra assertions made the bounded run several times
slower. The harness therefore leaves them out, and the placement proof is
bounded at 10 clocks. A request takes three clocks to become a placed window
with its GATE deadline, and grants start two clocks after reset, so 10 clocks
cover two back-to-back placements through the whole pipeline and a move of
local time while a window is in flight.

.. list-table::
   :header-rows: 1
   :widths: 50 12 22 8 8

   * - property
     - unit
     - kind
     - result
     - run time
   * - No grant exceeds the reported total or the allowance, the charge adds
       up, and a backlog that fits nowhere gets the allowance
     - gep_dba
     - unbounded, k-induction of 8
     - pass
     - 11 s
   * - The same, from reset
     - gep_dba
     - bounded, depth 12
     - pass
     - 24 s
   * - No two windows overlap at the OLT, guards included
     - gep_usched
     - bounded, depth 10
     - pass
     - 15 min 4 s
   * - Every GATE request leaves at least the lead less the ONU allowance
       before its deadline
     - gep_usched
     - bounded, depth 10
     - pass
     - 15 min 4 s
   * - The first data TQ follows laser-on and sync from the window start
     - gep_usched
     - bounded, depth 10
     - pass
     - 15 min 4 s

Downstream buffer and scheduler
-------------------------------

Buffer harness
~~~~~~~~~~~~~~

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
an owner for every cell. A read starts either through the queue pipeline or
by resuming the queue just read from the position the reader kept. The
harness counts both as the reader entering a frame, both can start the chosen
frame's read, and a resumed read must find a frame in its queue.

Scheduler harnesses
~~~~~~~~~~~~~~~~~~~

The harness ``formal_dss_list`` drives the list step of gep_dss with 3 LLIDs
and the broadcast entry. A visit end is issued only for an LLID that the
scheduler holds (taken by a dequeue or a bypass), ``sched_idle`` is asserted
only while it holds none, and local time moves by 0 or 1 TQ a clock with a
calendar slot of 1 or 2 TQ. A reference model keeps the active list, the 32
calendar slots and the held LLIDs as plain linked lists updated in step order.
It also follows design review case R1: an LLID is linked alone while another
is held, the held LLID's visit end appends it behind, and the first LLID must
still come out of the next dequeue.

The harness ``formal_dss_svc`` drives the service pipeline of gep_dss with 2
entries. Visit starts, visit-end write-backs, refresh sweeps and software
reads and writes are free, with the scheduler's rules: an entry is started
only when it has no visit open, its write-back comes only after the start's
result, and software issues one read at a time and writes only after the
table walk. A model of one entry chosen by the solver applies every operation
at its grant, in grant order (a write-back replaces the service state, a sweep
stamps the time, a software write replaces the shaping parameters). Every
visit start and software read of that entry must return what the model held
at the grant. This proves that the refresh sweep never undoes a visit's
write-back, that a visit never starts from state older than the last
write-back, and that a software write to the shaping parameters is never
undone. A sweep that meets an entry in service is overwritten by the visit's
write-back, which is the intended order, because the visit's state was
refilled at its own start. The write-back can no longer cut an LLID out of the
list (R1), because the service table holds no links. Software writes carry a
rate of zero, so refills add nothing and the token arithmetic stays out of
the proof, and only the time stamp and the deficit are compared.

The harness ``formal_dss_tx`` drives the transmit selection with three free
sources that hold stalled beats and start every frame with ``sof``.

Depths
~~~~~~

A k-induction of the buffer and list harnesses was not attempted within the
CI budget, because their tables are RAMs that the induction would have to
relate to the reference models, so both are bounded. The buffer proof takes
4 to 5 minutes at 23 clocks, most of which go to table initialization and the
four-stage queue pipeline, and it cannot be made deeper within the budget.
Its ``cover`` task shows that the chosen frame's read ends at step 22, but a
read that crosses a cell boundary and a resumed read both lie past depth 23.
Those two cases are therefore checked only by the same assertions in
simulation, and the buffer invariant falls short of a full pass of its longest
sequence. The list proof runs to 18 clocks, which reaches R1 at step 14. The
service proof runs to 26 clocks, because its longest sequence is reset, the
two-entry walk, a start through the six stages, the write-back through the
six stages and a second start that reads it back, which the ``cover`` task
reaches at step 24.

.. list-table::
   :header-rows: 1
   :widths: 50 10 18 8 8

   * - property
     - unit
     - kind
     - result
     - run time
   * - The frame count read at every queue operation equals admissions less
       reads and flushes
     - gep_dsq
     - bounded, depth 23
     - pass
     - 11 min 32 s
   * - A chosen frame is admitted for its own LLID and leaves once with its
       own length, or is flushed or dropped
     - gep_dsq
     - bounded, depth 23
     - pass
     - 11 min 32 s
   * - No flush while the writer or the reader is inside a frame of the
       closing queue, resumed reads included
     - gep_dsq
     - bounded, depth 23
     - pass
     - 11 min 32 s
   * - A resumed read finds a frame in its queue
     - gep_dsq
     - bounded, depth 23
     - vacuous, no resumed read within the depth
     - 11 min 32 s
   * - A cell is handed out only while free and returned only while owned, a
       flush returns exactly the queue's cells, and no owned cell is at either
       end of the free list or in the prefetch
     - gep_dsq
     - bounded, depth 23
     - pass
     - 11 min 32 s
   * - Free, returning and owned cells add up to the buffer
     - gep_dsq
     - bounded, depth 23
     - pass
     - 11 min 32 s
   * - The listed flag is set exactly for an LLID that is listed, on the
       calendar or held
     - gep_dss
     - bounded, depth 18
     - pass
     - 2 min 13 s
   * - No LLID is linked twice into the active list or the calendar
     - gep_dss
     - bounded, depth 18
     - pass
     - 2 min 13 s
   * - Every dequeue returns the reference head, so an append behind the LLID
       in service survives its write-back (R1)
     - gep_dss
     - bounded, depth 18
     - pass
     - 2 min 13 s
   * - A bypass passes only an empty active list
     - gep_dss
     - bounded, depth 18
     - pass
     - 2 min 13 s
   * - A visit start and a software read return the last write-back, sweep
       and software write in grant order
     - gep_dss
     - bounded, depth 26
     - pass
     - 1 min 47 s
   * - At a frame boundary an MPCPDU goes first (or is discarded when late),
       then a host frame, then data
     - gep_dss
     - unbounded, k-induction of 6
     - pass
     - 4 s
   * - Frames reach the MAC whole, from one source at a time
     - gep_dss
     - unbounded, k-induction of 6
     - pass
     - 4 s

The ``cover`` tasks show what the depths reach:

=================================================================  ==========  =====
trace                                                              unit        step
=================================================================  ==========  =====
a bypass hands a queue straight to the scheduler                   gep_dss     9
a queue becomes non-empty while its LLID is in service             gep_dss     9
a dequeue after a calendar slot was released                       gep_dss     17
R1: the LLID linked during service is dequeued first               gep_dss     14
a sweep of the watched entry while it is in service                gep_dss     11
a visit start reads back a visit's write-back                      gep_dss     24
a software read returns a visit's write-back                       gep_dss     24
a closed queue is flushed with its cells                           gep_dsq     22
the chosen frame is flushed                                        gep_dsq     22
the chosen frame's read ends                                       gep_dsq     22
a read resumed from a kept position                                gep_dsq     not within 23
=================================================================  ==========  =====

Each harness fails on a one-line fault of its unit: a flush that ignores the
writer (step 17), a non-empty message that links an LLID already listed (step
10), an MPCPDU that yields to a host frame (step 3), and a sweep that does not
wait for a visit's write-back to its entry (step 18).

Run times
---------

``make formal`` runs every ``.sby`` file at once, and each file runs its
tasks in parallel. ``formal/run.sh`` prints every task's result and the
wall-clock time of each file. The run times in the tables come from one such
run on the 8-core build machine while other jobs kept its load average
between 18 and 25, so they are upper bounds for a quiet machine (the buffer
proof took 4 min 27 s on a quieter one before the resume case was added). In
that run the ``cover`` tasks took 71 s (service), 75 s (list) and 14 min 6 s
(buffer), and the whole run took 15 min 5 s. The buffer and placement proofs
did not fit the 8-minute CI budget in that run.

The buffer's ``cover`` task fails, and with it ``make formal``, because no
trace of 23 clocks reaches a resumed read. The cover stays in place as the
record that the buffer proof does not reach that case.

Limits
------

The bounded proofs say nothing about traces longer than their depth. Software
access is left out of the buffer and list harnesses, so thresholds keep their
reset values and no table read competes with the datapath. The refill
arithmetic of the service pipeline is not in a proof, because the unit tests
check it against the DRR model.
