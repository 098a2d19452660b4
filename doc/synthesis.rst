======================
Whole-design synthesis
======================

``make synth`` synthesizes both builds with Yosys (slang front end) on the ASAP7 RVT cells at the slow corner (SS, 0.63 V, 100 °C) and times them with OpenSTA at 2222 ps. OpenROAD then buffers and sizes the netlist for the library's slew and capacitance limits, and the repaired netlist is timed again with the same constraints. It reads the same file lists as simulation (``rtl/cie_large.f``, ``rtl/cie_small.f``) without the checkers, plus ``syn/macros.f``, which adds the macro tiling and the macro models. ``make synth-large`` and ``make synth-small`` run one build. The target runs outside CI and needs ``openroad`` on the path and ``FLOW_HOME`` pointing at an OpenROAD flow with the ASAP7 platform.

Each build writes its results to ``build/synth/<build>/``. Set ``SYNTH_ROOT`` to write them to another folder under ``build/``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``report.txt``
     - standard-cell area per unit, macros, masked-unit ratio, setup summary with its path groups, and worst endpoints
   * - ``cie_top.v``
     - hierarchical netlist
   * - ``stat.txt``, ``stat.json``
     - Yosys cell statistics per module
   * - ``sta.log``
     - OpenSTA log of the synthesized netlist, with the worst path in full
   * - ``repair.log``
     - OpenROAD log of the repair and of the timing after it, with the worst path in full
   * - ``cie_top_repaired.v``
     - netlist after the repair
   * - ``yosys.log``
     - synthesis log


Flow
====

The units below ``cie_top``, the DRBG of the randomness unit, the metadata cache inside the metadata engine and each AES stage are kept as modules, and everything below them is flattened. Area is summed per unit from the kept modules. The metadata cache has its own row, and the metadata engine row is given without it. ABC maps each module for the clock period with the default delay script of the ``abc`` pass.

The report script knows every unit instance of ``cie_top`` by name. It fails when one of them was not kept as a module, because its area would otherwise be counted in the top level, and when a kept module has no name in the script.

Every array of more than 4,096 bits is mapped to macros by the RAM wrappers when the flow defines ``CIE_RAM_MACROS``, and synthesis stops if a larger array is left in flops. A two-port array of exactly 4,096 bits is mapped to register-file macros as well when it is at least 32 words deep, the depth of the shallowest register-file macro, so that its macro rows are filled. This moves the sixteen 64 x 64 slices of the small build's metadata cache into one ``fakeregfile_64x64`` each. A shallower array of that size (the re-encryption job's tag buffer, 512 x 8) would leave most rows of its macros empty and stays in flops. Two-port arrays use the 1R1W register-file macros (``fakeregfile_128x64``, ``fakeregfile_64x64``, ``fakeregfile_32x46``). One-port arrays use the SRAM macros (``fakeram7_128x64``, ``fakeram_32x46``, ``fakeram_256x128``, ``fakeram7_64x256``). The wrapper picks the shape with the least total macro area and tiles it in width and depth. Smaller arrays stay in flops.

The flop FIFO (``cie_fifo``) keeps its slots in a packed array, so Yosys never infers a memory for it, whatever its width. The page-key cache does the same with its entry tags (``entry_tag_q``), which are compared in parallel and must stay in flops. As an unpacked array they were inferred as a memory of 8,512 bits on the small build and stopped synthesis.

The macro models in ``syn/macros/`` hold their read data until the next read, as the flop model does. The platform's own Verilog models differ (they drive X on an idle cycle, and the register-file model has one port), so they are not used. ``make test-ram`` compares the macro tiling with the flop model for every shape used, and ``make synth`` runs it first.

Repair before timing
--------------------

The synthesized netlist has no buffer trees, so a register enable over a 512-bit word is driven by one cell. Placement would buffer such nets first, so the timing that matters is the one after buffering. ``syn/repair.tcl`` runs these steps in OpenROAD on the netlist that OpenSTA timed:

1. Read the ASAP7 technology LEF, the RVT standard-cell LEF, the LEF of each macro and the same liberty files as synthesis, link ``cie_top`` and read ``syn/constraint.sdc``.
2. Set the platform's layer and wire RC (``setRC.tcl``) and create a floorplan at 40% utilization, only so the resizer has rows for the cells it adds. No cell is placed, so no wire parasitics are estimated and only pin loads count.
3. Mark the same cells as in synthesis as not to be used (``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``).
4. Run ``repair_design -verbose`` with its default margins. It inserts buffers and resizes cells where a net breaks the library's maximum slew or capacitance. No maximum fanout is set, and ``repair_timing`` is not run, so no logic is restructured, cloned or swapped.
5. Time the result as OpenSTA does (data pins only, recovery and removal off, the reset fan-out in its own group) and write ``cie_top_repaired.v``.

Because wires are not counted, the repaired figures are optimistic for long nets and pessimistic for paths that placement would fix with ``repair_timing``.

Synthesis of one unit
=====================

A whole build takes an hour (small) to three hours (large), so a timing fix in one unit is checked with ``make synth-unit``, which synthesizes and times one unit of ``cie_top`` as its own top level. On the shared machine a unit of the small build took from under a minute to about 17 minutes (the tracker and the AES pipeline), and a small unit of the large build about 5 minutes, most of it reading the whole large build. It uses the same libraries, corner, clock, synthesis script and repair step as ``make synth``. ``BUILD`` must be given::

   make synth-unit UNIT=tracker BUILD=small
   make synth-units BUILD=small

``make synth-units`` runs every unit of the build one after another and ends with one summary line per unit. The units and their instances are listed once, in ``syn/units.txt``:

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - Instance
     - Unit
   * - ``axi_front``
     - ``u_axi_front``
     - AXI front end
   * - ``region_lookup``
     - ``u_region_lookup``
     - region lookup
   * - ``regfile``
     - ``u_regfile``
     - register file
   * - ``tracker``
     - ``u_tracker``
     - transaction tracker
   * - ``mem_port``
     - ``u_mem_port``
     - memory port
   * - ``keystore``
     - ``u_keystore``
     - key store
   * - ``mdu``
     - ``u_mdu``
     - masked derivation unit
   * - ``rng``
     - ``u_rng``
     - randomness unit
   * - ``pkc``
     - ``u_pkc``
     - page-key cache
   * - ``aes``
     - ``u_aes_pipeline``
     - AES pipeline
   * - ``aes_side_arb``
     - ``u_aes_side_arb``
     - AES side-lane arbiter
   * - ``ghash``
     - ``u_ghash``
     - GHASH unit
   * - ``mde``
     - ``u_mde``
     - metadata engine, with the metadata cache on its own row

The unit is taken from ``cie_top`` as elaborated for the build, so it has exactly the parameters that the top level gives it. The modules kept in the whole-design run (the AES stages, the DRBG, the metadata cache) are kept here as well.

Port budgets
------------

The port budgets of a unit follow ``syn/constraint.sdc``. They are derived from the connections in ``cie_top``, read by Yosys after ``proc`` with every unit kept as a module, and written to ``build/synth-unit/<build>/ports/<unit>/unit.sdc``. Every port gets one of these rules:

.. list-table::
   :header-rows: 1

   * - Rule
     - Port
     - Delay outside the unit
   * - ``io``
     - connected to an AXI or APB port of ``cie_top``
     - a third of the cycle (740.7 ps)
   * - ``unit``
     - an input driven by logic in another unit or in the top level, or an output read by another unit
     - half the cycle (1111.0 ps)
   * - ``unit-registered``
     - an input driven straight from a flop, a clocked read port or a macro output of another unit
     - none, so the unit has the whole cycle
   * - ``reset``
     - the synchronized reset (``rst_ni`` of every unit)
     - that of its driver, so none for the synchronizer's flop, and a false path to the unit's clear and preset pins
   * - ``asynchronous``
     - the raw entropy bit
     - false path, as at the top level
   * - ``constant``, ``unloaded``
     - an input tied off or an output read by no unit
     - not timed

A port takes the tightest rule of its bits. Inputs are driven by ``BUFx2_ASAP7_75t_R`` and outputs carry the top level's load. The rule of each port and what it connects to are listed in ``ports.txt`` beside the report. An output is always budgeted at half the cycle, so a path from an input straight through to an output has no time left unless its input is registered elsewhere, and the report counts such failing endpoints apart (``port to port``).

The budgets are read again whenever a file under ``rtl/`` or ``syn/macros/`` changes, which took about one minute on the small build and four on the large one on the shared machine. Start one ``make synth-unit`` per build first when you run several units of a build side by side, so that they do not read the budgets at the same time.

Unit report
-----------

Results are written to ``build/synth-unit/<build>/<unit>/``, with the same files as a whole build and the netlist named after the unit's module. The report is printed and kept in ``report.txt``. It names the commit it was run on (marked when ``rtl/`` or ``syn/`` had local changes) and gives:

