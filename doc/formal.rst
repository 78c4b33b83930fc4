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
use immediate assertions or a clocked ``assert property`` of one expression,
because that is what the Yosys front end takes, and read internal state
through hierarchical references.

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
     - ``formal/usched/place.sby`` (placed with the lead),
       ``formal/dss/tx.sby`` (sent by its deadline or discarded and counted)
     - bounded, depth 10, and unbounded, k-induction of 6
   * - No grant exceeds the LLID's report or peak allowance
     - ``formal/dba/grant.sby``
     - unbounded, k-induction of 8
   * - Every queued frame leaves once or is counted as dropped
     - ``formal/dsq/conserve.sby``
     - bounded, depth 31 (frame, beat and leave checks 26, 22 and 27)

Allocator and upstream timeline
-------------------------------

The grant limit is proved on ``gep_dba_grant`` and the timeline invariants on
``gep_usched_place``, each inside a harness in ``formal/dba`` and
``formal/usched`` that leaves every input free within the documented ranges.
The rate of the link and the REPORT allowance and maximum frame of both rates
are free inputs of the grant harness, so its proof covers both rates and any
register values.
The placement harness starts from any local time, so windows that cross the
2^32 wrap are included. Local time moves one TQ every five clocks, the
allocator grants only while ``next_free`` is less than 2^19 TQ ahead, and
grants start two clocks after reset. The proof has two tasks. The ``single``
task holds every window at 10 Gb/s with no rate-change gap and keeps the depth
of 10 clocks. In the ``rates`` task the rate of every window and both receive
delays are free, the delays held for the run, and every window takes any
rate-change gap G with 5 G at least the D of the previous window's rate less
the D of its own, so it covers every mix of rates, guards and delays. Both
tasks check non-overlap and the second placement invariant of the dual-rate
upstream, that a window's start plus its D in clocks is no earlier than the
previous window's end plus its D. The ``rates`` task is bounded at 8 clocks,
because at 10 clocks yices had not finished its ninth step after 17 minutes
and bitwuzla its eighth after 3.

A second harness (``formal/usched/delay.sby``) shows that the split of D in
``gep_usched_delay`` into whole TQ and remaining clocks is exact for every
14-bit delay of both rates. Its proof is bounded at 4 clocks with D free in
every clock. The split is a pipeline of two registers with no other state, so
every state it reaches after its second clock is reached within that depth,
and the bounded proof covers every reachable state. The gap that the unit
derives from the split is not in a proof. A run that added the gap to this
harness did not finish its fifth step within 5 minutes, as the solver has to
relate the split to the product of the clock before. That the gap is the least
whole TQ covering the difference of the delays is a concurrent assertion in
the RTL, and the unit tests compare it with the model.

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
slower. A second attempt ran ABC's PDR on the harness as it stands for 4
minutes without convergence. A narrower time was not tried, because the time
width is the package's, and the unit finds a load of local time from bits 24
to 30 of the lead of ``next_free``. The bounded run was also tried with ABC's
BMC and with boolector in place of yices, and both were slower (ABC finished
step 8 after 5 minutes, and boolector was still on step 8 after 6). The
harness therefore leaves the extra invariants out, and the placement proof is
bounded at 10 clocks.

Those 10 clocks cover a full pass of the unit's longest sequence, from a
request to its GATE. A request at clock n is sized and given its earliest
arrival from the sampled time in stage 1 at n + 1, placed against
``next_free`` plus its gap (which is written in the same clock) at the end of
n + 1, and leaves with its GATE start and deadline on ``out_valid`` at n + 3.
Grants start at clock 3, so the first GATE leaves at clock 6, and the depth
(clocks 0 to 9) holds four back-to-back requests through the whole pipeline,
each placed against the end of the window before it. The 8 clocks of the
``rates`` task hold two such requests, each free to change the rate, and so
one pair of windows with its gap. Local time moves at clock 6, while the windows granted at clocks 3
to 5 are in flight, and ``next_free`` leaves its reset value for local time at
the end of clock 1.

