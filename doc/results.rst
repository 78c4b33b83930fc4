Measured results
================

Synthesis
---------

Both builds and every unit are synthesized at the slow corner of the ASAP7
PDK (RVT cells, SS libraries) against the 3.2 ns core clock. The RAM macros
are black boxes, so the standard-cell area excludes them. The worst setup
slack is the lower of two timings made by synthesis, one with its estimate of
the layout's wires and clock tree and one under ideal clocks. Hold is not
timed in synthesis.

A whole build is constrained by ``syn/constraints.sdc``. A unit is synthesized
alone with its default parameters, which select the OLT configuration with 512
LLIDs, against ``syn/unit.sdc``. That file gives every unit port 40 % of the
period of its clock (the APB ports of ``gep_host`` count against ``pclk``), so a negative slack on a path that starts or ends at a unit port need
not appear in a build. Both files hold every net to a 320 ps slew and 32
loads. You can repeat any row with the command in its last column. The figures
are then written to ``build/synth/<name>/report.txt``, the area of every
instance to ``hierarchy.txt`` and the worst slack inside every instance to
``units.txt`` in the same folder.

============== ===== ====================== ==================== ====== ================= ====================================
Build or unit  LLIDs Worst setup slack (ps) Standard cells (µm²) Macros Macro area (µm²)  Measured by
============== ===== ====================== ==================== ====== ================= ====================================
OLT build      64    302.4                  19,290               86     150,160           ``make synth VARIANT=olt LLIDS=64``
OLT build      512   253.6                  19,964               144    218,516           ``make synth VARIANT=olt LLIDS=512``
ONU build      64    59.5                   12,986               25     37,896            ``make synth VARIANT=onu``
``gep_rs``     512   456.4                  515                  0      0                 ``make synth UNIT=rs``
``gep_mac``    512   300.6                  929                  0      0                 ``make synth UNIT=mac``
``gep_dsq``    512   115.6                  2,252                46     111,176           ``make synth UNIT=dsq``
``gep_dss``    512   16.1                   1,978                15     4,103             ``make synth UNIT=dss``
``gep_mpcp``   512   281.9                  3,273                9      2,477             ``make synth UNIT=mpcp``
``gep_dba``    512   393.5                  1,134                22     6,467             ``make synth UNIT=dba``
``gep_usched`` 512   10.3                   1,210                9      2,477             ``make synth UNIT=usched``
``gep_usmon``  512   45.8                   758                  2      688               ``make synth UNIT=usmon``
``gep_usq``    512   883.7                  926                  8      26,831            ``make synth UNIT=usq``
``gep_host``   512   126.6                  2,845                25     56,093            ``make synth UNIT=host``
``gep_ogate``  512   155.3                  1,307                2      550               ``make synth UNIT=ogate``
``gep_orpt``   512   66.1                   2,798                12     28,207            ``make synth UNIT=orpt``
``gep_crypt``  512   282.3                  4,832                8      8,204             ``make synth UNIT=crypt``
============== ===== ====================== ==================== ====== ================= ====================================

The build rows and the row of ``gep_rs`` were measured on the RTL of release
1.2. The rows of ``gep_mac``, ``gep_mpcp``, ``gep_dba``, ``gep_usched``,
``gep_usmon``, ``gep_usq`` and ``gep_host`` were measured on the RTL as the
dual-rate upstream first landed, which release 1.2 left alone outside
``gep_rs`` and the asynchronous FIFO. The rows of
``gep_dsq`` and ``gep_crypt`` were measured on release 1.1.1 before the
dual-rate changes, which left their RTL alone, those of ``gep_dss`` on
release 1.1 and again, with the same figures, on the RTL with the dual-rate
upstream, which left it alone, and those of ``gep_ogate`` and ``gep_orpt``, in the area scaling
table below and in the column of each unit alone in the slack-by-unit table,
on release 1.0, and none of them was repeated. With the dual-rate upstream
the OLT build grows by 880 µm² at 64 LLIDs and 848 µm² at 512, and the area
growth from 64 to 512 LLIDs is 3.5 %. ``syn/constraints.sdc`` and
``syn/unit.sdc`` time ``gmii_rx_clk`` at 125 MHz, with the crossing into
``clk`` as one asynchronous clock group, because every path between the two
clocks passes through the synchronizer wrapper or the gray-coded pointers of
the FIFO. ``make synth UNIT=rs`` meets it with 4,775.3 ps to spare on the
GMII input registers. The worst path of the OLT build runs at 64 LLIDs from
the local time of ``gep_mpcp`` into the miss FIFO of ``gep_usmon`` (+302.4 ps
by the estimate of the layout) and at 512 inside ``gep_host``, from its bridge
into the used count of its receive queue (+253.6 ps), and that of the
ONU build inside ``gep_orpt`` (+59.5 ps), whose RTL has not changed since
release 1.0 and whose path moved with the rest of the build. ``gep_usched``
alone has 10.3 ps, on the path from its ``ring_head`` port to its
``grant_ready`` port against the 40 % port budgets. Its worst path between
registers has 678.6 ps.