- the standard-cell area, cells and macros of the unit, and of every module kept inside it,
- the port budgets by rule,
- worst slack, failing endpoints and total negative slack after synthesis and after repair (a ``+`` after the count means that every listed endpoint failed, so there may be more),
- the same worst slack split into the reset fan-out and the other paths (see `Reset timing`_), each with its failing and listed endpoints (at most 5,000) and its worst path (``no timed path`` when the unit uses its reset only at clear and preset pins),
- the same figures after repair for the paths between registers and macros alone, which do not depend on the port budgets,
- the failing endpoints after repair by kind (register or port at each end),
- the ten worst groups of failing endpoints, of all paths and of those between registers, each group named by its start and end signal without bit indices and given with its worst slack and endpoint count,
- the worst endpoints after repair with their start and end points, and the worst of the paths between registers and macros (five of each on the screen, 25 in the file).

The register-to-register figures are timed with false paths from every input and to every output. They are set only for that part of the report, after the other figures have been read, so that a unit's own paths are not hidden behind its port paths. For a path from an input to an output, both sides have taken half the cycle, so its negative slack is the delay through the unit itself.

A unit that meets 2222 ps alone can still fail at the top level, because the budgets are a split of the cycle and not a measurement of the other side. The figure for sign-off stays the one from ``make synth``.

Timing constraints
==================

The clock is 2222 ps. The LLC, memory and APB ports get a third of the cycle outside the engine on each side, because no budget is agreed with the neighbours yet. The raw entropy bit is asynchronous and is not timed.

Reset timing
------------

``rst_ni`` drives nothing but the clear and preset pins of the reset synchronizer (``u_reset_sync``). The synchronizer's output is the asynchronous reset of every other flop and is also used as data. It is the whole of ``ime_mem_rready_o`` and ``ime_mem_bready_o``, it gates AWREADY, ARREADY and WREADY of the LLC port, and it feeds the memory port's R and B takes, the FIFO input readies, the tracker's allocation ready and the readies of the masked derivation unit and the metadata engine. These data loads are timed like any path from a flop. The ready outputs are checked against their output delays like every other port, and the handshake in the first cycle after the internal reset is part of setup timing, at the ports and inside the units.

.. list-table::
   :header-rows: 1

   * - Path
     - Timing
   * - synchronizer output to D pins, macro pins and output ports
     - timed, and reported as the reset fan-out
   * - ``rst_ni`` to the synchronizer's clear and preset pins
     - false path
   * - synchronizer output to the clear and preset pins of every flop
     - false path
   * - ``rst_ni`` to any other pin
     - not allowed, the timing step stops

The two false paths end at ``all_registers -async_pins`` and cover nothing else. Reset release at those pins is a recovery and removal check, which is only meaningful on the reset tree that is built at placement. For the same reason the timing scripts switch recovery and removal checks off, and the false paths keep those checks out if they are switched on. OpenSTA does not time through the clear and preset arcs of a flop (``sta_preset_clear_arcs_enabled`` is left at 0), so the assertion of the reset reaches no data pin.

Before placement the synchronizer's output drives the clear or preset pin of every reset flop on one net, so its data loads see that load as well. ``repair_design`` upsizes the driver of that net but adds no buffer to it, so the reset fan-out fails by far more than the other paths, after synthesis and after repair, and stays pessimistic until the reset tree is built at placement. In ``make synth-unit`` the unit's ``rst_ni`` is driven by ``BUFx2_ASAP7_75t_R``, as every unit input is, and carries the clear pins of the unit. The repair step leaves the net of an input port as it is, so the unit figure keeps that load.

The data loads of the reset are timed in their own path group (``reset_fanout``), set by the timing scripts on the paths through the synchronizer's output (in a unit, the paths from ``rst_ni``). Every other path stays in the group of its clock (``core_clock``). The reset fan-out would otherwise hide the other failing paths, so the report gives three groups side by side:

.. list-table::
   :header-rows: 1

   * - Group
     - Paths
   * - all paths
     - the worst path to each endpoint, as in the endpoint tables
   * - reset fan-out
     - the worst path from the synchronized reset to each of its data endpoints
   * - other paths
     - the worst path to each endpoint among those that do not pass the synchronizer's output

Each group gives its worst slack, the number of failing and listed endpoints and the start and end of its worst path. At most 5,000 endpoints are listed per group. Hold is not reported for any group.

Register stages for timing
==========================

The paths below failed in earlier runs and were cut with a register stage in the RTL. The clock was not changed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Path
     - Register stage
     - Effect on behaviour
   * - Key store (``cie_keystore_shares``)
     - activation result, refresh and derivation read through the port mux into the address, enable and data pins of every share macro
     - address, enable, write and write data of the share RAM port (``ram_*_q``)
     - A derivation read returns its shares two cycles after the grant, so the request to the masked derivation unit is offered a cycle later (``read_wait_q``). A refresh holds the port for both cycles of its read, and an activation result in the first cycle cancels its write half, which is retried with the same mask.
   * - Page-key cache (``cie_pkc``)
     - late NO_KEY answers and tagger releases into the pin counters of every entry
     - valid and entry of both pin returns (``late_unpin_*_q``, ``tag_release_*_q``)
     - A returned pin keeps its entry from replacement one cycle longer. Pins taken by a lookup and returned by an error answer were already registered.
   * - Page-key cache (``cie_pkc_queue``)
     - derivation candidate read from the queues into the request register, the entry flags and the sequence number
     - the candidate as an entry number and as a one-hot vector (``pick_entry_q``, ``pick_onehot_q``), through which the entry's tag and flags are read
     - A derivation is loaded a cycle after its candidate is read, so each job starts one cycle later. ``make test-pkc`` measured the longest gap from one result to the next request at 32 and 35 cycles (large and small build), against the allowance of 64 in the key-wait bound. Since the next job is picked while the previous key is installed, the gap is 4 cycles on both builds.
   * - Page-key cache (``cie_pkc``)
     - pins taken by the previous lookup into the victim search and from there into the tags, flags and hands of every entry
     - a copy of the pin state for the victim search (``victim_pinned_q``), loaded from the next pin counts and from the hit or join of the lookup in its second stage
     - None, except that a hit answered NO_KEY keeps its entry out of the victim search for one cycle.
   * - Page-key cache (``cie_pkc``)
     - clock hands through the search for the next free or cold entry and the choice of the victim into the derivation queue's push and the tags, flags and hands of every entry
     - the next victim of each share (``shared_victim_q``, ``upper_victim_q``), searched in the cycle before its use without the entry that the lookup of that cycle may allocate and the entries it hits
     - The victim is chosen from the entry state of the previous cycle, so an entry that turns free or cold in the cycle of an allocation is seen by the next one. A missing lookup answered NO_KEY keeps the victim out of the next search, which narrows the choice for one cycle.
   * - Page-key cache (``cie_pkc``)
     - the metadata engine's tree-initialization pulse through the withdrawal of counter-mode entries into the answer's status, and through the tracker into the issue bank's read address
     - the tree initialization at the cache's input (``tree_init_q``), with a copy for the answer's own check (``u_waiters.answer_init_q``) because ``tree_init_q`` fans out to every entry
     - Counter-mode entries are withdrawn one cycle after the pulse, in the cycle in which the key store moves every generation and withdraws them too. A READY answer that leaves in the cycle of the pulse keeps its status, as one that left a cycle earlier did before. A lookup is answered in the same cycle as before.
   * - Register file (``cie_counters``)
     - counter events of the tracker, the metadata engine and the page-key cache into the 32-bit adders
     - the increments of every counter (``step_q``)
     - Every count moves one cycle after its event.
   * - Key store (``cie_keystore_shares``)
     - LOAD slot through the live bits of every entry into the wipe pick, the dirty bits and the share RAM address
     - the stale entries (``stale_q``), from which the wipe is picked as a one-hot vector
     - A withdrawn entry is wiped one cycle later. An entry that turns live in the cycle of its wipe is zeroed long before its activation result is written.
   * - Tracker (``cie_tracker``)
     - memory port ready through the memory request pick into the request register, the write queue and the entries' memory-ready bits
     - a registered pick (``cie_tracker_pick``, ``u_mem_pick``), whose held entry index reads the line address and kind
     - A memory request leaves one cycle later. An XTS write asks for memory as its encryption is picked, about eight cycles ahead of its W beat, so its B does not move.
   * - Tracker (``cie_tracker``)
     - unpin, fault and write response picks into the release, fault and B-line registers and the entries
     - registered picks (``u_unpin_pick``, ``u_fault_pick``, ``u_bresp_pick``)
     - A pin is returned and a fault raised one cycle later. The write response pick sees the memory B in the cycle it arrives, so a write is still answered one cycle after its B.
   * - Tracker (``cie_tracker_xts``)
     - page-key answer through the tweak candidates and the tweak pick into the issue-bank read address and the side-lane fields (``side_ctr_q``, ``side_minor_q``)
     - none for the pick, whose candidates now come from the entries' key flags. An XTS entry whose answer arrives reads its K2 through the answer's own entry number, and the answer's status reaches only the entries and a register that cancels the side-lane op (``side_drop_q``).
     - A counter-mode J0 starts one cycle after its key answer. An XTS tweak starts in the cycle of its answer, as before, and a tweak whose answer turns out NO_KEY reads K2 but never reaches the side lane.
   * - Tracker (``cie_tracker``)
     - entries' fields through the read response pick into the read stream's side fields
     - none, the stream reads its side fields (ID, descriptor, error and gated flag) through its held entry index from the cycle after its start
     - None. The entry latches its gated flag at the grant, and a later change of its error flag only matters to a gated line, which then fails on the entry's own flag.
   * - Key store (``cie_keystore_shares``)
     - LOAD slot through the check of an activation result into the dirty bits
     - the dirty mark of an activation result (``work_dirty_q``, ``work_entry_q``)
     - The entry is marked dirty one cycle after its write is chosen. It is live in that cycle, so no wipe is picked for it in between.
   * - Key store (``cie_keystore``)
     - the masked unit's ready and the cache's request through the acceptance or the drop of a derivation into the cache's ready, port to port
     - the answer to the cache (``derive_ready_q``)
     - The cache sees a derivation taken or dropped one cycle later, and the key store does not try the same request again in that cycle. Each derivation request is therefore held one cycle longer.