.. list-table::
   :header-rows: 1
   :widths: 50 12 22 8 8

   * - property
     - unit
     - kind
     - result
     - run time
   * - No grant exceeds the reported total or the allowance, the charge adds
       up, a backlog that fits nowhere gets the allowance once it covers the
       maximum frame of the link's rate, and the granted length is the data
       part plus the REPORT allowance of that rate, within the report and the
       allowance plus it
     - gep_dba
     - unbounded, k-induction of 8
     - pass
     - 8 s CPU, 24 s
   * - The same, from reset
     - gep_dba
     - bounded, depth 12
     - pass
     - 52 s CPU, 1 min 37 s
   * - No two windows overlap at the OLT, guards included
     - gep_usched
     - bounded, depth 10
     - pass
     - 324 s CPU, 6 min 48 s
   * - Every GATE request leaves at least the lead less the ONU allowance
       before its deadline
     - gep_usched
     - bounded, depth 10
     - pass
     - 324 s CPU, 6 min 48 s
   * - No two windows overlap, and a window's start plus its D follows the
       previous end plus its D, with free rates, delays and gaps
     - gep_usched
     - bounded, depth 8
     - pass
     - 43 s CPU, 2 min 46 s
   * - The split of D into whole TQ and remaining clocks is exact
     - gep_usched
     - bounded, depth 4, every reachable state
     - pass
     - 2 s CPU, 19 s
   * - The first data TQ follows laser-on and sync from the window start
     - gep_usched
     - bounded, depth 10
     - pass
     - 324 s CPU, 6 min 48 s

The two gep_dba times come from ``sby -f grant.sby`` run alone. The grant
harness fails in the base case of its induction on a sizing stage that takes
the maximum frame of 10 Gb/s, or the REPORT allowance of 1 Gb/s, whatever the
rate of the link.

Downstream buffer and scheduler
-------------------------------

Buffer harness
~~~~~~~~~~~~~~

You can shrink gep_dsq with three parameters: ``CELL_COUNT`` (default
``CFG.dsq_cells``), ``WORDS_PER_CELL`` (default 32) and ``ADMIT_FREE_CELLS``
(default 9). The harness ``formal_dsq`` builds it with 1 LLID and the
broadcast queue, 4 cells of 4 words and an admission limit of 2 free cells.
Its frames are at most 5 beats (three words), so that a frame needs at most
one new cell, and the admission limit is that cell plus the one the free list
keeps back, as in the full build. Cells of 2 words cannot be built, because
the reader's bank address takes bits 1 and up of the word offset. The host
stream, the queue controls and the read requests are free inputs with these
limits:

* stalled beats and requests hold, and ``tkeep`` is contiguous on the last
  beat;
* LLID 0 is opened again only after its ``flushed`` and closed only while
  open, so frames to it while it is closed show the drop, and frames to
  LLIDs 1 and 2 are out of range;
* payload words carry 4 free bits, enough to tell frames apart;
* read requests name LLID 0 or the broadcast queue, and ``rd_ready`` is held
  high in every task but ``leave``.

The harness counts every queue's frames from the pipeline operations alone,
follows one frame chosen by the solver (any of the first eight after the
reset discard) from the host stream to ``rd_done`` and ``rd_beat``, and keeps
an owner for every cell. A read starts either through the queue pipeline or
by resuming the queue just read from the position the reader kept. The
harness counts both as the reader entering a frame, both can start the chosen
frame's read, and a resumed read must find a frame in its queue.

The checks fall into five groups, and each group is a task of its own, so
that the tasks run side by side and each solver sees only its own cone:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - task
     - checks
   * - ``count``
     - frame counts at every queue operation, a resumed read finds a frame,
       no flush while the writer or the reader is inside a frame of the queue
   * - ``frame``
     - the chosen frame's admission, its single read end with its own
       length, and its ``rd_done``
   * - ``beat``
     - the chosen frame's first word and byte count at ``rd_beat``
   * - ``cell``
     - cell hand-out and return, flushed cells, the cell count and the free
       list's ends and prefetch
   * - ``leave``
     - no flush while the writer or the reader is inside a frame of the
       queue or a word of the queue is in the reader's output, and no
       ``flushed`` while such a word is there, with ``rd_ready`` free