Release 1.1 missed the clock by 68.4 ps at 64 LLIDs on a path from the link
table of ``gep_mpcp`` through the forwarding of an entry into the drift and
timeout arithmetic. The forwarding source is now chosen in the stage before.
A keystream path of ``gep_crypt``, from the context head into an engine's
state, then came to -7.7 ps at 512 LLIDs with no change to its RTL, so both
candidates' first states are now formed beside the pick.

``gep_crypt`` is synthesized alone in its OLT configuration.
Its key table (513 x 256 bits) takes two ``fakeram7_256x256`` and one
``fakeram7_64x256``, and its key-state table (513 x 37 bits) four
``fakeregfile_128x64`` and one ``fakeregfile_32x46``. Its worst path is one
AES round of an engine, from its state register back into it. Of its cells,
3,219 µm² are the three engines with their contexts and banks, 886 µm² the
tables, the announcement queue and the command sequencer, and 273 µm² the
transmit path.

The synthesis script takes no parameter for a unit, so the ONU configuration
of ``gep_crypt`` is not synthesized as a whole. Its two parts were synthesized
alone. The receive path with its registers (``make synth UNIT=crypt_onu``)
takes 983 µm² with 522.9 ps of slack. The keystream contexts with their
engines and banks (``make synth UNIT=crypt_ks``) take 3,343 µm² with 433.4 ps
of slack, and alone they also meet the 40 % port budgets.

Encryption engine
~~~~~~~~~~~~~~~~~

One AES-128 engine (``gep_crypt_engine``, one round and its key step between
registers) was synthesized alone before the rest of ``gep_crypt``, to confirm
that a round fits the clock.

============================= ========== ============ ========== ==============================
S-box                         Slack (ps) Cells (µm²)  Registers  Measured by
============================= ========== ============ ========== ==============================
GF((2^4)^2) inverse           1,344.7    614          260        ``make synth UNIT=crypt_engine``
lookup table (replaced)       1,515.4    975          260        ``make synth UNIT=crypt_engine``
============================= ========== ============ ========== ==============================

The slack is ``internal_wns_ps``, the worst path between the engine's own
registers. The engine takes its block and first round key from its ports
into its registers, so no input port reaches the round. It hands its result
to the keystream bank straight from the last round, so alone it also has a
path from its state register through one round to the ``result`` port,
which meets the 40 % output budget by 10.8 ps. In ``gep_crypt`` that path
ends at a register. The lookup-table row was measured on the earlier RTL,
whose engine added the first round key in its first round.

Macro tiling
~~~~~~~~~~~~

The RAM wrappers choose the tiling of every table from the fakeram7 and
fakeregfile macros of the kit. A one-port table may use any of them and a 1R1W
table only the register files. The tiling with the smallest cost is taken,
where the cost is the floorplan footprint of the macros with the 6 µm
placement halo of the layout, plus about 0.2 µm² per data bit for every row
that the read multiplexer selects from. Full rows use one macro and the last
row may use a smaller one, so a 513-entry table takes four
``fakeregfile_128x64`` rows and one ``fakeregfile_32x46``. A narrow 1R1W table
holds several entries side by side in one register-file word and writes each
through the write mask, so the 1,024 x 10 free list of ``gep_dsq`` takes two
macros instead of eight. Simulation never uses the macros, so the tests run on
the behavioral arrays of the wrappers.

Area scaling
~~~~~~~~~~~~

From 64 to 512 LLIDs the standard-cell area of the OLT build grows from
19,290 µm² to 19,964 µm², which is 3.5 %, so the target of growth under 5 %
is met with the dual-rate upstream in. Release 1.1.1 before the dual-rate
changes grew from 18,410 µm² to 19,116 µm² (3.8 %), and release 1.1 from
18,204 µm² to 18,931 µm² (4.0 %). Release 1.0, without ``gep_crypt``, grew
from 13,390 µm² to 14,019 µm² (4.7 %). Runs of the same RTL have moved single
instances by up to 15 µm². The table gives the area of every unit instance in
both builds of release 1.0, from ``hierarchy.txt`` of ``make synth
VARIANT=olt LLIDS=64`` and ``LLIDS=512``. The top level holds the few cells that the instances leave
out.

