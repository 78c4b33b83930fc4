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
OLT build      64    184.3                  19,727               86     150,160           ``make synth VARIANT=olt LLIDS=64``
OLT build      512   83.0                   20,412               144    218,516           ``make synth VARIANT=olt LLIDS=512``
ONU build      64    200.9                  13,316               25     37,896            ``make synth VARIANT=onu``
``gep_rs``     512   153.0                  523                  0      0                 ``make synth UNIT=rs``
``gep_mac``    512   297.0                  933                  0      0                 ``make synth UNIT=mac``
``gep_dsq``    512   98.7                   2,377                46     111,176           ``make synth UNIT=dsq``
``gep_dss``    512   -123.3                 2,076                15     4,103             ``make synth UNIT=dss``
``gep_mpcp``   512   17.0                   3,307                9      2,477             ``make synth UNIT=mpcp``
``gep_dba``    512   527.1                  1,154                22     6,467             ``make synth UNIT=dba``
``gep_usched`` 512   74.8                   1,342                9      2,477             ``make synth UNIT=usched``
``gep_usmon``  512   52.8                   760                  2      688               ``make synth UNIT=usmon``
``gep_usq``    512   799.6                  927                  8      26,831            ``make synth UNIT=usq``
``gep_host``   512   212.4                  2,852                25     56,093            ``make synth UNIT=host``
``gep_ogate``  512   105.7                  1,321                2      550               ``make synth UNIT=ogate``
``gep_orpt``   512   75.1                   2,847                12     28,207            ``make synth UNIT=orpt``
``gep_crypt``  512   375.1                  4,829                8      8,204             ``make synth UNIT=crypt``
============== ===== ====================== ==================== ====== ================= ====================================

The rows of both builds and of ``gep_dsq``, ``gep_dss`` and ``gep_crypt``
were measured on the RTL of release 1.2.3, those of ``gep_dba`` and
``gep_usched`` on that of release 1.2.2, and the other rows on that of
release 1.2.1, which the later releases leave unchanged in those units. The
worst path of the OLT build runs from local time in ``gep_mpcp`` into the
late-GATE register of the transmit stage of ``gep_dss``, with +184.3 ps at
64 LLIDs and +83.0 ps at 512. The worst path of the ONU build runs inside
the REPORT unit of ``gep_orpt``, from a stage register into a queue sum
(+200.9 ps).

A unit alone meets the 40 % port budgets of ``syn/unit.sdc`` except
``gep_dss``, whose path from its ``now_loaded`` port through the calendar's
restart into the next slot end misses it by 123.3 ps. Its worst path between
registers has 236.1 ps. In both builds ``now_loaded`` comes from a register
of ``gep_mpcp``, and the layout of ``gep_dss`` against the same budgets meets
setup by 37.1 ps (below). ``gep_mpcp`` alone has 17.0 ps, on a path from an
input port, and 875.5 ps between registers.

Synthesis times the release of the resets after layout only. Before
placement the reset nets are not yet buffered, so every recovery and removal
check is left out of ``make synth``, and ``make pnr`` times them at both
corners (below).

``gep_crypt`` is synthesized alone in its OLT configuration.
Its key table (513 x 256 bits) takes two ``fakeram7_256x256`` and one
``fakeram7_64x256``, and its key-state table (513 x 37 bits) four
``fakeregfile_128x64`` and one ``fakeregfile_32x46``. Its worst path is one
AES round of an engine, from its state register back into it. The synthesis
script takes no parameter for a unit, so the ONU configuration of
``gep_crypt`` is not synthesized as a whole. Its two parts were synthesized
alone. The receive path with its registers (``make synth UNIT=crypt_onu``)
takes 1,001 µm² with 522.7 ps of slack. The keystream contexts with their
engines and banks (``make synth UNIT=crypt_ks``) take 3,487 µm² with 156.7 ps
of slack, and alone they also meet the 40 % port budgets.

Encryption engine
~~~~~~~~~~~~~~~~~

One AES-128 engine (``gep_crypt_engine``, one round and its key step between
registers) is synthesized alone to confirm that a round fits the clock.