Checks
======

``make synth`` fails when a tool, the platform or a library is missing, when Yosys, OpenSTA or OpenROAD fails or the repair log does not reach its last line, when an array above the limit is left in flops, when ``rst_ni`` reaches a pin other than a clear or preset pin of the synchronizer, when the design has no clear or preset pin or no output of the synchronizer is found, when a line of the timing log is not understood or a section is missing, and when the masked derivation unit with its DRBG takes 15% or more of the small build's standard-cell area. The masked figure counts the masked derivation unit (``u_mdu``) and the randomness unit's DRBG (``u_rng.u_drbg``, with its Trivium cores), without the health tests and the seed pool.

``make synth-unit`` fails in the same way when a tool, a library, the unit's port budgets or a section of its timing logs is missing, and the budget step fails when a unit input is undriven in ``cie_top``, when a port mixes the clock, the reset or the entropy bit with data, when a unit takes ``rst_ni`` ahead of the synchronizer, or when a unit does not receive the clock on exactly one port.

Results
=======

The integrated tree, with the GHASH unit, the metadata cache and the metadata engine in ``cie_top``, has been synthesized to a netlist on the small build only. The runs below were made with ``make synth-small`` and ``make synth-large`` on a machine shared with other jobs.

.. list-table::
   :header-rows: 1

   * - Tree
     - Build
     - Outcome
   * - integrated tree before the register stages
     - small
     - Yosys stopped after 11 min. The page-key cache's ``entry_tag_q`` (8,512 bits) was inferred as a memory above 4,096 bits.
   * - integrated tree before the register stages
     - large
     - stopped by hand after 14 min, because the same array stops it
   * - with the register stages and the packed page-key cache tags
     - large
     - Yosys stopped after 41 min. The metadata cache's tag arrays ``u_lines.line_tag_q`` (4,864 bits) and ``u_tags.line_tag_q`` (5,376 bits) are read at several ports without a clock and were inferred as memories above 4,096 bits.
   * - with the register stages and the packed page-key cache tags
     - small
     - passed the array check, with no array above 3,072 bits left in flops, and was still in ABC mapping after 79 min, with 12 modules mapped
   * - with the metadata cache's tag arrays and the eviction buffer's data packed, and the re-encryption job and metadata write-back in
     - small
     - finished in 64 min: 165,883 µm² of standard cells and 49 macros (7,538 µm²), the masked derivation unit and its DRBG 1.7%, worst slack −519.1 ps after repair with 192 failing endpoints
   * - the same tree with the counter-mode bandwidth and metadata-engine fairness changes not yet in
     - large
     - finished in 178 min (150 min in Yosys): 251,528 µm² of standard cells and 169 macros (25,973 µm²), the masked derivation unit and its DRBG 1.8%, worst slack −1,986.4 ps after synthesis and −1,945.6 ps after repair with more than 5,000 failing endpoints
   * - ``851c517``, before the register stages of the derivation pick, the victim search, the counters and the key store's wipe
     - small
     - finished in 46 min (synthesis 2,091 s, timing 145 s, repair and timing 502 s): 120,246 µm² of standard cells and 71 macros (11,701 µm²), the masked derivation unit and its DRBG 2.4%, worst slack −1,829.5 ps after synthesis with 503 failing endpoints and −448.2 ps after repair with 122
   * - ``851c517``
     - large
     - finished in 133 min (synthesis 7,074 s, timing 196 s, repair and timing 728 s): 255,097 µm² of standard cells and 185 macros (27,879 µm²), the masked derivation unit and its DRBG 1.8%, worst slack −4,738.5 ps after synthesis and −2,104.1 ps after repair with more than 5,000 failing endpoints

On ``851c517`` the small build fails after the repair on four groups: from the metadata engine's tree state (``u_tree.drop_q``) into the page-key cache's issue-bank read address (−448.2 ps, 24 endpoints), from the metadata engine's wait state into the metadata cache's victim way (−293.5 ps, 7), inside the tracker's entry control (−283.5 ps, 34) and from the metadata engine's tree state into the tracker's XTS side-lane counter (−264.9 ps, 57). Before the repair the tracker's write queue failed by −1,829.5 ps, from its count into its slots, and the repair's resizing closed it. No failing path starts in the page-key cache, the key store or the register file.

The large build of the same tree fails after the repair in six groups: inside the tracker, from an entry's request fields into the read-beat stream's side-lane line (−2,104.1 ps, 742 endpoints), from the metadata engine's tree state into the page-key cache's issue-bank read address (−1,830.0 ps, 57) and into the tracker's XTS side-lane counter (−1,671.6 ps, 176), from the metadata engine's wait state into the metadata cache's victim pointer (−1,249.9 ps, 523), inside the page-key cache from the pins of the previous lookup into the derivation queue's push (−686.2 ps, 3,500) and inside the key store from the LOAD slot into the share dirty bits (−511.9 ps, 2). Its area per unit is AES pipeline 34.4%, tracker 19.3%, page-key cache 13.4%, metadata engine 9.9%, metadata cache 8.0%, GHASH unit 7.9%, and every other unit under 2%.

The area per unit of that run is below. The metadata engine row is given without the metadata cache.

.. list-table::
   :header-rows: 1

   * - Unit
     - Standard cells (µm²)
     - Share
     - Macros
   * - AES pipeline
     - 40,301.6
     - 33.5%
     - 0
   * - transaction tracker
     - 26,095.3
     - 21.7%
     - 13
   * - metadata engine
     - 17,746.3
     - 14.8%
     - 0
   * - page-key cache
     - 12,543.5
     - 10.4%
     - 18
   * - metadata cache
     - 8,166.1
     - 6.8%
     - 16
   * - GHASH unit
     - 5,097.0
     - 4.2%
     - 0
   * - masked derivation unit
     - 2,453.2
     - 2.0%
     - 0
   * - register file
     - 2,083.2
     - 1.7%
     - 0
   * - AXI front end
     - 1,890.5
     - 1.6%
     - 0
   * - key store
     - 1,729.3
     - 1.4%
     - 24
   * - memory port
     - 889.3
     - 0.7%
     - 0
   * - randomness unit (of which the DRBG 391.6)
     - 724.2
     - 0.6%
     - 0
   * - region lookup
     - 407.4
     - 0.3%
     - 0
   * - AES side-lane arbiter
     - 117.0
     - 0.1%
     - 0
   * - top level and reset synchronizer
     - 2.5
     - 0.0%
     - 0

The small build of ``9892ca7``, the tree before the last round of register stages, took 1,289 s in Yosys, 89 s in OpenSTA and 329 s in the repair step (``make synth-small``, beside eight other jobs on the 8-core machine). Its 67 macros take 10,784.0 µm² (24 ``fakeram_32x46`` in the key store, 7 ``fakeregfile_128x64`` and 6 ``fakeregfile_32x46`` in the tracker, 30 ``fakeregfile_64x64`` in the page-key cache and the metadata cache). The masked derivation unit with the DRBG takes 2,858.6 µm², 1.9% of the standard-cell area.