In the ``leave`` task ``rd_ready`` is free, so beats can wait at the read port
for any number of clocks, and a closed queue's flush must wait until its last
beat is taken. The other tasks hold ``rd_ready`` high. With ``rd_ready`` free
and the reader's output in its check, the ``count`` task took about 190 s of
CPU at 31 clocks, against 38 s with it held high. The ``leave_cover`` task
runs the same harness in cover mode and shows that the depth reaches a close
whose flush waited for a beat held at the read port.

The ``reach`` task carries one assertion, that no read resumed from a kept
position crosses into a new cell, and it expects that assertion to fail. Its
counterexample is the unit's longest sequence: a frame is admitted, written
and read to its end, the reader keeps the next frame's position, a new
request resumes there without a pass through the queue pipeline, and the
resumed read crosses a cell boundary. If the design could no longer reach
that sequence within the depth, the task would pass its assertion and fail
its expectation.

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

The harness ``formal_dss_ann`` joins the transmit selection to the
announcement block. The three sources, the MAC's readiness, the raw read
request with its LLID, and the answers of the buffer (``rd_done`` with any
byte count, first beats after any wait) are free within their handshake
rules, and a request's frame is offered only after the frame before it has
left the selection. The harness keeps its own record of the live
announcement, its age and the request waiting for its selection, and checks
the announcement rules of the gep_dss page against it in every state: one
request waits at a time, at most one announcement is live, every cancel meets
the live announcement with its LLID and has one of its three causes, each
cause cancels in its clock, a data frame is selected only at least 3 clocks
after its live announcement, so its sof handshake comes at least 4 clocks
after it, and an announcement made again follows a cancel and a lone first
beat. Six one-line faults of the block, among them a lead of 2 clocks and a
timeout one clock late, each make the proof fail.

Depths
~~~~~~

A k-induction of the list harness was not attempted within the CI budget,
because its tables are RAMs that the induction would have to relate to the
reference model, so it is bounded. For the buffer, ABC's PDR ran on the
``count`` and ``cell`` groups alone for 10 minutes each without converging,
and no strengthening invariant was written, so the buffer proof is bounded
too.

The buffer's longest sequence is the one the ``reach`` task finds, and its
counterexample ends at step 29. Reset and the free-list walk take the first 7
clocks, and every queue operation (admission, write end, read start, read end)
spends three clocks in the queue pipeline. The ``count`` and ``cell`` tasks
therefore run to 31 clocks, which covers that full pass. The ``frame`` and
``beat`` tasks check an end-to-end path from the host stream through the
banks, and their solver time grows two- to threefold with every clock past
step 22, so they run to 26 and 22 clocks only. Within those depths the chosen
frame's read ends (the ``cover`` task reaches it at step 22), but neither
depth reaches a resumed read or a cell crossing, so the frame and beat checks
fall short of a full pass, and beyond those depths they are checked only by
the same assertions in simulation. The ``leave`` task's longest sequence
admits a frame to LLID 0, writes it, starts its read, holds its beats at the
read port while LLID 0 is closed, and flushes the queue once the last beat is
taken. The ``leave_cover`` task reaches that flush at step 25 and its
``flushed`` at step 26, so the ``leave`` task runs to 27 clocks.