============ ================= ================== ============ ============ ============= ====================== =======================
Instance     Cells at 64 (µm²) Cells at 512 (µm²) Growth (µm²) Macros at 64 Macros at 512 Macro area at 64 (µm²) Macro area at 512 (µm²)
============ ================= ================== ============ ============ ============= ====================== =======================
``u_rs``     318               317                -0.4         0            0             0                      0
``u_mac``    916               915                -1.6         0            0             0                      0
``u_dsq``    1,969             2,034              64.9         37           46            108,562                111,176
``u_dss``    1,755             1,896              140.4        8            15            907                    4,103
``u_mpcp``   2,950             3,092              141.9        3            9             541                    2,477
``u_dba``    953               1,058              105.1        7            22            1,143                  6,467
``u_usched`` 714               737                23.3         6            9             1,605                  2,477
``u_usmon``  623               659                36.4         1            2             56                     688
``u_usq``    898               898                -0.1         8            8             26,831                 26,831
``u_host``   2,158             2,274              116.2        11           25            9,139                  56,093
Whole build  13,390            14,019             628.8        81           136           148,784                210,311
============ ================= ================== ============ ============ ============= ====================== =======================

What still grows is the LLID index itself, which widens from 6 to 9 bits in
every pipeline register, comparator and FIFO entry that carries it, and the
read multiplexers of the RAM wrappers. The deepest 1R1W macro of the kit holds
128 words, so a per-LLID 1R1W table of 512 entries is read through a four-way
multiplexer, and the counter table of ``gep_host`` is read through an
eight-way one over its 2,048-word macros. The scheduler keeps its calendar
slot pointers in a RAM and its broadcast entry in registers beside its tables,
so that each of its tables is exactly as deep as the LLID count.

Slack by unit
~~~~~~~~~~~~~

The table gives the worst slack under ideal clocks of the paths that end
inside each unit instance, from ``units.txt`` of each build, and the worst
setup slack of the unit synthesized alone. In the ONU build the upstream
buffer is the instance ``u_egress``.

============== ============= ============= ============== ============= ========================
Unit           Alone (ps)    OLT, 64 (ps)  OLT, 512 (ps)  ONU, 64 (ps)  Measured by
============== ============= ============= ============== ============= ========================
``gep_rs``     456.4         448.9         547.0          947.4         ``make synth UNIT=rs``
``gep_mac``    300.6         447.1         510.4          530.1         ``make synth UNIT=mac``
``gep_dsq``    115.6         774.4         795.9                        ``make synth UNIT=dsq``
``gep_dss``    16.1          470.5         470.5                        ``make synth UNIT=dss``
``gep_mpcp``   281.9         757.2         318.4          753.3         ``make synth UNIT=mpcp``
``gep_dba``    393.5         396.4         284.6                        ``make synth UNIT=dba``
``gep_usched`` 10.3          659.6         664.8                        ``make synth UNIT=usched``
``gep_usmon``  45.8          351.3         661.7                        ``make synth UNIT=usmon``
``gep_usq``    883.7         715.7         796.1          1,152.0       ``make synth UNIT=usq``
``gep_host``   126.6         493.2         253.6          510.0         ``make synth UNIT=host``
``gep_ogate``  155.3                                      294.3         ``make synth UNIT=ogate``
``gep_orpt``   66.1                                       59.5          ``make synth UNIT=orpt``
``gep_crypt``  282.3         430.8         329.2          631.6         ``make synth UNIT=crypt``
============== ============= ============= ============== ============= ========================

The build columns are measured by ``make synth VARIANT=olt LLIDS=64``,
``make synth VARIANT=olt LLIDS=512`` and ``make synth VARIANT=onu LLIDS=64``.
Every build column comes from the RTL of release 1.2.

Unit port paths
~~~~~~~~~~~~~~~