.. list-table::
   :header-rows: 1

   * - Unit
     - Standard-cell area (µm²)
     - Share
     - Macros
   * - metadata engine (own)
     - 44,934.8
     - 29.7%
     - 0
   * - AES pipeline
     - 40,322.5
     - 26.6%
     - 0
   * - transaction tracker
     - 28,766.9
     - 19.0%
     - 13
   * - page-key cache
     - 13,758.2
     - 9.1%
     - 14
   * - metadata cache
     - 8,186.6
     - 5.4%
     - 16
   * - GHASH unit
     - 5,097.0
     - 3.4%
     - 0
   * - masked derivation unit
     - 2,467.0
     - 1.6%
     - 0
   * - register file
     - 2,062.4
     - 1.4%
     - 0
   * - AXI front end
     - 1,890.5
     - 1.2%
     - 0
   * - key store
     - 1,741.6
     - 1.2%
     - 24
   * - memory port
     - 889.3
     - 0.6%
     - 0
   * - randomness unit (of which the DRBG 391.6)
     - 724.2
     - 0.5%
     - 0
   * - region lookup
     - 407.4
     - 0.3%
     - 0
   * - AES side-lane arbiter
     - 117.0
     - 0.1%
     - 0
   * - top level and reset synchronizer
     - 2.5
     - 0.0%
     - 0
   * - total
     - 151,367.9
     - 100.0%
     - 67