The list proof runs to 16 clocks, which reaches R1 at step 14 and a load of
local time with calendar slots in use at step 16. Past that its solver time
grows about sevenfold a clock (116 s of CPU at 16 clocks and 807 s at 18), so
its ``bmc`` task keeps local time creeping by 0 or 1 TQ, and a ``load`` task,
in which local time may also jump to any value in a clock that flags the load,
runs to 12 clocks. There a load must restart the current slot at the loaded
time with no release due, and the calendar must never run ahead of local time.
The service proof runs to 26 clocks, because its longest sequence is reset,
the two-entry walk, a start through the six stages, the write-back through the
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
       reads and flushes (``count``)
     - gep_dsq
     - bounded, depth 31
     - pass
     - 38 s CPU, 38 s
   * - A resumed read finds a frame in its queue (``count``)
     - gep_dsq
     - bounded, depth 31
     - pass
     - 38 s CPU, 38 s
   * - No flush while the writer or the reader is inside a frame of the
       closing queue, resumed reads included (``count``)
     - gep_dsq
     - bounded, depth 31
     - pass
     - 38 s CPU, 38 s
   * - A chosen frame is admitted for its own LLID and leaves once with its
       own length, or is flushed or dropped (``frame``)
     - gep_dsq
     - bounded, depth 26, short of a full pass
     - pass
     - 63 s CPU, 1 min 2 s
   * - The chosen frame's first word and byte count reach ``rd_beat``
       (``beat``)
     - gep_dsq
     - bounded, depth 22, short of a full pass
     - pass
     - 22 s CPU, 21 s
   * - A cell is handed out only while free and returned only while owned, a
       flush returns exactly the queue's cells, and no owned cell is at either
       end of the free list or in the prefetch (``cell``)
     - gep_dsq
     - bounded, depth 31
     - pass
     - 267 s CPU, 4 min 26 s
   * - Free, returning and owned cells add up to the buffer (``cell``)
     - gep_dsq
     - bounded, depth 31
     - pass
     - 267 s CPU, 4 min 26 s
   * - No flush while the writer or the reader is inside a frame of the
       closing queue or a word of the queue waits in the reader's output, and
       no ``flushed`` while such a word waits, with ``rd_ready`` free
       (``leave``)
     - gep_dsq
     - bounded, depth 27
     - pass
     - 27 s CPU, 26 s
   * - A read resumed from a kept position crosses into a new cell
       (``reach``, expected to fail)
     - gep_dsq
     - bounded, depth 31
     - fails at step 29, as expected
     - 32 s CPU, 31 s
   * - The listed flag is set exactly for an LLID that is listed, on the
       calendar or held
     - gep_dss
     - bounded, depth 16
     - pass
     - 116 s CPU, 1 min 56 s
   * - No LLID is linked twice into the active list or the calendar
     - gep_dss
     - bounded, depth 16
     - pass
     - 116 s CPU, 1 min 56 s
   * - Every dequeue returns the reference head, so an append behind the LLID
       in service survives its write-back (R1)
     - gep_dss
     - bounded, depth 16
     - pass
     - 116 s CPU, 1 min 56 s
   * - A bypass passes only an empty active list
     - gep_dss
     - bounded, depth 16
     - pass
     - 116 s CPU, 1 min 56 s
   * - A load of local time restarts the calendar's current slot with no
       release due, and the calendar never runs ahead of local time
     - gep_dss
     - bounded, depth 12
     - pass
     - 7 s CPU
   * - A visit start and a software read return the last write-back, sweep
       and software write in grant order
     - gep_dss
     - bounded, depth 26
     - pass
     - 21 s CPU, 1 min 27 s
   * - At a frame boundary an MPCPDU goes first (or is discarded when late),
       then a host frame, then data
     - gep_dss
     - unbounded, k-induction of 6
     - pass
     - under 1 s CPU, 5 s
   * - Frames reach the MAC whole, from one source at a time
     - gep_dss
     - unbounded, k-induction of 6
     - pass
     - under 1 s CPU, 5 s
   * - One read request waits for its selection at a time, at most one
       announcement is live, every cancel meets it once with a cause, and a
       data frame starts only at the announcement's lead
     - gep_dss
     - unbounded, k-induction of 20
     - pass
     - 13 s CPU, 9 s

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
an empty read cancels its announcement                             gep_dss     3
a control frame's start cancels a live announcement                gep_dss     4
an announcement is made again                                      gep_dss     4
a data frame's sof 4 clocks after its announcement                 gep_dss     6
a first beat late by 16 clocks cancels the announcement            gep_dss     19
a closed queue is flushed with its cells                           gep_dsq     22
the chosen frame is flushed                                        gep_dsq     22
the chosen frame's read ends                                       gep_dsq     22
a read resumed from a kept position crosses a cell (``reach``)     gep_dsq     29
a flush waits for a beat held at the read port (``leave_cover``)   gep_dsq     25
the ``flushed`` of that flush (``leave_cover``)                    gep_dsq     26
=================================================================  ==========  =====