Every unit meets the 40 % port budget of ``syn/unit.sdc`` alone. The table
gives the paths from the time ports of ``gep_dba``, alone and in the builds.
The column for the unit alone is the worst path to each end point, from
``endpoints.txt``. In both builds
``now`` comes from the time register of ``gep_mpcp`` and ``timeline_end``
from ``next_free`` of ``gep_usched``, and the figures are written to
``paths.txt`` when ``PATHS`` names the start cells and the end pin, as in
``PATHS='u_mpcp/u_time/* {u_dba/ahead_stop$_DFF_PN0_/D}' make synth
VARIANT=olt LLIDS=64``.

============ ============================================== ========== ============= ==============
Unit         Path                                           Alone (ps) OLT, 64 (ps)  OLT, 512 (ps)
============ ============================================== ========== ============= ==============
``gep_dba``  ``now`` to ``ahead_stop``                      776.9      1,703.1       1,772.9
``gep_dba``  ``timeline_end`` to ``ahead_stop``             776.9      1,798.3       1,741.1
``gep_dba``  ``now`` to ``disc_due``                        593.5      1,554.4       1,631.2
``gep_dba``  ``now`` to ``cycle_reload``                    630.8      1,518.6       1,630.2
``gep_dba``  ``now`` to ``since_q`` (elapsed time)          642.9      1,578.2       1,612.9
============ ============================================== ========== ============= ==============

Alone, the worst path to ``ahead_stop`` starts at ``now``, so the
``timeline_end`` row repeats that figure as a bound.

Clock crossing
~~~~~~~~~~~~~~

The register bridge is the only path between ``pclk`` and ``clk``. Each
direction is bounded to one core period (3,200 ps) of data path, and the
worst path of each direction is written to ``crossing.txt``.

============== =============================== =============================== ====================================
Build          ``pclk`` to ``clk`` slack (ps)  ``clk`` to ``pclk`` slack (ps)  Measured by
============== =============================== =============================== ====================================
OLT, 64 LLIDs  3,001.9                         2,941.5                         ``make synth VARIANT=olt LLIDS=64``
OLT, 512 LLIDs 3,001.9                         2,963.4                         ``make synth VARIANT=olt LLIDS=512``
ONU, 64 LLIDs  2,992.6                         2,882.7                         ``make synth VARIANT=onu``
============== =============================== =============================== ====================================

Every crossing path of both builds meets its bound at the slow corner in synthesis.

Layout
------

Every layout runs the stock flow with the router from ``syn/pnr/config.mk``.
Setup is timed at the slow (WC) corner and hold at the fast (BC) corner of the
kit, after extraction of the routed wires. The ONU build is laid out whole
against ``syn/constraints.sdc``. The OLT build has about 90,000 cells at 512
LLIDs and 86,000 at 64, past the 40,000 up to which a block is laid out whole,
so each of its eleven units is laid out on its own against ``syn/unit.sdc``. A
unit is synthesized at its default parameters, which are those of its
instance in the 512-LLID build. The logic of the OLT top level itself (the
core reset synchronizer, the core-ready register and the wiring between the
units) is not laid out.

After each layout ``syn/pnr/check_layout.py`` reads the reports and fails on a
missing report or section, on a line that it cannot parse, on any router DRC
violation, wiring fault or net without wire, on a clock other than ``clk`` at
3.2 ns, ``pclk`` at 10 ns and ``gmii_rx_clk`` at 8 ns, on a clock that does
not come from a port of its own that drives a clock tree, on a register clock
pin that no clock reaches, and on negative slack in any path group. ``make
pnr`` fails when the check fails.

OLT units
~~~~~~~~~

All eleven units are laid out on the RTL with the dual-rate upstream as it
landed, and every one passes the check. Cells are the standard cells of the
routed netlist, with the tie cells and buffers that the layout adds and
without fill and tap cells. The slack is the lowest over the path
groups of the unit. A net counts as routed when it has wire and the wiring
check finds no open, dead end or ring on it.

