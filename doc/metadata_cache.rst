==============
Metadata cache
==============

The metadata cache holds the counter-mode metadata that the metadata engine works on: verified counter blocks and tree nodes in the counter-and-node array (``cie_mdc_lines``), and data tags in the tag-line array (``cie_mdc_tags``). ``cie_mdc`` contains both. Both arrays keep their 64-byte lines in eight 64-bit ``cie_ram_1r1w`` slices, one read and one write per slice and cycle, and keep tags, valid, dirty and hold bits in flops, so a lookup compares the four ways of one set in one cycle.

.. list-table::
   :header-rows: 1

   * - Item
     - Large build
     - Small build
   * - Counter-and-node lines (``MDC_LINES``)
     - 256, 64 sets of 4 ways
     - 64, 16 sets of 4 ways
   * - Tag lines (``TAG_LINES``)
     - 256, 64 sets of 4 ways
     - 64, 16 sets of 4 ways
   * - Resident tag footprint it must hold
     - 128 lines (16 pages)
     - 32 lines (4 pages)
   * - Tag hold entries
     - 4
     - 4
   * - Tag fetch slots
     - 8
     - 4
   * - RAM bits, both arrays
     - 262,144
     - 65,536


Counter-and-node array
======================

A line is named by a key (``meta_key_t``): a counter block by its window page, or a node by its line in the tree area. The low key bits select the set. A lookup that hits returns a line handle (set and way), and you pass that handle with the key to every later update and read, which check the pair again in their first cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Timing
     - Notes
   * - Lookup
     - answer 1 cycle after the request, always accepted
     - ``HIT`` with the handle, ``MISS``, or ``BUSY`` while a fill of the key or an eviction of its line runs; a lookup with ``hold`` set pins a hit line, and one with ``keep`` set marks it kept until its next update
   * - Release
     - takes effect at the next edge
     - unpins a held line
   * - Update
     - answer 2 cycles after the request; ``ready`` is low only in eviction read and install cycles
     - writes or increments a field of 1 to 64 bits at any bit offset, touching at most two slices; answers ``DONE`` or ``OVERFLOW`` with the old field, or ``GONE`` without a write. With ``check_major`` set, slice 0 is read as well, and an update whose line holds the key but another value in slice 0 answers ``MAJOR`` with slice 0 and without a write
   * - Read
     - data 1 cycle after the read; ``ready`` is low when an update or eviction read needs a requested slice at another line
     - returns the requested slices and whether the line still held the key
   * - Fill
     - visible to lookups 2 cycles after acceptance when a free or clean way exists, later behind a dirty victim
     - the line is written whole, clean or dirty as requested. A fill with ``keep_dirty`` set that would need a dirty victim is refused instead: ``fill_refused`` pulses in the cycle after acceptance and the fill is dropped. While ``eng_mdc_refuse_held_i`` was high in the previous cycle, a fill that finds every way of its set held is refused in the same way, with or without ``keep_dirty``, and ``fill_blocked`` pulses with ``fill_refused``, because a held line is never a victim and the one fill in flight would otherwise keep every later fill out until a release. The engine drives that input while derivation is stopped. Otherwise, and when only some ways are held, the fill waits for a way
   * - Clean-only fill
     - installed as a fill without a dirty victim, or refused in the cycle after acceptance
     - a fill taken with ``eng_mdc_fill_clean_only_i`` high. It takes a free way or a clean line that is neither held nor being written, and otherwise ``fill_refused`` pulses and the fill is dropped. It never evicts a dirty line and never waits for a way
   * - Eviction
     - valid 3 cycles after the victim choice, held until taken
     - key and 64 bytes of a dirty victim; the fill installs in the cycle after the handoff
   * - Invalidate
     - one cycle
     - clears every line, hold, fill and pending eviction


``read ready`` depends combinationally on the update request of the same cycle.

Ordering rules
--------------