Each harness fails on a one-line fault of its unit: a flush that ignores the
writer (step 17) or the beats still in the reader's output (``leave``, step
25), a non-empty message that links an LLID already listed (step 10), an
MPCPDU that yields to a host frame (step 3), and a sweep that does not wait
for a visit's write-back to its entry (step 18).

Downstream encryption
---------------------

The harness ``formal_crypt_tables`` drives the announcement side of
gep_crypt (``gep_crypt_olt_tables`` with its announcement queue
``gep_crypt_olt_ann``) with 4 LLIDs and the broadcast queue. Announcements are
free, with any LLID, once the tables are walked and while fewer than four wait
for their context. Whether a context is free is a free input, and local time
stands or moves on by one TQ in any clock, which is faster than the real one
TQ in five. The configuration bus and retirement are idle. A reference queue
keeps the announced LLIDs in order. Every context opened must carry the LLID
at the head of that queue, no two contexts may carry the same IV time, and no
two announcements may be taken in one TQ.

In the ``cancel`` task, an empty ``rd_done`` is also free in any clock after
an announcement that is not yet cancelled, and it names that announcement's
LLID, as gep_dsq's answer to an empty request does. One clock later the
reference queue drops the youngest announcement made before it, while that
one has not opened its context, and no context may then be opened for it.
The ``prove`` task keeps ``rd_done`` idle. The same rules run in simulation as
the concurrent assertions ``a_one_take_per_tq``, ``a_cancel_matches_youngest``
and ``a_announcement_matches_frame`` of gep_crypt.

.. list-table::
   :header-rows: 1
   :widths: 50 12 22 8 8

   * - property
     - unit
     - kind
     - result
     - run time
   * - Contexts open in announcement order, each with its own IV time, and
       at most one announcement is taken in a TQ
     - gep_crypt
     - bounded, depth 20
     - pass
     - 21 s CPU, 19 s
   * - The same with cancellations, and no context opens for a cancelled
       announcement
     - gep_crypt
     - bounded, depth 18
     - pass
     - 88 s CPU, 68 s

The depth of 20 clocks holds the 5-clock table walk and 15 clocks of
announcements, enough for the four waiting places to fill and drain more than
once. Each step past 17 took about twice as long as the one before with ABC's
BMC. Cancellations make each step several times slower, and step 17 alone
took about 50 s, so that proof stops at 18. The ``cover`` task, which runs
with cancellations, reaches a second context at step 10, a cancellation of a
queued announcement with a newer one behind it at step 10, and a context
opened two clocks after a cancellation at step 12.
The harness fails on a take that ignores the TQ (step 8), on a take that names
the newest announcement instead of the oldest waiting one (step 10), on a
cancellation that does not stop the context read in flight (step 9, the fill
of ``gep_crypt_olt_tables`` not gated by the cancellation) and on one that
drops the newer announcement instead of the cancelled one (step 9, the
``newer_q`` register of ``gep_crypt_olt_ann`` held at 0). These times come from
``sby -f tables.sby`` run alone, not from the timed run below.

Receive select
--------------

