Measured results
================

Synthesis
---------

Both builds and every unit are synthesized at the slow corner of the ASAP7
PDK (RVT cells, SS libraries) against the 3.2 ns core clock. The RAM macros
are black boxes, so the standard-cell area excludes them and the macro column
counts their instances. The worst setup slack is the lower of two timings made
by synthesis, one with its estimate of the layout's wires and clock tree and
one under ideal clocks. Hold is not timed in synthesis.

A whole build is constrained by ``syn/constraints.sdc``. A unit is synthesized
alone with its default parameters, which select the OLT configuration with 512
LLIDs, against ``syn/unit.sdc``. That file gives every unit port 40 % of the
period, so a negative slack on a path that starts or ends at a unit port need
not appear in a build. You can repeat any row with the command in its last
column, and the figures are then written to ``build/synth/<name>/report.txt``.

============== ===== ====================== ==================== ====== ====================================
Build or unit  LLIDs Worst setup slack (ps) Standard cells (µm²) Macros Measured by
============== ===== ====================== ==================== ====== ====================================
OLT build      64    -195.4                 13,383               116    ``make synth VARIANT=olt LLIDS=64``
OLT build      512   -210.1                 14,731               281    ``make synth VARIANT=olt LLIDS=512``
ONU build      64    -239.1                 8,448                47     ``make synth VARIANT=onu LLIDS=64``
``gep_rs``     512   636.5                  339                  0      ``make synth UNIT=rs``
``gep_mac``    512   104.1                  873                  0      ``make synth UNIT=mac``
``gep_dsq``    512   105.2                  2,124                52     ``make synth UNIT=dsq``
``gep_dss``    512   -167.2                 2,118                30     ``make synth UNIT=dss``
``gep_mpcp``   512   100.2                  3,100                12     ``make synth UNIT=mpcp``
``gep_dba``    512   -52.4                  1,036                22     ``make synth UNIT=dba``
``gep_usched`` 512   35.8                   757                  10     ``make synth UNIT=usched``
``gep_usmon``  512   51.4                   689                  2      ``make synth UNIT=usmon``
``gep_usq``    512   -242.1                 899                  8      ``make synth UNIT=usq``
``gep_host``   512   361.9                  3,319                145    ``make synth UNIT=host``
``gep_ogate``  512   16.9                   1,223                2      ``make synth UNIT=ogate``
``gep_orpt``   512   -101.5                 2,814                12     ``make synth UNIT=orpt``
============== ===== ====================== ==================== ====== ====================================

Area scaling
~~~~~~~~~~~~

From 64 to 512 LLIDs the standard-cell area of the OLT build grows from
13,383 µm² to 14,731 µm², which is 10.1 %. The target is growth under 5 %, so
it is not met.

Failing paths of the builds
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The builds miss the clock on the paths below, one row for each group of
endpoints with its worst path. Neither ``gep_rs`` nor ``gep_mac`` holds a
failing path.

============== ================================= ========================================================================= ==========
Build          Start point                       End point                                                                 Slack (ps)
============== ================================= ========================================================================= ==========
OLT, 64 LLIDs  ``u_dss.ret_state[25]``           ``u_dss.ret_product[30]``                                                 -195.4
OLT, 64 LLIDs  ``u_dss.cal_shift[1]``            ``u_dss.u_list.cal_time[10]``                                             -45.0
OLT, 512 LLIDs ``u_dss.ret_state[24]``           ``u_dss.ret_product[30]``                                                 -210.1
OLT, 512 LLIDs ``u_dss.cal_shift[1]``            ``u_dss.u_list.u_next.g_macro.g_row[0].g_col[0].g_128.u_ram/raddr_in[0]`` -166.2
ONU, 64 LLIDs  ``u_ogate.released_count[0]``     ``u_ogate.list[473]``                                                     -239.1
============== ================================= ========================================================================= ==========