An update reads its slices in its first cycle and writes them in the second. An increment toggles the bits of its field in place in the field's two-slice window, under a mask shifted from the write stage registers while the RAM is read, so the RAM data passes no shifter on its way back to the RAM. A write in one cycle is forwarded into every read of the same slice and line issued in that cycle, and a read one cycle later finds it in the RAM, so increments in consecutive cycles never overwrite each other (RULE_SLICE_FORWARD). The victim choice skips held lines and lines with an update in either stage (RULE_EVICT_STALL), and a line being evicted answers updates with ``GONE`` (RULE_SEALED_CHECK). Among the others it takes a free way, then a clean line, then a dirty line, and a kept line only when the set holds nothing else. The engine sets ``keep`` on the lookup of a write, because a write's block is clean until its increment, and a clean victim chosen while the write waits for its page key would make the increment answer ``GONE`` and the write look up again, possibly without end. A lookup in the install cycle of its key hits, and one between fill acceptance and install answers ``BUSY``, never ``MISS`` (RULE_FILL_BYPASS).

Tag-line array
==============

A tag line is named by its window page and the upper three bits of the line index. Each of its eight tags has a valid and a dirty bit, and each tag is one slice, so a tag write is a single slice write with no read.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Timing
     - Notes
   * - Tag write
     - written 1 cycle after acceptance if the line is present or a free or clean way exists; 2 more cycles when a dirty line must move to the hold
     - allocates the line without a fetch and sets the tag valid and dirty
   * - Tag lookup
     - answer 1 cycle after the request; ``ready`` is low in eviction read cycles
     - ``HIT`` with the tag, ``MISS`` (a fetch was started in ``slot``), ``PENDING`` (join the fetch in ``slot``), or ``BUSY`` (try again)
   * - Tag fill
     - merged or installed 1 cycle after acceptance, 2 more cycles when a dirty line must move to the hold
     - tags valid on chip are kept; a fill that finds no way is dropped and its waiters look up again
   * - Write-back
     - offered exactly 3 cycles after the eviction read of its line when no other write-back is offered or waiting (see below), then held until taken
     - key, 64 bytes and a strobe per dirty tag from a hold entry
   * - Acknowledge
     - frees the hold entry at the next edge
     - give the ``entry`` of the write-back
   * - Invalidate
     - one cycle
     - clears every line, fetch slot, hold entry and waiting write or fill. You must give it only while no tag line fetch or write-back is outstanding in memory


A write and a fill wait in separate registers, and the fill goes first, so a write that waits for a way in its set never holds up the fills that free it.

Hold and fetch rules
--------------------

An evicted dirty tag line moves to the hold and serves lookups until memory acknowledges its write. A lookup of a tag that the held copy does not have answers ``BUSY``, so the line is not fetched while its write is outstanding, and a line whose older copy is in the hold is not evicted a second time (RULE_TAG_HOLD). A dirty line with a fetch outstanding is not evicted, so no write-back of a line is issued while a fetch of it is outstanding, and the fill merges into the on-chip copy (RULE_TAG_FETCH_ORDER).

The eviction read is the one cycle in which the array reads the whole victim line, and apart from an invalidate it is the only cycle after reset in which ``mdc_eng_tag_lookup_ready_o`` is low. The line is captured into its hold entry in the next cycle. If the write-back port offers nothing in the cycle after the eviction read and no other evicted line is waiting to be offered, the line's write-back is offered exactly 3 cycles after its eviction read (RULE_TAG_WRITEBACK_CYCLE). Otherwise it is offered later, after the write-backs that wait, lowest hold entry first.

Metadata engine
===============

The metadata engine (``cie_mde``) answers the tracker's counter lookups and minor increments from the metadata cache, keeps the data tags in the tag-line array, fetches and verifies counter blocks and tree nodes, and runs the tree initialization. It contains the cache, the walk slots (``cie_mde_walks``, with each walk in ``cie_mde_walk`` and ``cie_mde_walk_levels`` and the fetched lines in ``cie_mde_walk_lines``), the eviction buffer with its write-back chain (``cie_mde_evb``), the memory side (``cie_mde_mem``), the re-encryption job's commit and tag read (``cie_mde_job``) and the tree state (``cie_mde_tree``). The tree outputs (``mde_ctr_open_o``, ``mde_tree_init_o``, ``mde_tree_init_busy_o``) and the cache's invalidate are each driven by a flop, because they fan out to the tracker, the page-key cache and the cache arrays.

