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
period, so a negative slack on a path that starts or ends at a unit port need
not appear in a build. Both files hold every net to a 320 ps slew and 32
loads. You can repeat any row with the command in its last column. The figures
are then written to ``build/synth/<name>/report.txt``, the area of every
instance to ``hierarchy.txt`` and the worst slack inside every instance to
``units.txt`` in the same folder.

============== ===== ====================== ==================== ====== ================= ====================================
Build or unit  LLIDs Worst setup slack (ps) Standard cells (µm²) Macros Macro area (µm²)  Measured by
============== ===== ====================== ==================== ====== ================= ====================================
OLT build      64    35.9                   13,477               79     149,528           ``make synth VARIANT=olt LLIDS=64``
OLT build      512   83.0                   14,255               145    211,463           ``make synth VARIANT=olt LLIDS=512``
ONU build      64    -147.2                 8,424                25     37,896            ``make synth VARIANT=onu LLIDS=64``
``gep_rs``     512   636.5                  339                  0      0                 ``make synth UNIT=rs``
``gep_mac``    512   88.8                   875                  0      0                 ``make synth UNIT=mac``
``gep_dsq``    512   43.3                   2,153                46     111,176           ``make synth UNIT=dsq``
``gep_dss``    512   -15.3                  2,205                24     5,255             ``make synth UNIT=dss``
``gep_mpcp``   512   132.6                  3,136                9      2,477             ``make synth UNIT=mpcp``
``gep_dba``    512   -50.4                  1,071                22     6,467             ``make synth UNIT=dba``
``gep_usched`` 512   54.8                   767                  9      2,477             ``make synth UNIT=usched``
``gep_usmon``  512   37.1                   694                  2      688               ``make synth UNIT=usmon``
``gep_usq``    512   -255.8                 907                  8      26,831            ``make synth UNIT=usq``
``gep_host``   512   213.8                  2,734                25     56,093            ``make synth UNIT=host``
``gep_ogate``  512   23.2                   1,231                2      550               ``make synth UNIT=ogate``
``gep_orpt``   512   -298.0                 2,796                12     28,207            ``make synth UNIT=orpt``
============== ===== ====================== ==================== ====== ================= ====================================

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
13,477 µm² to 14,255 µm², which is 5.8 %. The target is growth under 5 %, so
it is not met. The table gives the area of every unit instance in both builds,
from ``hierarchy.txt`` of ``make synth VARIANT=olt LLIDS=64`` and
``LLIDS=512``. The top level holds the few cells that the instances leave
out.

============ ================= ================== ============ ============ ============= ====================== =======================
Instance     Cells at 64 (µm²) Cells at 512 (µm²) Growth (µm²) Macros at 64 Macros at 512 Macro area at 64 (µm²) Macro area at 512 (µm²)
============ ================= ================== ============ ============ ============= ====================== =======================
``u_rs``     318               317                -1.3         0            0             0                      0
``u_mac``    916               914                -1.0         0            0             0                      0
``u_dsq``    1,967             2,042              74.7         37           46            108,562                111,176
``u_dss``    1,881             2,163              282.2        6            24            1,651                  5,255
``u_mpcp``   2,947             3,088              140.9        3            9             541                    2,477
``u_dba``    950               1,057              106.5        7            22            1,143                  6,467
``u_usched`` 711               737                26.4         6            9             1,605                  2,477
``u_usmon``  614               653                39.3         1            2             56                     688
``u_usq``    899               899                0.0          8            8             26,831                 26,831
``u_host``   2,158             2,280              121.2        11           25            9,139                  56,093
Whole build  13,477            14,255             777.7        79           145           149,528                211,463
============ ================= ================== ============ ============ ============= ====================== =======================

The growth has three sources. The largest single one is the calendar of
``gep_dss``, whose slot head and tail pointers are held in flops and widen
with the LLID index (``u_dss/u_list`` alone grows by about 180 µm²). The
read multiplexers of the RAM wrappers grow next, because the deepest 1R1W
macro of the kit holds 128 words, so every per-LLID 1R1W table of 512 entries
is read through a four-way multiplexer, and the counter table of ``gep_host``
is read through an eight-way one over its 2,048-word macros. The rest is the
LLID index itself, which widens from 6 to 9 bits in every pipeline register
and FIFO that carries it (the build has 22,262 register bits at 64 LLIDs and
23,170 at 512).

Slack by unit
~~~~~~~~~~~~~