The harness ``formal_rs_select`` (``formal/rs/select.sby``) drives the receive
select of gep_rs, ``gep_rs_rx_select`` of the OLT build, with free XGMII words
and free ``rx_sel`` pulses, and with the core reset in the first clock only.
The GMII crossing is cut out of the proof. The outputs of the packer, of the
FIFO and of the GMII-side reset synchronizer are free in every clock, so the
proof covers every word stream, spacing and reset timing that the crossing
can present, and the FIFO has a proof of its own. The harness keeps its own
model of the path that the pulses name and of the XGMII input register, and it
follows the frames that leave the select stage and every change of path inside
them.

.. list-table::
   :header-rows: 1
   :widths: 50 12 22 8 8

   * - property
     - unit
     - kind
     - result
     - run time
   * - Only the selected path enters the shared datapath: the 10 Gb/s path
       passes the registered pins in every clock, and the 1 Gb/s path passes
       every FIFO word and nothing else, apart from the Error word of a cut
       and the idle words that it carries in every clock while its GMII side
       is in reset
     - gep_rs
     - unbounded, k-induction of 8
     - pass
     - 1 s CPU, 1 s
   * - No frame is spliced across a change of path: every word passed inside
       a frame after a change of path is ``FE 07 07 07`` and is counted as a
       cut
     - gep_rs
     - unbounded, k-induction of 8
     - pass
     - 1 s CPU, 1 s
   * - A reset of the GMII side ends a 1 Gb/s frame in progress with
       ``FE 07 07 07`` in the clock in which it reaches the core side
     - gep_rs
     - unbounded, k-induction of 8
     - pass
     - 1 s CPU, 1 s
   * - Every cut ends a frame in progress, so a cut frame is counted once
     - gep_rs
     - unbounded, k-induction of 8
     - pass
     - 1 s CPU, 1 s

The induction closes with four more assertions that tie the model to the
unit's own state: the frame flag, the pending cut, the input register and the
delayed GMII-side reset. The ``cover`` task reaches a cut by a change to
either path, a cut by a GMII reset and a 1 Gb/s frame word, each at step 4.
The harness fails on a cut that never replaces a word (``a_no_splice``), on a
pending cut taken from the frame state before the word of the pulse's clock
(``a_no_splice``, step 4 of the base case), on a 1 Gb/s path that passes a
word in every clock (``a_1g_only``) and on a reset cut without a frame in
progress (``a_cut_in_frame``). The ``cover`` task takes under 1 s of CPU time. Both
times come from ``sby -f select.sby`` run alone. The same properties are
concurrent assertions
at the end of ``gep_rs_rx_select``, where the framing tests check them with
the crossing in place.

Asynchronous FIFO
-----------------

The harness ``formal_async_fifo`` drives ``gep_async_fifo`` of depth 4 with
two free clocks (``multiclock on``), a write enable and a pop that are free
in every step, and two resets that are asserted until each side's first edge
and free after it, so either can be asserted and released in any step, in
mid-traffic too. The writer stores the count of its accepted words, and both
counts restart with the FIFO's own side resets, so the reader checks in every
step that every word it sees is the next one in order, which covers loss and
duplication across resets. The harness also checks that at most four words
are held, that a refused write raises ``wr_drop``, that both pointers are gray
codes of their binary counts, and that either reset puts both sides into
reset in the same step.

.. list-table::
   :header-rows: 1
   :widths: 50 12 22 8 8

   * - property
     - unit
     - kind
     - result
     - run time
   * - Words leave in order, each once, at most four are held, a refused
       write raises ``wr_drop``, and either reset empties both sides at once,
       with resets free in every step
     - gep_async_fifo
     - bounded, depth 42
     - pass
     - 76 s CPU, 1 min 29 s