============== ====== ====== ========== ================ =============== ================ ==================================
Unit           Cells  Macros Router DRC Setup, slow (ps) Hold, fast (ps) Nets routed      Measured by
============== ====== ====== ========== ================ =============== ================ ==================================
``gep_rs``     3,914  0      0          1,536.5          24.6            4,079 of 4,079   ``make pnr VARIANT=olt UNIT=rs``
``gep_mac``    6,855  0      0          366.4            27.6            7,269 of 7,269   ``make pnr VARIANT=olt UNIT=mac``
``gep_dsq``    31,709 46     0          36.4             28.8            33,575 of 33,575 ``make pnr VARIANT=olt UNIT=dsq``
``gep_dss``    17,950 15     0          120.4            18.6            19,558 of 19,558 ``make pnr VARIANT=olt UNIT=dss``
``gep_mpcp``   29,232 9      0          165.3            20.4            30,556 of 30,556 ``make pnr VARIANT=olt UNIT=mpcp``
``gep_dba``    13,278 22     0          373.7            20.1            15,024 of 15,024 ``make pnr VARIANT=olt UNIT=dba``
``gep_usched`` 12,971 9      0          159.9            20.3            14,289 of 14,289 ``make pnr VARIANT=olt UNIT=usched``
``gep_usmon``  7,265  2      0          111.3            30.4            7,762 of 7,762   ``make pnr VARIANT=olt UNIT=usmon``
``gep_usq``    7,774  8      0          1,487.1          27.4            8,195 of 8,195   ``make pnr VARIANT=olt UNIT=usq``
``gep_host``   35,176 25     0          29.1             18.3            38,709 of 38,709 ``make pnr VARIANT=olt UNIT=host``
``gep_crypt``  40,096 8      0          1,019.0          18.9            41,474 of 41,474 ``make pnr VARIANT=olt UNIT=crypt``
============== ====== ====== ========== ================ =============== ================ ==================================

``gep_host`` and ``gep_rs`` are the units with two clocks, and each of their
clocks has its own clock tree. Their figures by path group are these:

============= ======================================= ================ ===============
Unit          Path group                              Setup, slow (ps) Hold, fast (ps)
============= ======================================= ================ ===============
``gep_host``  ``clk``                                 29.1             18.3
``gep_host``  ``pclk``                                5,227.5          33.4
``gep_host``  Bridge crossing (``path delay``)        1,869.5          not timed
``gep_host``  Recovery and removal (``asynchronous``) 9,749.0          45.5
``gep_rs``    ``clk``                                 1,536.5          24.6
``gep_rs``    ``gmii_rx_clk``                         4,774.8          30.7
``gep_rs``    Recovery and removal (``asynchronous``) 3,053.9          37.2
============= ======================================= ================ ===============

The GMII receive clock of ``gep_rs`` and ``clk`` are asynchronous clock
groups in ``syn/unit.sdc``, so no path between them is timed. Every such path
passes the synchronizer wrapper or a reset synchronizer.

``gep_host`` met setup by only 29.1 ps, on the path from its ``cnt_evt``
input port into the lost-event count of the counter unit. Most of that path's
delay is a chain of hold buffers that the layout puts on the input net, to
cover the insertion delay of the clock tree against the 50 ps minimum input
delay. A first layout with the same settings as the other units missed setup
by 50.4 ps on that path, so ``syn/pnr/config.mk`` keeps 100 ps of setup slack
in hand through the repairs of ``gep_host`` alone.

The port delays of ``syn/unit.sdc`` count from the clock at the unit's clock
port, as those of the block constraints do. The insertion delay of the unit's
own clock tree (from about 80 ps to over 400 ps at the registers of these
units) is therefore added to the budget of every input path and taken from
that of every output path, and the layout puts hold buffers on the inputs to
cover it against the 50 ps minimum delay. An input path of a unit can
therefore meet after layout by more than it does in synthesis under ideal
clocks.

ONU build
~~~~~~~~~

``make pnr VARIANT=onu`` lays out the ONU build whole, ``gep_crypt``
included, here on the dual-rate RTL as it landed. The ONU build has no GMII
port, so ``clk`` and ``pclk`` are its only clocks. Every net is routed,
the router leaves no DRC violation and no antenna violation, and no path
group has negative slack.

============================== =================== ========================
Figure                         ONU build, 64 LLIDs Measured by
============================== =================== ========================
Cells                          96,857              ``make pnr VARIANT=onu``
Macros                         25                  ``make pnr VARIANT=onu``
Router DRC violations          0                   ``make pnr VARIANT=onu``
Nets routed                    99,377 of 99,377    ``make pnr VARIANT=onu``
Worst setup slack, slow corner +684.3 ps           ``make pnr VARIANT=onu``
Worst hold slack, fast corner  +17.5 ps            ``make pnr VARIANT=onu``
============================== =================== ========================

The router used to leave about 2,000 violations at the pins of the register
file macros, whose pins are short M4 stubs beside the macros' own M4 rails.
``syn/pnr/macro_pins.tcl`` blocks M5 over a thin strip along each macro's pin
edge, so that each pin is reached by an M4 wire from outside the macro.