The table gives the worst slack under ideal clocks of the paths that end
inside each unit instance, from ``units.txt`` of each build, and the worst
setup slack of the unit synthesized alone. In the ONU build the upstream
buffer is the instance ``u_egress``.

============== ============= ============= ============== ============= ========================
Unit           Alone (ps)    OLT, 64 (ps)  OLT, 512 (ps)  ONU, 64 (ps)  Measured by
============== ============= ============= ============== ============= ========================
``gep_rs``     636.5         779.2         757.1          1,074.8       ``make synth UNIT=rs``
``gep_mac``    88.8          517.0         484.4          486.6         ``make synth UNIT=mac``
``gep_dsq``    43.3          934.0         897.3                        ``make synth UNIT=dsq``
``gep_dss``    -15.3         467.8         395.4                        ``make synth UNIT=dss``
``gep_mpcp``   132.6         362.9         153.2          610.5         ``make synth UNIT=mpcp``
``gep_dba``    -50.4         295.8         383.5                        ``make synth UNIT=dba``
``gep_usched`` 54.8          421.0         341.0                        ``make synth UNIT=usched``
``gep_usmon``  37.1          35.9          835.6                        ``make synth UNIT=usmon``
``gep_usq``    -255.8        291.4         324.5          1,349.6       ``make synth UNIT=usq``
``gep_host``   213.8         630.0         459.8          620.1         ``make synth UNIT=host``
``gep_ogate``  23.2                                       -147.2        ``make synth UNIT=ogate``
``gep_orpt``   -298.0                                     264.0         ``make synth UNIT=orpt``
============== ============= ============= ============== ============= ========================

The build columns are measured by ``make synth VARIANT=olt LLIDS=64``,
``make synth VARIANT=olt LLIDS=512`` and ``make synth VARIANT=onu LLIDS=64``.

Unit port paths
~~~~~~~~~~~~~~~

Four units fail alone against the 40 % port budget of ``syn/unit.sdc``. The
table gives each failing path and the slack of the same path in the builds
that contain the unit. The build figures are written to ``paths.txt`` when
``PATHS`` names the start cells and the end pin, for example
``PATHS='u_mpcp/u_time/* {u_dba/ahead_stop$_DFF_PN0_/D}' make synth
VARIANT=olt LLIDS=64``.

============ ================================================= ========== ============= ============== =============
Unit         Path                                              Alone (ps) OLT, 64 (ps)  OLT, 512 (ps)  ONU, 64 (ps)
============ ================================================= ========== ============= ============== =============
``gep_dss``  ``now`` to the refill stage (``u_svc/elapsed3``)   -15.3      616.5         723.4
``gep_dba``  ``now`` to ``ahead_stop``                          -50.4      709.9         654.9
``gep_usq``  ``rx_beat`` to the write queue (``wq_mem``)        -255.8     999.2         1,049.2
``gep_orpt`` ``grant_exec`` to ``u_tx/margin_end_tq``           -298.0                                   727.5
============ ================================================= ========== ============= ============== =============

In the builds ``now`` comes from the time register of ``gep_mpcp``,
``rx_beat`` from the receive register of ``gep_mac`` and ``grant_exec`` from
``gep_ogate``. The ONU build stores no frames in ``gep_usq``, so that path
exists only in the OLT build. ``gep_orpt`` alone also fails on an internal
path, ``u_tx/room_from_grant`` to ``u_tx/words_to_read``, by 284.2 ps, which
has 279.5 ps of slack in the ONU build.

Clock crossing
~~~~~~~~~~~~~~

The register bridge is the only path between ``pclk`` and ``clk``. Each
direction is bounded to one core period (3,200 ps) of data path, and the
worst path of each direction is written to ``crossing.txt``.

============== =============================== =============================== ====================================
Build          ``pclk`` to ``clk`` slack (ps)  ``clk`` to ``pclk`` slack (ps)  Measured by
============== =============================== =============================== ====================================
OLT, 64 LLIDs  3,001.9                         2,887.6                         ``make synth VARIANT=olt LLIDS=64``
OLT, 512 LLIDs 3,001.8                         2,897.2                         ``make synth VARIANT=olt LLIDS=512``
ONU, 64 LLIDs  2,996.9                         2,882.8                         ``make synth VARIANT=onu LLIDS=64``
============== =============================== =============================== ====================================

Failing paths of the builds
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The OLT builds at 64 and 512 LLIDs meet the clock. The ONU build misses it
by 147.2 ps on a path inside ``gep_ogate``, from ``u_ogate/released_count``
to ``u_ogate/list``, measured by ``make synth VARIANT=onu LLIDS=64``.