The ``cover`` task (12 s CPU) reaches a full FIFO (step 13), a word read after
a reset in mid-traffic (step 22) and a word read after the pointers wrap (step
40), so the depth of 42 holds a full lap of the pointers. Each side now leaves
reset two edges of its own clock after both resets are high, which moved the
wrap from step 39 to step 40. The harness fails at step 5 when the read side
takes its reset from its own input alone. The times come from
``sby -f async_fifo.sby`` run alone, beside a simulation. The previous harness,
with no reset after the start, took 38 s CPU at depth 40. An unbounded
run with ABC's ``pdr`` did not finish in about 4 minutes and is not part of
the run. Metastability is not modelled.

Run times
---------

``make formal`` runs every task of every ``.sby`` file at once, each in its
own SymbiYosys process, unless ``FORMAL_JOBS`` sets how many tasks may run
at once (CI sets it to the core count on fewer than four cores), and ``formal/run.sh`` prints each task's result, its
wall-clock time and the CPU time SymbiYosys reports for it. The run times in
the tables come from one such run on the 8-core build machine while other
jobs kept its load average between 15 and 25. In that run the ``cover`` tasks
took 14 s CPU in 1 min 8 s (service), 16 s CPU in 1 min 8 s (list) and 114 s
CPU in 3 min 34 s (buffer), all 14 tasks passed, and the whole run took 7 min
55 s. A second run, started once the other jobs had eased off (load average
about 10 with the run's own 14 tasks), passed too and took 7 min 2 s, with the
placement proof at 374 s CPU in 6 min 59 s and the buffer's ``cell`` task at
182 s CPU in 3 min 45 s.

The ``single`` and ``rates`` tasks of the placement proof and the delay proof
were last run on their own, two tasks at once beside a simulation, and the
table gives those times.

No task uses more than one core. In the clean-clone CI run on 8 cores of the
commit that added the dual-rate upstream, the 23 tasks added up to 1,950 CPU
seconds beside the tests, and the slowest file, ``formal/dsq/conserve.sby``,
took 744 s of wall-clock time. On two cores the proofs therefore need at
least about 16 minutes after the tests. Since then the receive select proof
has added two tasks of about 1 s of CPU each, and the FIFO proof with free
resets takes about 40 s more than before. The buffer's ``cover`` task runs on
boolector, which reached every cover point in 27 s of CPU where yices took
242 s.

SymbiYosys charges a task with the CPU time of every process of its file that
ends while the task runs, so its per-task figure is too high whenever the
tasks of one file run side by side. In a run of the whole buffer proof with
``-j 3`` it gave the ``cover`` task 74 s, which takes 26 s alone. The gep_dsq
times in the tables therefore come from every task of ``conserve.sby`` run on
its own (``sby -f conserve.sby cell`` and so on), three at a time at a load
average of 4 to 9, and they add up to 533 s of CPU. The ``cell`` and ``frame``
tasks run ABC's ``scorr`` and ``dc2`` ahead of ``bmc3``. These merge registers
that are equal in every reachable state and rewrite the logic, which keeps the
result of every step and cut the two tasks from about 500 s and 127 s of CPU
to 267 s and 63 s. The other tasks are quicker without them, because the merge
alone takes about 20 s. A run of the whole file with ``sby -j 3 -f
conserve.sby`` gave every task its expected result in 12 min 22 s of
wall-clock time and 905 s of CPU, while other jobs kept the load average of
the 8-core machine near 19. The solver's CPU time grows at such a load (there
the ``cell`` task's ABC run took 651 s, against 232 s in the run alone), so
compare the per-task figures of the table.

Limits
------

The bounded proofs say nothing about traces longer than their depth. The
buffer's ``frame`` and ``beat`` checks, at 26 and 22 clocks, do not reach a
resumed read or a cell crossing, so for those cases the end-to-end identity
and length of a frame rest on the simulation assertions. Backpressure at the
buffer's read port is in the ``leave`` task only, so the frame counts, the
cells and the chosen frame are proved with ``rd_ready`` held high. Software
access is left out of the buffer and list harnesses, so thresholds keep their
reset values and no table read competes with the datapath. The refill
arithmetic of the service pipeline is not in a proof, because the unit tests
check it against the DRR model.