============================= ========== ============ ========== ==============================
S-box                         Slack (ps) Cells (µm²)  Registers  Measured by
============================= ========== ============ ========== ==============================
GF((2^4)^2) inverse           1,450.6    613          260        ``make synth UNIT=crypt_engine``
lookup table (replaced)       1,515.4    975          260        ``make synth UNIT=crypt_engine``
============================= ========== ============ ========== ==============================

The slack is ``internal_wns_ps``, the worst path between the engine's own
registers. The engine takes its block and first round key from its ports
into its registers, so no input port reaches the round. It hands its result
to the keystream bank straight from the last round, so alone it also has a
path from its state register through one round to the ``result`` port,
which meets the 40 % output budget by 0.8 ps. In ``gep_crypt`` that path
ends at a register. The lookup-table row was measured on an earlier engine,
which added the first round key in its first round and was replaced.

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
19,727 µm² to 20,412 µm², which is 3.5 %, so the target of growth under 5 %
is met. Runs of the same RTL have moved single instances by up to 15 µm². The
table gives the area of every unit instance in both builds, from
``hierarchy.txt`` of ``make synth VARIANT=olt LLIDS=64`` and ``LLIDS=512``.
The top level holds the few cells that the instances leave out.

============ ================= ================== ============ ============ ============= ====================== =======================
Instance     Cells at 64 (µm²) Cells at 512 (µm²) Growth (µm²) Macros at 64 Macros at 512 Macro area at 64 (µm²) Macro area at 512 (µm²)
============ ================= ================== ============ ============ ============= ====================== =======================
``u_rs``     492               494                1.4          0            0             0                      0
``u_mac``    974               976                1.4          0            0             0                      0
``u_dsq``    2,187             2,239              51.4         37           46            108,562                111,176
``u_dss``    1,859             2,009              149.9        8            15            907                    4,103
``u_mpcp``   3,125             3,219              94.7         3            9             541                    2,477
``u_dba``    1,035             1,138              103.4        7            22            1,143                  6,467
``u_usched`` 1,271             1,293              22.4         6            9             1,605                  2,477
``u_usmon``  698               712                13.9         1            2             56                     688
``u_usq``    922               925                2.4          8            8             26,831                 26,831
``u_host``   2,228             2,363              134.8        11           25            9,139                  56,093
``u_crypt``  4,771             4,876              105.3        5            8             1,376                  8,204
Whole build  19,686            20,352             666.0        86           144           150,160                218,516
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
``gep_rs``     153.0         477.9         770.4          1,016.4       ``make synth UNIT=rs``
``gep_mac``    297.0         510.7         495.6          528.7         ``make synth UNIT=mac``
``gep_dsq``    98.7          870.9         689.1                        ``make synth UNIT=dsq``
``gep_dss``    -123.3        470.5         447.4                        ``make synth UNIT=dss``
``gep_mpcp``   17.0          748.8         267.1          654.7         ``make synth UNIT=mpcp``
``gep_dba``    527.1         450.0         459.4                        ``make synth UNIT=dba``
``gep_usched`` 74.8          663.6         756.8                        ``make synth UNIT=usched``
``gep_usmon``  52.8          502.4         714.2                        ``make synth UNIT=usmon``
``gep_usq``    799.6         644.7         753.5          1,455.5       ``make synth UNIT=usq``
``gep_host``   212.4         423.9         292.2          435.0         ``make synth UNIT=host``
``gep_ogate``  105.7                                      336.5         ``make synth UNIT=ogate``
``gep_orpt``   75.1                                       200.9         ``make synth UNIT=orpt``
``gep_crypt``  375.1         342.0         500.1          624.0         ``make synth UNIT=crypt``
============== ============= ============= ============== ============= ========================

The build columns are measured by ``make synth VARIANT=olt LLIDS=64``,
``make synth VARIANT=olt LLIDS=512`` and ``make synth VARIANT=onu LLIDS=64``.

Clock crossings
~~~~~~~~~~~~~~~

Two crossings leave ``clk``: the register bridge to ``pclk`` in both builds,
and the receive FIFO of the 1 Gb/s path from ``gmii_rx_clk`` in the OLT build.
Each direction of each crossing is bounded to one core period (3,200 ps) of
data path, with clock latency ignored and no hold check, and the worst path of
each direction is written to ``crossing.txt``.