Lookups
-------

A lookup runs through a five-stage pipeline that never stalls. It looks up the page's counter block, reads the major and the line's minor, and, for a read whose counter is not (0, 0), looks up the line's tag. The answer is given exactly 5 cycles after the lookup is accepted when the block and the tag are on chip, and for a write or a zero counter whenever the block is on chip. A lookup that cannot finish in the pipeline waits in a table with one entry per tracker entry and is looked up again later:

.. list-table::
   :header-rows: 1

   * - Cause
     - The lookup waits for
   * - Counter block not cached
     - the end of the walk of its counter block, which it starts in a free walk slot or joins
   * - Tag line not cached
     - the fill of the tag line fetch that it started or joined
   * - Cache port taken, fill of the block in progress, tag array busy
     - nothing, it is looked up again at once

Waiting lookups are looked up again ahead of new ones. The lookups of the page a walk has just installed go before the others, and no walk starts until they have been looked up again, so a walk of another page in the same set cannot evict the block before it is used. The others are looked up again in tracker entry order, starting from the entry after the one that started the last walk, and a new lookup that misses starts no walk while an earlier miss still waits. Walks therefore go round the waiting entries in turn. Answers come in any order and carry the tracker entry. Every answered lookup leaves the line handle of its block with its tracker entry, and with its page in a table of 32 recent pages indexed by the low page bits, for later increments. Give ``write`` low on the lookup of a partial write, because only a read lookup returns the stored tag.

Increments
----------

An increment is answered exactly ``CTR_INCR_LATENCY`` (2) cycles after it is accepted. It increments the minor in place through the line handle of the page's last answer, or of the entry's own last answer when another page has taken that table slot since. The cache checks the block's key and major in the same operation, so an entry can increment a block it never looked up. A whole-line write of the tracker does so on a page whose major it has seen in an earlier answer.

.. list-table::
   :header-rows: 1

   * - Answer
     - Meaning
     - What the tracker does
   * - OK
     - the minor was incremented, the answer carries the new minor
     - encrypts the line under the new counter
   * - OVERFLOW
     - the minor is at 127, nothing changed
     - starts the page's re-encryption job
   * - MAJOR
     - the block holds another major, given in the answer, nothing changed
     - pins the key of that major and increments again
   * - RETRY
     - the block has left the cache, or the tree is not open
     - looks the line up, which walks the block in

An increment is refused (``ready`` low) only in the cache's eviction read and install cycles. An increment whose block has left the cache answers RETRY and does not wait on a walk, so the write's next lookup starts the walk.

Walks
-----

Up to 8 or 4 walks run at once, beside the write-back chain, and the lookups of a page wait only for the walk of its counter block (see Walks in the RTL in ``doc/metadata_protocol.rst``). A walk probes the counter block and then each node above it, in the cache and in the eviction buffer, until it finds one on chip, or reaches the root. A node found in the eviction buffer gives its slot like a cached one. A counter block found there makes the walk wait until its entry retires and then probe again, because the block must come back from DRAM through its updated parent. A zero slot in the first cached level, or in the root, makes every level below it pristine, and the walk installs them as zero lines without a fetch. Otherwise the walk fetches every missing level at once (ID class ``MEM_CLASS_META``, index the level), requests each tag from the tagger as its line arrives, and checks the levels from the top down against the slot of the level above. Each tag request reads its line from the walks' line store one cycle ahead, and a block's request waits 2 more cycles for the sum of its minors. A zero slot met on the way down ends the fetched part, and the rest is pristine.

Verified and pristine lines are installed clean. Every fill, of a node or a counter block, waits until the eviction buffer has room for a whole chain, reserves it, and may then evict a dirty line into the buffer. The engine drives ``eng_mdc_fill_clean_only_i`` low, so none of its fills is clean-only. A free way or a clean line that no write lookup has kept is taken first. The write-back chain of a victim that is a child of the node being installed finds that node in the cache, because its first lookup comes in the install cycle or later, so the node is never fetched a second time into the buffer.

