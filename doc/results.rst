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
OLT build      64    19.0                   13,490               116    ``make synth VARIANT=olt LLIDS=64``
OLT build      512   18.8                   14,712               281    ``make synth VARIANT=olt LLIDS=512``
ONU build      64    -239.1                 8,448                47     ``make synth VARIANT=onu LLIDS=64``
``gep_rs``     512   636.5                  339                  0      ``make synth UNIT=rs``
``gep_mac``    512   104.1                  873                  0      ``make synth UNIT=mac``
``gep_dsq``    512   105.2                  2,124                52     ``make synth UNIT=dsq``
``gep_dss``    512   -67.2                  2,169                30     ``make synth UNIT=dss``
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
13,490 µm² to 14,712 µm², which is 9.1 %. The target is growth under 5 %, so
it is not met.

Failing paths of the builds
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The OLT builds at 64 and 512 LLIDs meet the clock. The ONU build misses it
on the path below, the worst path of its group of endpoints. Neither
``gep_rs`` nor ``gep_mac`` holds a failing path.

============== ================================= ========================================================================= ==========
Build          Start point                       End point                                                                 Slack (ps)
============== ================================= ========================================================================= ==========
ONU, 64 LLIDs  ``u_ogate.released_count[0]``     ``u_ogate.list[473]``                                                     -239.1
============== ================================= ========================================================================= ==========

The worst path of ``gep_dss`` synthesized alone starts at the ``now`` port
and ends in the refill stage of the service pipeline (``u_svc.elapsed3``).
It fails only against the 40 % port budget. In both OLT builds the same
path starts at the time register of ``gep_mpcp`` and has more than 440 ps
of slack. Between registers and macros ``gep_dss`` has 552.3 ps of slack.