============== =========== =========== ================= ================= ====================================
Build          pclk to clk clk to pclk gmii_rx_clk to    clk to            Measured by
               (ps)        (ps)        clk (ps)          gmii_rx_clk (ps)
============== =========== =========== ================= ================= ====================================
OLT, 64 LLIDs  3,001.9     2,881.0     1,128.6           2,983.9           ``make synth VARIANT=olt LLIDS=64``
OLT, 512 LLIDs 3,001.9     2,798.9     1,406.4           2,895.7           ``make synth VARIANT=olt LLIDS=512``
ONU, 64 LLIDs  3,005.0     2,825.2                                         ``make synth VARIANT=onu``
============== =========== =========== ================= ================= ====================================

The worst GMII path runs from a FIFO word, written on ``gmii_rx_clk``, into
the burst-gap count of ``gep_rs``. Every crossing path of both builds meets
its bound at the slow corner in synthesis, and ``make synth`` fails when the
timer's constraint check finds an unconstrained end point or a port without
both delays.

Layout
------

Every layout runs the stock flow with the router from ``syn/pnr/config.mk``.
Setup and recovery are timed at the slow (WC) corner and hold and removal at
the fast (BC) corner of the kit, after extraction of the routed wires. The ONU
build is laid out whole against ``syn/constraints.sdc``. The OLT build has
about 90,000 cells at 512 LLIDs and 86,000 at 64, past the 40,000 up to which
a block is laid out whole, so each of its eleven units is laid out on its own
against ``syn/unit.sdc``. A unit is synthesized at its default parameters,
which are those of its instance in the 512-LLID build. The logic of the OLT
top level itself (the core reset synchronizer, the core-ready register and the
wiring between the units) is not laid out.

After each layout ``syn/pnr/check_layout.py`` reads the reports and fails on a
missing report or section, on a line that it cannot parse, on any router DRC
violation, wiring fault or net without wire, on a clock other than ``clk`` at
3.2 ns, ``pclk`` at 10 ns and ``gmii_rx_clk`` at 8 ns, on a clock that does
not come from a port of its own that drives a clock tree, on a register clock
pin that no clock reaches, on any warning of the timer's constraint check, and
on negative slack in any path group. ``make pnr`` fails when the check fails.

OLT units
~~~~~~~~~

``gep_dsq``, ``gep_dss`` and ``gep_crypt`` are laid out on the RTL of
release 1.2.3, ``gep_dba`` and ``gep_usched`` on that of release 1.2.2, and
the other six units on that of release 1.2.1, which the later releases leave
unchanged in them. Every one passes the check. Cells are the standard cells of the routed netlist, with the
tie cells and buffers that the layout adds and without fill and tap cells. The
setup and hold columns give the ``clk`` path group. A net counts as routed
when it has wire and the wiring check finds no open, dead end or ring on it.

============== ====== ====== ========== ================ =============== ================ ==================================
Unit           Cells  Macros Router DRC Setup, slow (ps) Hold, fast (ps) Nets routed      Measured by
============== ====== ====== ========== ================ =============== ================ ==================================
``gep_rs``     3,855  0      0          1,487.6          24.1            4,020 of 4,020   ``make pnr VARIANT=olt UNIT=rs``
``gep_mac``    6,900  0      0          359.4            26.3            7,314 of 7,314   ``make pnr VARIANT=olt UNIT=mac``
``gep_dsq``    32,410 46     0          120.1            24.7            34,278 of 34,278 ``make pnr VARIANT=olt UNIT=dsq``
``gep_dss``    19,202 15     0          37.1             18.1            20,858 of 20,858 ``make pnr VARIANT=olt UNIT=dss``
``gep_mpcp``   29,026 9      0          425.1            22.0            30,346 of 30,346 ``make pnr VARIANT=olt UNIT=mpcp``
``gep_dba``    13,721 22     0          275.2            20.0            15,468 of 15,468 ``make pnr VARIANT=olt UNIT=dba``
``gep_usched`` 13,456 9      0          60.5             22.4            14,773 of 14,773 ``make pnr VARIANT=olt UNIT=usched``
``gep_usmon``  6,956  2      0          120.9            29.5            7,454 of 7,454   ``make pnr VARIANT=olt UNIT=usmon``
``gep_usq``    8,007  8      0          1,395.7          26.3            8,427 of 8,427   ``make pnr VARIANT=olt UNIT=usq``
``gep_host``   35,204 25     0          11.5             16.3            38,742 of 38,742 ``make pnr VARIANT=olt UNIT=host``
``gep_crypt``  39,975 8      0          826.8            18.3            41,337 of 41,337 ``make pnr VARIANT=olt UNIT=crypt``
============== ====== ====== ========== ================ =============== ================ ==================================