Eviction buffer
---------------

The eviction buffer holds dirty counter blocks and nodes on their way to DRAM, in ``EVB_ENTRIES`` entries (16 in the large build, 12 in the small build) whose keys are compared in flops. An entry is free, open or sealed. A dirty victim is taken only into a reserved chain of ``TREE_LEVELS + 1`` entries (8 or 6), so at most one chain runs at a time and the buffer never fills with chains that wait for each other.

The chain of a victim probes its parent, then each level above, in the cache and in the buffer, until it finds one in the cache or reaches the root. A level found sealed in the buffer makes the chain wait until that entry retires and probe again. The levels between the victim and the first cached ancestor are then brought into open entries from the top down, each fetched (ID class ``MEM_CLASS_META``, index 32 + entry) and checked against the slot above it, or created as zeros under a zero slot. From the victim upward each line then gets its tag from the tagger (a node first raises its version by one), is sealed in the cycle the tag op takes its content, and has the tag placed in its parent: an open entry of the chain, the cached ancestor through a slot update that marks it dirty, or the root. A sealed entry is written to DRAM with every strobe (index 48 + entry) and retires when memory has acknowledged the write and its parent holds its tag. Until then lookups and walks find it and read it, and nothing writes it.

Parent fetches of the chain go ahead of those of the walk. Tag ops of the chains and the walks take turns at the tagger, because a chain that is answered ``no_key`` asks again at once, and during a health alarm its retries would otherwise keep every walk out. Slot updates of the chain go ahead of increments on the update port.

Key requests
------------

Every counter block and node has its own tree-derived tag key, so the engine tells the page-key cache which keys it will need before it sends the tag ops. A request on ``mde_key_req_o`` carries the chain bit, the kind, the object and the epoch (major, or version bits 63 to 7), and it has no answer. The chain asks for the key of its victim's tag as the victim enters the buffer, so that the derivation runs beside the parent fetches. The walk asks for the key of each fetched level as the first beat of its line, which holds the major or version, arrives, and drops the request once the level's tag op has gone. A request of the chain goes ahead of one of the walk.

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - Write-back answered with an error
     - Fault type 5 for the line, the entry retires, and the tree enters the failed state.
   * - Parent fetch error, parent mismatch or a cached ancestor that left
     - The open entries of the chain are freed, fault type 7 is logged for the line, and the tree enters the failed state.
   * - Tagger answers ``no_key`` to a verify or seal op
     - The chain sends the same op again and waits, without a fault.
   * - Tree initialization
     - The chain stops at its next step or its next ``no_key`` answer, no entry is written, and the buffer is cleared with the cache.

In the failed state ``mde_tree_failed_o`` is high and every counter lookup is answered ``CTR_UNAVAILABLE`` until the next tree initialization.

Key-wait limit
--------------

The lookups that wait on a walk count their key wait through the walk, because none of them holds a waiter in the page-key cache. The walk counts the cycles in which ``rng_mde_stalled_i`` is high (derivation stopped by a health alarm or waiting for a seed) while it waits in any of these ways:

* one of its fetched levels waits for its tag, from the first beat of that level's line to the tag answer,
* it is held on an eviction-buffer entry that has not retired or has not been filled,
* it is stale and waits for the chains on its path to end before it probes again,
* its fill was refused and waits for room in the eviction buffer,
* its fill was refused because every way of its set is held, and waits for a release in that set.

A chain that holds up the walk in the last four cases can itself be waiting for its own tree keys, so those cycles count as key wait too. The count runs over every restart of the walk and is cleared when its slot goes idle. The compare with ``regs_mde_key_wait_limit_i`` (KEY_WAIT_LIMIT) is registered, so the walk gives up one cycle after the count exceeds the limit, at a check or fill of a level or in one of the wait states above. Its waiting lookups are then answered ``CTR_KEY_WAIT`` at once, and the tracker logs fault type 8 for each of them. A walk that gives up with fetches or tag ops in flight drains them and ends without a fault of its own. A walk that gives up while it is held or waiting to probe again has nothing in flight and ends at once. The buffer entry and the chains it waited for are left as they are. A lookup that joins the walk after the give-up looks up again at its end and starts a new walk.

