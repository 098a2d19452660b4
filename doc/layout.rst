======
Layout
======

``make pnr`` takes both builds through the OpenROAD flow (ORFS, ``FLOW_HOME``) on ASAP7, unit by unit, from one flow configuration (``syn/pnr/config.mk``) and one SDC (``syn/pnr/constraint.sdc``). The units are those of ``syn/units.txt``, the same list that ``make synth-unit`` uses, and every unit of each build is run, including those that fail. ``make pnr-small`` and ``make pnr-large`` run one build, and ``make pnr-unit UNIT=rng BUILD=small`` runs one unit. ``PNR_UNITS`` narrows a build to some units, and ``PNR_CORES`` sets the threads of each flow step (the machine's core count by default). The target runs outside CI.

Each unit is laid out from RTL in ``build/pnr/<build>/<unit>/``: the flow's own Yosys synthesis with the slang front end, floorplan, placement, clock tree, global and detailed routing and the final report. The unit is taken as ``cie_top`` instantiates it. It reads every source of the build, with the RAM wrappers' macro tiling (``CIE_RAM_MACROS``), and the only parameters that ``cie_top`` sets on an instance (those of the AES pipeline) are given in the configuration.

A unit passes when all of these hold:

- every signal net is routed (the flow stops on an unrouted net, and the checks count nets without wires again),
- the detailed router leaves no DRC violation (``5_route_drc.rpt``),
- setup and hold slack are not negative at the slow corner (WC, SS 0.63 V) and at the fast corner (BC, FF), with the extracted parasitics of the routed layout and the propagated clock,
- OpenSTA's ``check_setup`` finds no port without a delay, no unclocked register and no loop, and no endpoint is left unconstrained except the first flop of the synchronizer of an asynchronous input.

The verdict and the figures of each unit are in ``verdict.txt`` beside its flow log, and the build ends with one line per unit. A build fails when one unit fails, after every unit has been run.

Constraints
===========

The clock is 2222 ps on ``clk_i``. The maximum delay of every other port is its budget outside the unit, taken from the unit's connections in ``cie_top`` by the same script as for ``make synth-unit`` (``doc/synthesis.rst``, Port budgets): a third of the cycle for a top-level port, none for an input driven by a flop of another unit, and half the cycle for any other connection between units. The table of each build is written to ``build/synth-unit/<build>/ports/<unit>/ports.txt``, and the SDC reads it and applies it. The SDC stops when a port of the unit is missing from the table or has another width there, so a parameter of the configuration that no longer matches ``cie_top`` fails the run.

Every port also gets a minimum delay of 0, because no hold budget is agreed with the neighbours. Ports that ``cie_top`` ties to a constant or leaves open get the top-level budget, so no port of a layout is left untimed. The raw entropy bit of the randomness unit enters through a two-flop synchronizer and is the one port whose paths are not timed (``set_false_path``). The reset port is timed like data, and the reset release at the clear and preset pins is timed as recovery and removal on the reset tree that the flow builds. Inputs are driven by ``BUFx2_ASAP7_75t_R`` and outputs load 3.898 fF.

Flow settings
=============

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40%, 0.60
     - the platform's density with room for the hold buffers
   * - ``IO_PLACER_H``, ``IO_PLACER_V``, ``PLACE_PINS_ARGS``
     - M4 and M6, M5 and M7, one track apart
     - the units have up to 9,854 port bits (the large build's tracker), and with pins on M4 and M5 two tracks apart the AES side-lane arbiter's 2,158 bits did not fit on its die
   * - ``repair_timing -max_buffer_percent`` after the clock tree and after global routing (``syn/pnr/repair.tcl``)
     - 100% instead of the default 20%, the most that ``repair_timing`` takes
     - every input bit needs a chain of hold buffers once the clock tree adds its insertion delay. The memory port, AXI front end, key store and masked unit passed the default cap and stopped the flow. The large memory port stops at this cap too, after 12,102 buffers on 8,761 cells
   * - ``CORNERS``
     - WC and BC
     - the slow and fast corners, with the macros' one Liberty view in both
   * - ``SYNTH_ARGS``, ``ADDER_MAP_FILE``
     - ``-noabc``, empty
     - the platform settings that this flow needs on ASAP7
   * - ``PNR_CELL_LIMIT`` in ``syn/pnr/run_unit.sh``
     - 75,000 cells after synthesis
     - about 60,000 cells take 18 GB to route on ASAP7, and the machine has 24 GiB

A unit above the cell limit fails after synthesis, with its cell count, and is not placed. No unit has a reduced size or a split of its own yet, so the AES pipeline, the tracker, the metadata engine and the page-key cache of both builds and the GHASH unit of the large build fail this way.

Results
=======

The figures below come from the runs of this tree's RTL (``263b12f``) with the flow above, one run per unit on the 8-core machine beside other layouts, so the run times are long (22 to 90 minutes for 1,442 to 16,504 cells). The runs of the region lookup, the arbiter, the randomness unit and the small register file were made before the buffer cap was raised, which they did not reach. The AES pipeline, the tracker and the metadata engine were not run. Their cells in ``make synth`` (350,077, 213,813 and 387,071 with 61,316 more in its metadata cache, small build) are far above the cell limit, so ``make pnr`` fails them after synthesis. The large page-key cache was not run either (98,806 cells on the small build in ``make synth``). The small build's GHASH unit (42,618 cells) was not run under the present cell limit. Their first runs, under the default buffer cap, stopped at the hold repair after the clock tree, as did the large build's AXI front end (19,172 cells) and masked unit (30,939 cells), which were not run again. Slack is in ps, setup and hold at each corner, after routing with extracted parasitics.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells after synthesis
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Verdict and worst path
   * - region lookup
     - small
     - 3,552
     - +203.9
     - +21.0
     - +701.9
     - +4.1
     - passed, 0 unrouted nets and 0 DRC violations
   * - region lookup
     - large
     - 14,035
     - −68.6
     - +55.0
     - +538.5
     - +9.7
     - failed, ``fe_lkp_req_i`` into the first-stage attribute register (``group_attr_s1_q``)
   * - AES side-lane arbiter
     - both
     - 1,442
     - −233.8
     - +12.3
     - −116.6
     - +5.9
     - failed, ``trk_side_valid_i`` through the issue mux to ``arb_aes_side_data_o`` and ``arb_aes_side_key_o``
   * - randomness unit
     - small
     - 4,416
     - −220.7
     - +41.0
     - −102.1
     - +15.0
     - failed, ``mdu_rng_take_i`` to ``rng_kst_valid_o``
   * - randomness unit
     - large
     - 7,603
     - −118.8
     - +64.1
     - −54.2
     - +21.0
     - failed, the same path
   * - register file
     - small
     - 16,504
     - −120.3
     - +82.8
     - −57.4
     - +28.7
     - failed, ``rng_regs_status_i`` to ``regs_rng_alarm_clear_o``
   * - AXI front end
     - small
     - 14,748
     - −93.5
     - +73.4
     - −42.8
     - +30.3
     - failed, ``trk_fe_alloc_ready_i`` to ``fe_lkp_req_valid_o``
   * - memory port
     - small
     - 6,320
     - −158.2
     - +68.1
     - −73.9
     - +13.3
     - failed, ``mde_mem_req_i`` to ``mem_trk_req_ready_o`` and ``mem_mde_req_ready_o``
   * - memory port
     - large
     - 8,761
     -
     -
     -
     -
     - failed, the hold repair after the clock tree stops at its cap after 12,102 buffers
   * - key store
     - small
     - 12,719
     - −177.1
     - +0.2
     -
     -
     - not finished. After global routing (estimated parasitics, both corners together), with 6,615 hold buffers. The detailed routing was stopped after 65 minutes to give the machine to CI
   * - masked derivation unit
     - small
     - 20,751
     - +4.7
     - +22.6
     -
     -
     - not finished. After global routing (estimated parasitics, both corners together), with 9,987 hold buffers. Its detailed routing was stopped after 28 minutes, for the same reason
   * - key store
     - large
     - 27,653
     -
     -
     -
     -
     - failed, detailed placement after the clock tree fails once the hold repair has added 17,401 buffers
   * - register file
     - large
     - 37,701
     - −114.7
     - +0.3
     -
     -
     - not finished. After global routing (estimated parasitics, both corners together) setup and hold are as given. The detailed router still had 2,079 violations in its second optimization pass after 139 minutes and 13 GB, and the run was stopped to free memory for CI
   * - page-key cache
     - small
     - 101,810
     -
     -
     -
     -
     - failed, above the cell limit
   * - GHASH unit
     - large
     - 164,246
     -
     -
     -
     -
     - failed, above the cell limit

Every failing path of the arbiter, the randomness unit, the register file, the small memory port and the small AXI front end runs from an input straight to an output. When the neighbours at both ends are combinational, the budgets leave such a path no time at all (half the cycle on each side), so these units pass only once a register stands at one end of each such handshake in the RTL. None has been added yet. The region lookup's path ends at a register and misses its half cycle by 68.6 ps.