The core reset ``rst_n`` of a unit is the top level's synchronized reset and
clears the unit's registers directly, so its release is timed at every
register that it reaches, as recovery at the slow corner and removal at the
fast corner. ``presetn`` and ``gmii_rx_rst_n`` reach only reset synchronizers
and are not timed. The recovery and removal figures are the worst of the
unit's ``asynchronous`` path group, which also holds the resets that the
unit's own synchronizers drive.

============== ========================== =========================
Unit           Recovery, slow (ps)        Removal, fast (ps)
============== ========================== =========================
``gep_rs``     1,697.3                    34.9
``gep_mac``    1,596.2                    40.4
``gep_dsq``    875.1                      263.9
``gep_dss``    1,211.7                    97.0
``gep_mpcp``   1,406.9                    73.3
``gep_dba``    1,557.2                    87.4
``gep_usched`` 1,511.0                    57.1
``gep_usmon``  1,562.0                    45.2
``gep_usq``    1,451.2                    97.2
``gep_host``   1,110.2                    37.7
``gep_crypt``  1,279.7                    88.4
============== ========================== =========================

``gep_host`` and ``gep_rs`` are the units with two clocks, and each of their
clocks has its own clock tree. Their other path groups are these:

============= ======================================= ================ ===============
Unit          Path group                              Setup, slow (ps) Hold, fast (ps)
============= ======================================= ================ ===============
``gep_host``  ``pclk``                                5,380.4          30.9
``gep_host``  Bridge crossing (``path delay``)        1,876.2          not timed
``gep_rs``    ``gmii_rx_clk``                         4,774.1          30.8
``gep_rs``    GMII crossing (``path delay``)          1,758.8          not timed
============= ======================================= ================ ===============

``gep_host`` meets setup by only 11.5 ps, with 100 ps of setup slack kept in
hand through its layout repairs (``SETUP_SLACK_MARGIN`` in
``syn/pnr/config.mk``), on the path from its ``cnt_evt`` input port into the
lost-event count of the counter unit. Most of that path's delay is a chain of
hold buffers that the layout puts on the input net, to cover the insertion
delay of the clock tree against the 50 ps minimum input delay. ``gep_dsq``
keeps the same 100 ps in hand for its path from the ``rd_req`` port into a
queue table macro, which is made mostly of such hold buffers too.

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
included, on the RTL of release 1.2.3. The ONU build has no GMII port, so
``clk`` and ``pclk`` are its only clocks. Every net is routed, the router
leaves no DRC violation and no antenna violation, and no path group has
negative slack.

============================== =================== ========================
Figure                         ONU build, 64 LLIDs Measured by
============================== =================== ========================
Cells                          98,093              ``make pnr VARIANT=onu``
Macros                         25                  ``make pnr VARIANT=onu``
Router DRC violations          0                   ``make pnr VARIANT=onu``
Nets routed                    100,635 of 100,635  ``make pnr VARIANT=onu``
Worst setup slack, slow corner +398.1 ps           ``make pnr VARIANT=onu``
Worst hold slack, fast corner  +15.4 ps            ``make pnr VARIANT=onu``
Recovery, slow corner          +2,375.0 ps         ``make pnr VARIANT=onu``
Removal, fast corner           +52.4 ps            ``make pnr VARIANT=onu``
Bridge crossing                +2,887.0 ps         ``make pnr VARIANT=onu``
============================== =================== ========================

The router used to leave about 2,000 violations at the pins of the register
file macros, whose pins are short M4 stubs beside the macros' own M4 rails.
``syn/pnr/macro_pins.tcl`` blocks M5 over a thin strip along each macro's pin
edge, so that each pin is reached by an M4 wire from outside the macro.