A commit whose walk gives up is answered ``CTR_FAULT`` at once, and that walk logs fault type 8 for the line it waited on, because the job has no request of its own in the engine.

Commit
------

The re-encryption job commits a page through ``trk_mde_commit_i`` (page and major). The engine looks the counter block up with a hold, walking it in first when it is not cached, reads the whole block, and then writes the major plus one and seven zero slices through the update port, so the block is dirty afterwards. Increments are refused from the read to the last write. The answer gives ``CTR_OK`` with the 64 minors the block held, ``CTR_FAULT`` when the walk fails or the block holds another major, and ``CTR_UNAVAILABLE`` when the tree is not open. An increment at the old major answers MAJOR from then on. One commit runs at a time, and a commit of a cached block is answered 14 cycles after it is offered.

Tag read
--------

The job reads one tag line of a page through ``trk_mde_tag_read_i`` (page and part, lines 8 x part to 8 x part + 7). The engine looks up the eight tags in turn on the tag port whenever the lookup pipeline leaves it free. A tag line that is not on chip is fetched as for a lookup, and the read waits for the fill and looks up again. Reads are taken one at a time, so answers come in request order. The answer gives ``CTR_OK`` with the eight tags, ``CTR_FAULT`` when the fetch returns an error (fault type 4), and ``CTR_UNAVAILABLE`` when the tree is not open. A read of a tag line on chip is answered 17 cycles after it is offered.

Tag lines
---------

A tag write from the tracker goes into the tag-line array without a fetch. A dirty tag line that leaves the array is written back with strobes for its dirty tags (ID class ``MEM_CLASS_TAG``, index 8 + hold entry), and a missing tag line is fetched (index the fetch slot). Write-back addresses go first, then walk fetches, then tag line fetches. The tag of line ``n`` is 64-bit slice ``n mod 8`` of its tag line, and tag byte 0 is bits 7 to 0.

Tree initialization
-------------------

A TREE_CMD write or a zeroize of the tree key slot starts an initialization when none runs. Waiting and new lookups are answered ``CTR_UNAVAILABLE``, and increments RETRY. The engine waits until ``trk_mde_ctr_held_i`` is low, no tag write is offered, the walk, the chain and the commit are idle and no fetch or write-back is outstanding. It then pulses ``mde_tree_init_o`` for one cycle and clears both arrays without a write-back, asks the randomness unit for a 96-bit epoch, and on its arrival clears the root and the failed state and sets the tree ready. After reset the tree is not ready until the first initialization.

Faults and counters
-------------------

Faults are raised with the internal bit, the tree key slot and the address of the metadata line.

.. list-table::
   :header-rows: 1

   * - Type
     - Raised when
   * - 2, 3
     - a fetched counter block or node does not match its parent's slot
   * - 4
     - a counter block, node or tag line fetch returns an error
   * - 5
     - a tag line, counter block or node write-back returns an error, and its hold or buffer entry is released (for a counter block or node the tree also enters the failed state)
   * - 7
     - a write-back chain is discarded
   * - 8
     - the tagger answers ``no_key`` for a line fetched by a walk, or the walk of a commit gives up at the key-wait limit

The lookups that wait on a failed walk or tag line fetch are answered ``CTR_FAULT``, and those of a walk that gave up at the key-wait limit ``CTR_KEY_WAIT``. The miss counters count a hit for every OK answer of a lookup that never missed its block, a miss once per lookup that started or joined a walk, every metadata and tag line fetch at its address handshake, and every tag line write-back at its address handshake.

Testbench
=========