It misses 2222 ps by 1,015.5 ps after repair on 1,580 failing endpoints. The worst group runs from the chain slots' state (``u_evb.gen_chain[3].u_chain.high_q``) into the walks' parent tags (838 endpoints), and the same start reaches the metadata cache's fill state (−665.7 ps), the tracker's write queue (−656.8 ps) and the memory port's read queue (−217.5 ps). The tracker's own worst path runs from its entries' fields into their control (−375.1 ps, 36 endpoints), and the key store's zeroize slot reaches the page-key cache's issue-bank read address (−319.7 ps) and the tracker's side-lane counter (−163.9 ps). The large build of the same tree (``make synth-large``, 5,668 s in Yosys, 171 s in OpenSTA and 733 s in the repair step, beside other jobs, after a first run that the machine's memory limit stopped) takes 311,798.4 µm² of standard cells and 181 macros (26,778.2 µm²), with the AES pipeline at 28.2%, the metadata engine at 24.6%, the tracker at 17.4%, the page-key cache at 11.0%, the metadata cache at 6.5% and the GHASH unit at 6.5%, and the masked derivation unit with the DRBG at 4,483.9 µm² (1.4%). It misses 2222 ps by 1,993.0 ps after repair (−5,923.3 ps before), with more than 5,000 failing endpoints. The worst group runs from an entry's fields into entry control inside the tracker (1,389 endpoints), then from the metadata engine's wait state into the walks' parent tags (−1,677.6 ps, 1,821 endpoints) and the cache's victim way (−1,289.2 ps), from the key store's zeroize into the page-key cache's issue-bank read address (−1,319.3 ps) and the tracker's side-lane counter (−1,157.0 ps), inside the page-key cache from its clock hand into the victim search (−693.6 ps), from the region lookup into the tracker's lookup register (−412.6 ps), and from the walks' reached level into the memory port (−365.9 ps). The small build of the tree handed in with this release (``263b12f``, ``make synth-small``, 3,194 s in Yosys, 123 s in OpenSTA and 445 s in the repair step, beside layouts) takes 154,871.2 µm² of standard cells in 1,228,901 cells and 67 macros (10,784.0 µm²). It misses 2222 ps by 2,036.9 ps after synthesis and 1,236.0 ps after repair outside the reset fan-out, and the worst path after repair runs from a chain slot's state (``u_evb.gen_chain[1].u_chain.state_q``) into a walk's parent tag. Its large build was not synthesized as a whole.

On the earlier small tree (165,883 µm²) the worst paths start at the metadata engine's tree-initialization state and end at the page-key cache's issue-bank read address (−519.1 ps), the tracker's side-lane minor (−349.1 ps) and the metadata cache's victim pointer (−313.2 ps), and run from the re-encryption job's state into the tracker entries' control (−313.0 ps). They are not fixed yet. The large build fails on the same groups by more, because its 512-bit lanes and 64 tracker entries deepen every mux, and adds paths from the last AES stage's side-lane tag into the tracker entries' control (−1,945.6 ps), from the page-key cache's derivation requests into the register file's counters (−1,558.2 ps) and from the memory port's B ID into the tracker entries (−829.5 ps). The page-key cache's derivation pick fails at 3,554 endpoints (−624.4 ps).

The figures below were taken before the GHASH unit, the metadata cache and the metadata engine joined ``cie_top`` and before the register stages, with ``make synth-large`` and ``make synth-small`` (Yosys 0.69, OpenSTA 3.1.0, OpenROAD 26Q2). The large build's repair was timed from a copy of its netlist.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large build
     - Small build
   * - Run time: synthesis, timing, repair and timing
     - about 77 min, 3 min and 8 min
     - 34 min 30 s, 1 min 35 s and 4 min 52 s
   * - Standard-cell area after synthesis
     - 143,457 µm² with macros (Yosys total), 1,084,547 cells
     - 59,725 µm², 491,960 cells
   * - AES pipeline share of that area
     - not read
     - 67.3%
   * - Macros
     - not read
     - 41, 5,611 µm²
   * - Masked derivation unit and DRBG
     - not read
     - 2,848 µm², 4.8% (limit 15%)
   * - Worst setup slack after synthesis
     - −2,241.2 ps, 3,965 endpoints
     - −83.5 ps, 12 endpoints
   * - Worst setup slack after the repair
     - −1,920.6 ps, 3,854 endpoints
     - +340.6 ps

On the small build, the only endpoints that fail before the repair are the chip enables of the key-share macros, from the key store's LOAD slot register through the check of an activation result, with one inverter driving all 24 macros. The repair resizes that driver and every endpoint meets 2222 ps. The worst path after the repair runs from the key store's zeroize broadcast into the page-key cache's waiter counters.

The repair found 17 slew and 7 capacitance violations in the small build and fixed them by resizing 15 cells, without a buffer. The library's limits are loose for pin loads alone, so only the worst single drivers change.

The large build still fails after the repair on two groups. The key store's share RAM port (652 endpoints, −1,920.6 ps) is driven from the LOAD and refresh state through one port mux into the address, enable and data pins of 36 macros, and the repair found only 816 slew and 14 capacitance violations, which it fixed by resizing 806 cells without a buffer. The page-key cache's pin counters (3,202 endpoints, −1,120.0 ps) fail within that unit. The AXI front end, the region lookup, the tracker's allocation and the memory port have no failing endpoint. The register stages of the key store's share RAM port and of the page-key cache's pin returns were added for these two groups.

Unit results
============

The tables below come from ``make synth-unit UNIT=<unit> BUILD=<build>`` on this branch, one or two runs at a time on a machine shared with other jobs (a load of about 20 on 8 cores), so the Yosys times are wall-clock times under that load. The commit column names the tree each unit was run on. Commits after ``9f01a21`` changed only the scripts under ``syn/`` and this document, so every unit was synthesized from the same RTL. A second run of the small build's tracker, on ``0510bf5``, gave the same area, slack and endpoint counts as the first. The path columns give the worst endpoint after repair, start and end, and the worst endpoint between registers and macros. Names of the form ``name$_DFF…_/D`` are flops of the netlist named after the register they hold, and names without a slash are ports of the unit. The 25 worst endpoints of each kind are in each unit's ``report.txt``.

Small build
-----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Area (µm²)
     - Macros
     - Worst slack, failing endpoints
     - Register to register
     - Worst path after repair
     - Worst register-to-register path
     - Yosys (s)
   * - ``axi_front``
     - ``311f5bb``
     - 1,892
     - 0
     - −302.9 ps, 2
     - +1,017.4 ps, 0
     - ``trk_fe_rbeat_i[153]`` to ``fe_trk_rbeat_ready_o``
     - ``u_wdata.u_run_queue.rd_ptr_q[0]$_DFFE_PN0P_/QN`` to ``u_wdata.gather_data_q[3][104]$_DFFE_PP_/D``
     - 47
   * - ``region_lookup``
     - ``046ec45``
     - 407
     - 0
     - +412.3 ps, 0
     - +1,810.3 ps, 0
     - ``fe_lkp_req_i[51]`` to ``group_attr_s1_q[1]$_DFF_P_/D``
     - ``group_hit_s1_q[0]$_DFF_P_/Q`` to ``req_s2_q[0]$_DFFE_PP_/D``
     - 48
   * - ``regfile``
     - ``311f5bb``
     - 2,069
     - 0
     - −71.7 ps, 1
     - +1,127.4 ps, 0
     - ``rng_regs_status_i[5]`` to ``regs_rng_alarm_clear_o``
     - ``u_counters.count_q[32]$_DFFE_PN0P_/QN`` to ``u_counters.count_q[63]$_DFFE_PN0P_/D``
     - 36
   * - ``tracker``
     - ``0510bf5``
     - 26,034
     - 13
     - −1,474.7 ps, 2526
     - −98.8 ps, 4
     - ``pkc_trk_answer_i[8]`` to ``trk_pkc_issue_rd_entry_o[0]``
     - ``u_entries.ctl_q[95]$_DFFE_PN0P_/QN`` to ``u_entries.ctl_q[1128]$_DFFE_PN0P_/D``
     - 384
   * - ``mem_port``
     - ``311f5bb``
     - 889
     - 0
     - −276.3 ps, 2
     - +1,558.8 ps, 0
     - ``mde_mem_req_i[0]`` to ``mem_trk_req_ready_o``
     - ``u_order_queue.rd_ptr_q[1]$_DFFE_PN0P_/QN`` to ``u_order_queue.count_q[0]$_DFFE_PN0P_/D``
     - 26
   * - ``keystore``
     - ``311f5bb``
     - 1,674
     - 24
     - −293.6 ps, 2
     - +1,218.9 ps, 0
     - ``mde_ks_tree_init_i`` to ``ks_pkc_derive_ready_o``
     - ``load_slot_q[0]$_DFFE_PN0P_/QN`` to ``u_shares.dirty_q[32]$_DFF_PN1_/D``
     - 44
   * - ``mdu``
     - ``311f5bb``
     - 2,459
     - 0
     - +642.9 ps, 0
     - +1,190.9 ps, 0
     - ``ks_mdu_req_valid_i`` to ``state_q[558]$_DFFE_PN0P_/D``
     - ``feed_block_q[0]$_DFFE_PN0P_/QN`` to ``u_sbox.u_norm_mul.term_q[5]$_DFFE_PP_/D``
     - 78
   * - ``rng``
     - ``311f5bb``
     - 724
     - 0
     - −240.3 ps, 1
     - +722.5 ps, 0
     - ``mdu_rng_take_i`` to ``rng_kst_valid_o``
     - ``u_health.rct_count_q[0]$_DFFE_PN0P_/QN`` to ``u_pool.crc_q[100]$_DFFE_PN0P_/D``
     - 35
   * - ``pkc``
     - ``311f5bb``
     - 12,016
     - 18
     - −1,030.0 ps, 1670
     - +498.0 ps, 0
     - ``mde_tree_init_i`` to ``pkc_cnt_key_miss_o``
     - ``gen_q[69]$_DFF_PN0_/QN`` to ``u_waiters.count_q[603]$_DFFE_PN0P_/D``
     - 125
   * - ``aes``
     - ``311f5bb``
     - 40,202
     - 0
     - +374.8 ps, 0
     - +374.8 ps, 0
     - ``gen_stage[1].u_data_stage/state_o[33]$_DFFE_PP_/Q`` to ``gen_stage[2].u_data_stage/state_o[17]$_DFFE_PP_/D``
     - ``gen_stage[1].u_data_stage/state_o[33]$_DFFE_PP_/Q`` to ``gen_stage[2].u_data_stage/state_o[17]$_DFFE_PP_/D``
     - 755
   * - ``aes_side_arb``
     - ``311f5bb``
     - 117
     - 0
     - −80.4 ps, 402
     - no path
     - ``trk_side_tag_i[12]`` to ``arb_aes_side_tag_o[12]``
     - none
     - 20
   * - ``ghash``
     - ``311f5bb``
     - 5,097
     - 0
     - −268.1 ps, 1
     - +1,748.6 ps, 0
     - ``trk_ghash_valid_i`` to ``ghash_side_ready_o``
     - ``grant_running_q$_DFF_PN0_/QN`` to ``product_q[105]$_DFFE_PP_/D``
     - 110
   * - ``mde``
     - ``9f01a21``
     - 25,744
     - 16
     - −483.8 ps, 16
     - −483.8 ps, 12
     - ``init_state_q[0]$_DFFE_PN0P_/QN`` to ``u_mdc/u_lines.victim_way_q[1]$_DFFE_PN0P_/D``
     - ``init_state_q[0]$_DFFE_PN0P_/QN`` to ``u_mdc/u_lines.victim_way_q[1]$_DFFE_PN0P_/D``
     - 465

Outside the tracker and the metadata engine, every failing endpoint of the small build starts or ends at a port, where the budgets give half the cycle to each side of a unit-to-unit path. A path from an input straight to an output (``port to port`` in the report) has no time left, so its negative slack is the delay through the unit itself. The tracker's worst such path runs from the page-key cache's answer to the tracker's issue-bank read entry (1,474.7 ps through the tracker alone), which the page-key cache uses as its issue-bank read address, the endpoint of the whole small build's worst path. Paths between registers fail only in the tracker (−98.8 ps at 4 endpoints, inside the entries' control) and in the metadata engine (−483.8 ps at 12 endpoints, from the tree-initialization state into the metadata cache's victim pointer, which fails at −313.2 ps in the whole small build). The AES pipeline and the masked derivation unit meet 2222 ps alone.

Large build
-----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Area (µm²)
     - Macros
     - Worst slack, failing endpoints
     - Register to register
     - Worst path after repair
     - Worst register-to-register path
     - Yosys (s)
   * - ``axi_front``
     - ``0a879d2``
     - 2,770
     - 0
     - −311.1 ps, 2
     - +1,021.8 ps, 0
     - ``trk_fe_rbeat_i[537]`` to ``fe_trk_rbeat_ready_o``
     - ``u_wdata.u_run_queue.rd_ptr_q[0]$_DFFE_PN0P_/QN`` to ``u_wdata.fe_trk_wbeat_o[88]$_DFFE_PP_/D``
     - 266
   * - ``region_lookup``
     - ``046ec45``
     - 1,410
     - 0
     - +285.4 ps, 0
     - +1,514.7 ps, 0
     - ``fe_lkp_req_i[56]`` to ``group_attr_s1_q[19]$_DFF_P_/D``
     - ``group_hit_s1_q[0]$_DFF_P_/Q`` to ``req_s2_q[0]$_DFFE_PP_/D``
     - 246
   * - ``regfile``
     - ``0a879d2``
     - 4,606
     - 0
     - −108.8 ps, 2
     - +1,072.2 ps, 0
     - ``rng_regs_status_i[5]`` to ``regs_rng_alarm_clear_o``
     - ``u_counters.count_q[64]$_DFFE_PN0P_/QN`` to ``u_counters.count_q[95]$_DFFE_PN0P_/D``
     - 267
   * - ``tracker``
     - ``311f5bb``
     - 48,493
     - 45
     - −2,529.0 ps, 5000+
     - −1,877.1 ps, 934
     - ``side_trk_tag_i[1]`` to ``u_rbeat_stream.line_side_q[6]$_DFFE_PP_/D``
     - ``u_entries.ctl_q[46]$_DFFE_PN0P_/QN`` to ``u_rbeat_stream.line_side_q[6]$_DFFE_PP_/D``
     - 2730
   * - ``mem_port``
     - ``0a879d2``
     - 1,280
     - 0
     - −276.3 ps, 2
     - +1,554.7 ps, 0
     - ``mde_mem_req_i[0]`` to ``mem_trk_req_ready_o``
     - ``u_order_queue.rd_ptr_q[1]$_DFFE_PN0P_/QN`` to ``u_w_queue.slot_q[535]$_DFFE_PP_/D``
     - 112
   * - ``keystore``
     - ``3b6ad22``
     - 3,250
     - 90
     - −643.2 ps, 133
     - −643.2 ps, 131
     - ``load_slot_q[4]$_DFFE_PN0P_/QN`` to ``u_shares.dirty_q[60]$_DFF_PN1_/D``
     - ``load_slot_q[4]$_DFFE_PN0P_/QN`` to ``u_shares.dirty_q[60]$_DFF_PN1_/D``
     - 102
   * - ``mdu``
     - ``3b6ad22``
     - 3,767
     - 0
     - +609.6 ps, 0
     - +1,153.8 ps, 0
     - ``ks_mdu_req_valid_i`` to ``state_q[558]$_DFFE_PN0P_/D``
     - ``feed_index_q[0]$_DFFE_PN0P_/QN`` to ``u_sbox.u_norm_mul.term_q[23]$_DFFE_PP_/D``
     - 129
   * - ``rng``
     - ``3b6ad22``
     - 1,151
     - 0
     - −216.0 ps, 1
     - +720.7 ps, 0
     - ``mdu_rng_take_i`` to ``rng_kst_valid_o``
     - ``u_health.rct_count_q[0]$_DFFE_PN0P_/QN`` to ``u_pool.crc_q[139]$_DFFE_PN0P_/D``
     - 91
   * - ``pkc``
     - ``883b2f4``
     - 32,628
     - 18
     - −1,910.0 ps, 5000+
     - −871.1 ps, 5000+
     - ``entry_tag_q[17142]$_DFFE_PP_/Q`` to ``pkc_cnt_key_miss_o``
     - ``entry_tag_q[17142]$_DFFE_PP_/Q`` to ``seq_q[8]$_DFFE_PN0P_/D``
     - 2143
   * - ``aes``
     - ``0510bf5``
     - 87,596
     - 0
     - +347.9 ps, 0
     - +347.9 ps, 0
     - ``gen_stage[1].u_data_stage/state_o[354]$_DFFE_PP_/Q`` to ``gen_stage[2].u_data_stage/state_o[291]$_DFFE_PP_/D``
     - ``gen_stage[1].u_data_stage/state_o[354]$_DFFE_PP_/Q`` to ``gen_stage[2].u_data_stage/state_o[291]$_DFFE_PP_/D``
     - 1005
   * - ``aes_side_arb``
     - ``3b6ad22``
     - 117
     - 0
     - −80.4 ps, 402
     - no path
     - ``trk_side_tag_i[12]`` to ``arb_aes_side_tag_o[12]``
     - none
     - 71
   * - ``ghash``
     - ``3b6ad22``
     - 20,175
     - 0
     - −324.8 ps, 1
     - +1,753.8 ps, 0
     - ``trk_ghash_valid_i`` to ``ghash_side_ready_o``
     - ``grant_running_q$_DFF_PN0_/QN`` to ``product_q[29]$_DFFE_PP_/D``
     - 443
   * - ``mde``
     - ``f8ca7b2``
     - 45,186
     - 32
     - −1,188.1 ps, 279
     - −1,188.1 ps, 275
     - ``init_state_q[0]$_DFFE_PN0P_/QN`` to ``u_mdc/u_lines.victim_way_q[1]$_DFFE_PN0P_/D``
     - ``init_state_q[0]$_DFFE_PN0P_/QN`` to ``u_mdc/u_lines.victim_way_q[1]$_DFFE_PN0P_/D``
     - 1099

The tracker of the large build fails between registers as well, by −1,877.1 ps at 934 endpoints, from the entries' control into the read-beat stream's side-lane line and back into the entries' control. Its worst port group runs from the side-lane tag input into the entries' control (−2,522.1 ps at 323 endpoints), the group that fails worst in the whole large build, where the side-lane tag comes from the last AES stage's register.

The page-key cache of the large build fails between registers at more than 5,000 endpoints (−871.1 ps), almost all of them from the entries' pin attachment into the entry tags (4,441 of the listed endpoints) and from the entry tags into the derivation pick and the replacement hand (``derive_q``, ``derive_entry_q``, ``other_hand_q``, ``seq_q``). Its worst path runs from the entry tags to the key-miss count output (−1,910.0 ps). The metadata engine of the large build fails at 275 endpoints between registers (−1,188.1 ps), from the tree-initialization state into the metadata cache's victim pointer, fill state and held lines, and the key store fails at 131 (−643.2 ps), from the LOAD slot register into the share RAMs' dirty bits.

The AES pipeline, the masked derivation unit and the region lookup meet 2222 ps alone on the large build as well. Every unit of both builds was run once to the end, so no unit is missing from either table.

Second pass on the large build
------------------------------

The page-key cache, the key store and the register file of the large build were timed again with ``make synth-unit`` before and after the register stages of the derivation pick, the victim search, the counters and the key store's wipe (see `Register stages for timing`_). The runs were made one or two at a time on the shared machine. Slack is given after repair, between registers and macros.

.. list-table::
   :header-rows: 1

   * - Unit and path group
     - Before
     - After
   * - page-key cache, worst of all paths
     - −677.2 ps, 5,000+ endpoints (``3a93de0``)
     - −618.5 ps, 5,000+ endpoints (``b73f2c8``), area 33,814 µm² against 34,196 µm²
   * - page-key cache, derivation pick into the request register (``derive_q``)
     - +1,164.3 ps (``3a93de0``)
     - +1,242.0 ps
   * - page-key cache, pins of the previous lookup through the victim search into the entry tags, flags, hands and queue push
     - −677.2 ps, 5,000+ endpoints (``3a93de0``)
     - −618.5 ps, 5,000+ endpoints, now from the victim search's hand (``hand_q``) into the chain queue's push, with the entry tags at −460.3 ps (was −575.3 ps) and the used bits at −561.4 ps (was −658.7 ps)
   * - page-key cache, waiters' state through their pick into the pin return, the answer and the waiters
     - −555.3 ps, 95 endpoints (``3a93de0``)
     - −480.4 ps (not changed, the difference is ABC's)
   * - key store, LOAD slot through the live bits into the share RAM port and dirty bits
     - −643.2 ps, 131 endpoints (``3b6ad22``)
     - −36.4 ps, 66 endpoints (``d13cd2f``), from the stale entries through the wipe pick back into the stale entries and into the dirty bits
   * - register file, all paths
     - −108.8 ps, 2 endpoints, with the tracker's write event into the counters at −2.1 ps (``0a879d2``)
     - −109.1 ps, 1 endpoint (``d13cd2f``), the same port-to-port path from the randomness unit's status to the alarm clear, and no counter path failing

The page-key cache still fails after this second pass, and its limiting path runs from the clock hand of the shared entries (``hand_q``) through the search for the next cold entry and the choice of the victim into the queue push and the tags of every entry. The derivation pick already met 2222 ps on ``3a93de0``, where it is loaded from registered entry state. The −624.4 ps at 3,554 endpoints of the last whole large build was measured on an older tree. The derivation pick figures and the waiters' before figure were read with OpenSTA from the synthesized netlists of the two runs, because the report lists only the 5,000 worst endpoints. The after run was made on ``d13cd2f`` with the victim search's change as a local change, which was then committed unchanged as ``b73f2c8``. The register file's counters met 2222 ps between registers before the change as well (+1,072.2 ps), and the register stage removes the one port path into them.

Two other forms of the key store's wipe were timed after ``d13cd2f`` and are not used. A one-hot wipe pick found by a first-set-bit scan over the stale entries, in place of the encoder and decoder, made it worse (−422.4 ps at 271 endpoints), because the scan was mapped as a chain. Registering the stale entries without the wipe of the same cycle and masking them with the dirty bits instead put the dirty bits back at the start of the pick (−196.2 ps at 131 endpoints). A one-hot pick of the page-key cache's waiters, written the same way, was left out as well. With it Yosys's FSM pass took the waiters' last-answer register (``last_idx_q``) as a state machine of 68 states and was still extracting it after 24 minutes, when the run was stopped.

Third pass on the page-key cache
--------------------------------

The page-key cache was timed again with ``make synth-unit UNIT=pkc`` after the victim search and the tree initialization were given their register stages (see `Register stages for timing`_), the data bank lost the re-encryption job's copy of K and the small build grew to 56 entries. The before runs were made on ``2855f9b``, the after runs on ``4fcc3d2``, which has the same RTL as the tree of this document. The large runs were made while other jobs loaded the machine (a load of 15 to 20 on 8 cores).

.. list-table::
   :header-rows: 1

   * - Figure
     - Large build, before
     - Large build, after
     - Small build, before
     - Small build, after
   * - Standard-cell area
     - 33,799 µm²
     - 34,071 µm²
     - 12,456 µm²
     - 13,734 µm²
   * - Macros
     - 18
     - 14
     - 18
     - 14
   * - Worst slack after repair, failing endpoints
     - −530.3 ps, 5,000+
     - −549.1 ps, 349
     - −24.1 ps, 2
     - −51.3 ps, 3
   * - Register to register
     - −530.3 ps, 5,000+
     - −549.1 ps, 245
     - +550.7 ps, 0
     - +452.5 ps, 0
   * - Worst path after repair
     - ``u_waiters.busy_q`` to ``pick_unpin_entry_q``
     - ``prev_entry_q`` to ``u_queue.push_chain_q``
     - ``ghash_pkc_valid_i`` to ``u_waiters.count_q``
     - ``ghash_pkc_valid_i`` to ``u_waiters.count_q``

The data bank is 640 bits wide instead of 896, because a counter-mode entry keeps only its H powers and L*H there and the re-encryption job reads K from the issue bank, as the tracker entries do. That removes four of the eighteen macros in each build (four ``fakeregfile_128x64`` or 1,100.8 µm² on the large build, four ``fakeregfile_64x64`` or 917.3 µm² on the small build). The small build's eight extra entries fit in the same 64-word macros. With them and the second victim search its standard cells grow by 1,278 µm², against 917 µm² of macros saved, and the large build's grow by 272 µm², against 1,101 µm² saved.

On the large build the victim search now ends in its own register, and its worst path (−339.5 ps, ``shared_victim_q`` back into itself) is shorter than the −480.9 ps from the clock hand into the queue push before. No entry tag fails. The tree initialization no longer reaches the tracker's answer port. The limiting path of the unit now runs from the previous allocation's entry (``prev_entry_q``) through the hit check of the lookup in its second stage into the derivation queue's push (−549.1 ps) and the used bits (−339.7 ps). The waiters' round-robin pick into the answer still fails by −458.6 ps. The port paths that fail come from the GHASH unit's result valid through the end of an install into the waiters (114 endpoints, −249.4 ps at worst) and from the key store's zeroize broadcast into the answer's status (−346.9 ps, port to port).

Tracker picks
-------------

Every pick over the tracker entries takes one entry per cycle for a shared resource. The memory request, unpin, fault and write response picks are registered (``cie_tracker_pick``). Each takes its requests from entry flops, holds its grant in flops, reads the fields of the granted entry through the held index in the next cycle and keeps that entry out of the following pick. A held grant whose entry no longer requests is dropped. The tweak pick takes its candidates from the entries' key flags, and the first set bit of every pick is found through a prefix OR (``first_one`` in ``cie_tracker_pkg``).

Registered picks put a cycle into every step that waits for one. On an XTS write that is the tweak, the memory request and the response, and on the large build the entry then lives two cycles longer and the XTS write stream falls to 88.9% of bypass. Two of the three cycles are hidden again:

- An XTS entry whose page-key answer arrives reads its K2 in that cycle, through the answer's own entry number and ahead of the tweak pick. The answer's status is decided late in the page-key cache, where a zeroize turns a READY answer into NO_KEY in the cycle it leaves, so the status only marks the entry and cancels the side-lane op through a register a cycle later.
- The write response pick sees the memory B in the cycle it arrives, one cycle before the entry takes it from its register. Its grant is then ready in the cycle the entry finishes.

The memory request is still one cycle later, but an XTS write asks for memory as its encryption is picked, about eight cycles before its ciphertext lands and its W beat can leave, so its B does not move. The mean step times of an XTS write in the large build's write stream of ``perf_xts_bandwidth`` (seed hematite) are below, in cycles after the entry's reservation. The first column is the figure given in ``doc/test_plan.rst`` for the tree before the picks. The other two were measured with ``make test-one BUILD=large TEST=perf_xts_bandwidth TB_COVERAGE=0`` on ``61349ea`` and ``330e53c``.

.. list-table::
   :header-rows: 1

   * - Step
     - Before the registered picks
     - Registered picks only
     - With the answer and B taken early
   * - Key answer
     - 7.0
     - 7.0
     - 7.0
   * - Tweak done
     - 16.0
     - 17.0
     - 16.0
   * - Encryption issued
     - 18.0
     - 19.0
     - 18.0
   * - Memory write requested
     - 19.1
     - 21.0
     - 20.1
   * - Last memory W beat
     - 28.2
     - 29.3
     - 28.2
   * - Memory B
     - 76.4
     - 77.3
     - 76.4
   * - Response
     - 77.4
     - 79.3
     - 77.4
   * - Entry free
     - 78.4
     - 80.3
     - 78.4
   * - XTS write stream, % of bypass
     - 91.1%
     - 88.9%
     - 91.1%

The read latencies did not change, and every bandwidth figure stays above its target. The figures below were measured on ``330e53c`` with ``make test-one BUILD=<build> TEST=<test> TB_COVERAGE=0`` (``TB_TIMEOUT=3600`` for ``perf_ctr_bandwidth``). The counter-mode stream figures of the tree before the picks are those in the README, which were not measured again here.

.. list-table::
   :header-rows: 1

   * - Test and figure
     - Large build
     - Small build
   * - ``perf_xts_bandwidth``, XTS reads, writes and even mix, % of bypass (target 90%)
     - 95.8%, 91.1%, 95.2%
     - 98.9%, 100.0%, 100.0%
   * - ``perf_xts_latency``, XTS read latency (target at most 16)
     - 12 cycles for each of the 64 reads
     - 12 cycles for each of the 64 reads
   * - ``perf_ctr_latency``, counter-mode read latency with a metadata hit (target at most 8)
     - 6 cycles for each of the 64 reads
     - 8 cycles for each of the 64 reads
   * - ``perf_ctr_bandwidth``, counter-mode reads, writes and even mix, % of bypass (target 90%)
     - 98.6%, 97.2%, 93.8% (99.9%, 97.2%, 94.5% before)
     - 98.3%, 100.0%, 100.0% (98.5%, 100.0%, 100.0% before)

A counter-mode read also asks for memory a cycle later through the registered memory request pick. The small losses in the counter-mode read and mix streams were not traced to a step.

The tracker was timed with ``make synth-unit UNIT=tracker BUILD=<build>`` on ``330e53c``, one or two runs at a time on the shared machine (a load of about 15 on 8 cores). The before row of the large build is the run on ``2855f9b``, the tree before any of the pick changes, as recorded for that run and not repeated here. Slack is given after repair.

.. list-table::
   :header-rows: 1

   * - Run
     - Area
     - All paths
     - Between registers
     - Worst groups
   * - large, ``2855f9b``
     - 53,304 µm²
     - −2,445.4 ps, 5,000+ endpoints
     - −2,173.6 ps, 3,922 endpoints
     - from the metadata engine's commit answer into the read stream's side fields and the entries' control, from the page-key answer to the issue-bank read entry (−2,146.8 ps), and between registers from the entries' fields into the read stream's side fields (−2,173.6 ps) and the entries' control (−2,166.6 ps)
   * - large, ``330e53c``
     - 54,915 µm², 45 macros
     - −1,559.3 ps, 4,986 endpoints (1,172 port to port, 3,673 port to register, 138 register to register)
     - −392.3 ps, 2,551 endpoints
     - from a memory read beat to the data-key read valid and entry (−1,559.3 ps), from the page-key answer to the issue-bank read entry (−1,390.9 ps), from the metadata engine's increment answer to the read response valid (−1,194.5 ps) and into the entries' control (−945.2 ps, 512 endpoints), and between registers from the entries' fields into the re-encryption job's state (−392.3 ps), the XTS key bypass (−381.8 ps), the counter lookup register (``ctr_q``, −381.5 ps) and the entries' control (−365.1 ps, 250 endpoints)
   * - small, ``330e53c``
     - 28,967 µm², 13 macros
     - −1,214.4 ps, 1,902 endpoints (786 port to port, 1,116 port to register)
     - +28.0 ps, none failing
     - from a memory read beat to the data-key read entry (−1,214.4 ps), from the page-key answer to the issue-bank read entry (−1,112.3 ps), and from the metadata engine's commit answer to the read response valid (−1,103.0 ps) and into the entries' control (−654.9 ps, 192 endpoints)

Yosys took 2,431 s on the large build and 469 s on the small build. No group into the read stream's side fields, the side-lane fields of the XTS path or the write response pick is among the ten worst port groups of either build or the ten worst groups between registers of the large build (the small build has no failing group between registers), so the large build's former worst group between registers (entries' fields into the read stream's side fields) no longer limits the unit.

Every failing path of the small build starts at a unit input. On the large build the worst path of all but 138 failing endpoints starts at a unit input, although 2,551 endpoints also fail on a path between registers. Those port paths have a third of the cycle on each side of the unit and must be judged in ``make synth``. The page-key answer reaches the issue-bank read entry through the early K2 read of an XTS tweak, whose entry check (an indexed read of the entry's flags) selects between the answer's entry and the tweak pick's index, and the pick's index then passes the entry multiplexer. The picks still combinational are the page-key and counter lookups, the increments, the tags, the encryption and keystream ops, the read responses and the stream starts.

Fourth pass on the page-key cache and the key store
---------------------------------------------------

On the large build the page-key cache's limiting path of the third pass ran through about 70 cells in series (mostly ``AO21``). Each lowest-entry search was written as a loop that overwrites the index, and Yosys maps that loop to a chain through every entry. The hit check of the lookup's second stage used such a search before the derivation queue's push, and so did the victim search and the waiters' round-robin pick. The searches are now trees of two-way picks of depth log2 of the entry count, with the same result, zero when no bit is set. The previous allocation is masked out of the match through a registered one-hot copy of its entry (``prev_onehot_q``). The push of a chain key and the used bits read the match itself, because the tags of valid entries are unique and the match has at most one bit set, which the checker asserts. A lookup is answered in the same cycle as before.

The key store registers the dirty mark of an activation result and its answer to the cache (see `Register stages for timing`_). The key store's take of random words (``rng_kst_valid_i`` to ``kst_rng_take_o``) is still a port-to-port path through one gate. The take may only be high in a cycle with the valid, as the checkers of both units require, so no register stage fits there. The randomness unit itself does not use the take.

All runs below were made with ``make synth-unit`` on the shared machine. The before figures of the page-key cache are those of the third pass (``4fcc3d2``, the same RTL as the base of this pass), and those of the key store come from runs on the base of this pass (``9892ca7``) made on the same day as the after runs. The large page-key cache's after run was made on ``cb6f9fc`` with the key store's changes not yet committed, which do not enter ``cie_pkc``, and with port budgets read before the key store's answer register. Its budget for ``ks_pkc_derive_ready_i`` is therefore tighter than that of the committed tree. The other after runs were made on ``ba5a796``.

.. list-table::
   :header-rows: 1

   * - Unit and build
     - Worst slack, all paths, before
     - Worst slack, all paths, after
     - Register to register, before
     - Register to register, after
     - Standard-cell area, after
   * - page-key cache, large
     - −549.1 ps, 349 endpoints
     - −131.5 ps, 21 endpoints
     - −549.1 ps, 245 endpoints
     - +325.0 ps
     - 34,344 µm² (was 34,071 µm²)
   * - page-key cache, small
     - −51.3 ps, 3 endpoints
     - +66.6 ps
     - +452.5 ps
     - +638.2 ps
     - 13,827 µm² (was 13,734 µm²)
   * - key store, large
     - −156.4 ps, 2 endpoints
     - −156.3 ps, 1 endpoint
     - +699.5 ps
     - +648.2 ps
     - 3,211 µm² (was 3,232 µm²)
   * - key store, small
     - −206.9 ps, 2 endpoints
     - −147.9 ps, 1 endpoint
     - +1,254.0 ps
     - +1,217.1 ps
     - 1,743 µm² (was 1,763 µm²)

Every endpoint of the large page-key cache that still fails is a port path. The key store's zeroize slot reaches the answer's status through the check of a READY answer against the withdrawn slot (``ks_zeroize_slot_i`` to ``pkc_trk_answer_o``, −131.5 ps, port to port), and the GHASH unit's result valid reaches the waiters' wait counters through the end of an install (``ghash_pkc_valid_i`` to ``u_waiters.count_q``, −69.8 ps at 20 endpoints). Its worst path between registers runs from the registered tree initialization into the waiters' wait counters. Both builds of the key store fail only on the randomness take, and their worst paths between registers (from the pending locks into the generations on the large build, from the LOAD slot into the loaded key before and into the slot flags after on the small one) run through logic that did not change, so the differences in those columns come from the tools.

The key store's answer register holds each derivation request one cycle longer, against about 510 cycles for the derivation itself. On ``ba5a796``, with a testbench built with coverage, ``make test-one BUILD=large TEST=perf_ctr_latency`` gives 6 cycles at most over its 64 reads, and ``make test-one BUILD=large TEST=perf_ctr_new_page`` gives 95.7% of bypass for new-page reads and 11.5% for new-page writes. No run of the new-page case was made on the base of this pass, so the change in that figure is not measured.

Re-encryption job storage
-------------------------

The re-encryption job keeps the line of each slot in a slot buffer of ``REENC_SLOTS`` x ``BEATS`` data words, split into two banks of even and odd words, each behind ``cie_ram_1r1w``. A bank holds 8 x 128 bits on the small build and 4 x 512 bits on the large build, so both stay in flops under the 4,096-bit rule. Each bank has one write port and one read port. On the write port, memory read beats go first and keystream merges take the cycles they leave. On the read port, write data read a cycle ahead goes first, then a merge, then a GHASH fetch.

Keystream is no longer XORed into a word as it lands, because that would need a read port per word. The old and new keystream blocks of a beat are granted to the AES lanes back to back, so they land next to each other and a pad register joins them. The pair is queued and merged into its word with one read and one write. The queue holds 4 pairs on the small build and 2 on the large build, and a pair is counted from its first grant, so the queue can never overflow. A line is checked only after all its merges are written. GHASH beats are fetched ahead into a one-word register, and the job asks for the GHASH port once the beat is there. The stored tag now seeds the old GHASH sum, so the per-slot stored-tag register is gone and the check tests the sum for zero.

The other arrays of the job stay in flops:

.. list-table::
   :header-rows: 1

   * - Array
     - Bits (small, large)
     - Reason it stays in flops
   * - old and new GHASH sums (``old_sum_q``, ``new_sum_q``)
     - 512, 1,024
     - E(J0) and GHASH results of different slots land in the same cycle, and every slot's sum is checked in parallel
   * - minors of the page (``minors_q``)
     - 448, 448
     - the commit answer writes all 64 minors in one cycle, and the minor of the next line is read in the cycle it is handed to a slot
   * - old and new page keys and H powers (``old_key_q``, ``new_key_q``, ``old_powers_q``, ``new_powers_q``)
     - 1,792, 1,792
     - two entries, far below the 32 words of the shallowest register-file macro, and the lane issue reads a key while the GHASH op reads the powers in the same cycle

The tracker of the small build was synthesized with ``make synth-unit UNIT=tracker BUILD=small`` before the change (``9892ca7``) and after it (``360de21``). The second run was made under a load of about 18 on 8 cores, so its Yosys time cannot be compared with the first.

.. list-table::
   :header-rows: 1

   * - Tree
     - Area (µm²)
     - Cells
     - Macros
     - Worst slack, failing endpoints
     - Register to register
     - Yosys (s)
   * - ``9892ca7``
     - 28,729.6
     - 219,748
     - 13
     - −1,642.9 ps, 2,242
     - −326.5 ps, 36
     - 226
   * - ``360de21``
     - 28,150.7
     - 211,681
     - 13
     - −1,487.7 ps, 2,342
     - −351.0 ps, 37
     - 1,434

The standard cells shrink by 578.9 µm² (2.0%). The worst register-to-register paths of both runs start in the tracker entries (``u_entries.ctl_q`` before, ``u_entries.info_q`` after) and none of them passes through the job. The large build was not synthesized after the change.

``make test-trk`` reports the job's length. The plain job (``ctr_overflow_page``) takes 862 cycles on the large build against 853 before, and 1,933 on the small build against 1,882. With whole-line writes to other pages at full rate (``ctr_overflow_fairness``) it takes 2,005 cycles against 2,025 on the large build, and 5,716 against 5,712 on the small build. The small build's plain job is 2.7% longer, because its GHASH fetches, merges and write-data reads share two read ports where the flops had one per word.

Metadata cache area
-------------------

With the rule for two-port arrays of exactly 4,096 bits, the sixteen 64 x 64 slices of the small build's metadata cache are sixteen ``fakeregfile_64x64`` macros (3,669 µm² of macros). In ``make synth-unit UNIT=mde BUILD=small`` on ``9f01a21``, the metadata cache takes 8,111 µm² of standard cells (60,257 cells), and the metadata engine without it 17,633 µm². In the last ``make synth-small``, on the tree before the rule, the metadata cache took 34.3% of 165,883 µm², about 56,900 µm². The large build's slices are 256 words deep and were macros before. The other areas of the tables are not affected by the rule, because no other array of the two builds holds exactly 4,096 bits in 32 words or more. The re-encryption job's tag buffer (512 x 8) stays in flops.

Yosys run time
--------------

Yosys took 150 minutes of the last ``make synth-large`` run. On units of the small build most of the time goes into ABC. In ``make synth-unit UNIT=tracker BUILD=small``, Yosys's own accounting gives the ``abc`` pass 42% of the run (139 s) and ``opt_expr`` 16% (54 s). The tracker's ABC input, replayed in ``yosys-abc`` with a timer after each step of the ``abc`` pass's delay script, spent 99 s in ``&dch -f``, 42 s in ``dnsize``, 20 s in ``&nf`` and 16 s in ``dc2``, of 185 s. The large build's tracker hands ABC a netlist about 2.2 times as large (42 MB of BLIF against 19 MB), and the ``abc`` pass took 762 s on it against 139 s, 67% of the time Yosys accounted in a run of 45 minutes wall-clock (``make synth-unit UNIT=tracker BUILD=large``). ABC's time grows faster than its netlist, so the large flattened units account for most of the whole large build's time.

Three cuts were measured on the tracker of the small build, and none of them is free, so the script is unchanged:

.. list-table::
   :header-rows: 1

   * - Change
     - Time
     - Result
   * - ABC's delay script without ``&dch``
     - 78 s of ABC instead of 185 s
     - mapped area 3.2% larger (16,352 against 15,838 µm² in ABC's estimate) and 37 ps slower (2,256 against 2,220 ps)
   * - ``&dch -f -C 100`` instead of ``&dch -f``
     - no shorter (``&dch`` 107 s against 99 s)
     - area and delay within 0.3%
   * - the tracker's entries, XTS path, re-encryption job, landing and allocation kept as modules instead of flattened
     - ABC 74 s instead of 139 s in Yosys's accounting, 134 s instead of 192 s of user CPU time in the Yosys process
     - same area (26,075 against 26,034 µm²), but the worst register-to-register slack falls from −98.8 ps at 4 endpoints to −339.7 ps at 263 endpoints, because ABC can no longer restructure paths across those boundaries

The ABC replays were timed in wall-clock seconds while the machine was loaded, so differences of less than about 10% are not significant. Arrays that are built as multiplexer trees rather than memories were not examined, and the split of the large build's time between passes was not measured beyond the tracker's run in the table above.