``make test-mdc`` builds ``dv/mdc/cie_mdc_tb.sv`` for both builds and runs it under every seed in ``dv/tests/cases/mdc_seeds.txt``. The bench keeps its own model of the lines on chip, the newest value of every tag and the memory copy, and checks every answer against it. Directed tests name the rule they check. In held_set_refusal hold lookups take every way of one set, and a fill into it, with and without ``keep_dirty``, must be refused with ``fill_blocked`` in the cycle after acceptance, without an install or an eviction, while a fill into another set still installs. With ``eng_mdc_refuse_held_i`` low the fill must still wait after 64 cycles, and it must be refused once the input rises. After a clean or a dirty way is released, the same fill must take that way, directly or through an eviction. In held_set_dirty_way three ways are held and the fourth is dirty, so the fill must evict it, or be refused without ``fill_blocked`` when ``keep_dirty`` is set. Every run checks ``fill_blocked`` against the bench's own record of holds and releases, and random_held lets hold lookups take every way of a set while ``eng_mdc_refuse_held_i`` is high in 60% of the cycles. Add ``+trace`` to a run to print every request and answer.

``make test-mde`` builds ``dv/mde/cie_mde_tb.sv`` for both builds and runs it under every seed in ``dv/tests/cases/mde_seeds.txt``. The bench plays up to 16 tracker entries against a model of every counter and tag, with a memory that answers out of order and checks that no line is accessed while a write to it is outstanding, and a tagger that computes a keyed hash. Its fetch tests write a tree image into memory and set the root by hierarchical reference. A random test over a footprint of four times the cache's lines runs with continuous evictions and write-back chains, and every line it wrote is read back through walks that verify the written blocks and nodes. It checks the hit and increment latencies, every answer, the fault entries and the initialization steps. The check of the major on an increment and the keep-dirty fill are tested here and not in the cache's own bench. Two tests cover the tree generation: one puts a tag answer of the previous generation ahead of each of a chain's real answers, and one starts a tree initialization (by TREE_CMD and by a tree-slot zeroize) while a chain waits for its tag answer, holds that answer for 300 cycles, and checks that the initialization waits for it and that no root write, metadata write or fault follows. In walk_key_wait_alarm the bench's tagger holds as many ops as the cache's tagger and answers each ``no_key`` once its own stopped count passes KEY_WAIT_LIMIT (300). With a chain in every slot asking again after each answer, a read whose walk fetches its counter block must get a tag op into the tagger and be answered ``CTR_KEY_WAIT`` more than 300 cycles after its lookup and no more than 365 cycles after the first beat of its walk, with no engine fault. In walk_held_key_wait_alarm the same tagger stops the chain of a dirty block at its uncached L1 node, and a read under that node, whose walk is held on the chain's node entry, must be answered ``CTR_KEY_WAIT`` more than 300 cycles after its lookup and no more than 365 cycles after its walk was held, with no engine fault. After the alarm the node must have been fetched exactly once and both pages must read back. In both tests the writes started during the alarm can have walks held up by the same chains, so each of them must be answered ``CTR_OK`` or ``CTR_KEY_WAIT``.

Limits
======

- The engine with its cache was synthesized for the small build by ``make synth-unit UNIT=mde BUILD=small``, with port budgets taken from the top level's connections. It misses 2222 ps by 370.2 ps on 12 endpoints, 8 of them between registers, from the tree's open flag through the acceptance of an increment into the cache's victim choice. A victim choice from registered state, checked one cycle later, met 2222 ps between registers (+18.3 ps) but failed ``make test-mde`` once the walk slots were merged, so it is not in this release. The large build has not been synthesized.
- A tag fill that finds every way of its set pinned by fetches or held copies is dropped, and its waiters must look up again.
- One write-back chain runs at a time, so evictions of dirty lines are served one after another, and fills that must evict a dirty line wait for it. A walk that meets the running chain's lines ends, and its lookups walk again.
- A tag read returns the tag that DRAM or the tag array holds for every line. A line that was never written does not read as zero, so the job must ignore the tags of lines whose counter was (0, 0).
- A counter block in the eviction buffer is not answered from there. Its lookups wait until the entry retires and the block is fetched again.
