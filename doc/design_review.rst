=============
Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the timing and bandwidth budgets. Each row below
is a fault that was shown with a failing case. The first twelve rows come
from the review of the architecture, the next six from a second review of
the fixes, rows 19 to 24 from the review of the metadata concurrency
change, which was made after the footprint tests starved, and rows 25 to 31
from the review of the write-back chain slots, the last two of which were
found while checking that review. The rules that follow from them are part of the interface
specification.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - 1
     - Lines A and B of one page are both at minor 127. The write to A starts
       the page's re-encryption, which waits for the work on the page to
       drain, while the write to B waits for the re-encryption. Neither
       moves and the trackers fill up.
     - High
     - Only requests that already hold a counter value drain. Every other
       request on the page, a second write at 127 included, waits like a
       new request and takes its counter after the job.
     - planned: ctr_overflow_two_writes, and the Murphi
       message model
   * - 2
     - A counter block leaves the cache with its tag already computed. A
       write is then served from the eviction buffer and raises a minor
       there, and the increment is lost when the entry retires. The next
       read of the line fails on clean data, and the next write reuses the
       minor and so a nonce. A child-slot update into a sealed parent is lost
       the same way.
     - High
     - An eviction buffer entry is sealed in the cycle its tag op takes the
       content and then serves reads only. An increment or slot update that finds its target
       sealed waits for the entry to retire and walks again.
     - planned: ctr_write_during_writeback, the nonce
       scoreboard, and the Murphi pipeline model
   * - 3
     - A walk fetches L1 node N while the eviction of its dirty sibling
       fetches N on its own, updates it and rewrites the parent slot. The
       walk then fails on clean data, or, if it installs first, two copies
       of N exist and a version number is reused.
     - High
     - Walks and write-back chains share one pending-fetch table keyed by
       metadata line. A second fetch of a line joins the first, and a line
       in the eviction buffer is read from there.
     - planned: walk_vs_sibling_eviction, and the Murphi
       message model
   * - 4
     - Dirty counter blocks with uncached parents fill the eviction buffer
       and each needs a free entry for its parent, or a chain sits under a
       node that fails verification and never retires. Fills, walks and then
       all trackers wait, bypass included.
     - High
     - A dirty victim enters the buffer only when entries for its whole
       chain can be reserved, and parent fetches win arbitration. A chain
       whose parent fetch fails is discarded and its entries freed, and a
       write-back that returns an error retires.
     - planned: writeback_stress_scattered,
       tree_flip_under_writeback, and the formal progress
       property
   * - 5
     - Key ID k is zeroized while a derivation for it runs. The derivation
       installs its key afterwards, and once a new key is loaded into k,
       requests still use the stale session key.
     - High
     - Each key slot has a generation number that a zeroize advances.
       Activations and derivations carry their generation, and a stale
       result is discarded.
     - ``make test-mdu`` aborts a job at random points on a zeroize and
       checks that nothing is output. At the top level,
       xts_zeroize_under_load zeroizes key IDs under traffic and reloads
       them. xts_zeroize_during_activation and
       xts_zeroize_during_derivation zeroize a key ID during its activation
       and during its XTS pair derivation, then reload it and check the
       ciphertext under the new key. Planned: the same during a counter-mode
       derivation
   * - 6
     - A re-encryption job commits the new major, then a health alarm or a
       zeroize stops the derivation of its new key. The page hangs, or 63
       lines stay under the old major and fail later. A write zeroized
       between its minor increment and its encryption has the same problem.
     - High
     - The job derives and pins both new keys before it commits, and needs
       no derivation afterwards. A write takes its counter only when its key
       is pinned and its encryption can start, and then completes.
     - planned: alarm_during_overflow,
       zeroize_during_overflow,
       zeroize_under_write_load
   * - 7
     - Two tower-field AES rounds per pipeline stage take about 2.85 ns,
       above the 2.22 ns clock. The planned fallback of fourteen one-round
       stages adds too many cycles for the 16-cycle XTS latency limit.
     - High
     - Table S-boxes, flattened MixColumns and a key path of equal depth,
       with one stage timed first. The fourteen-stage fallback folds the
       first AddRoundKey and the tweak XORs into existing registers, which
       keeps XTS within 16 cycles.
     - ``make synth-aes-stage``: one two-round stage with its key path, both
       directions, meets 2222 ps at the ASAP7 slow corner after synthesis
       with +605 ps worst slack, so the fallback is not needed. ``make perf``
       (perf_xts_latency) measures the XTS read latency
   * - 8
     - A counter-mode write reads and rewrites its counter block and then
       reads and rewrites a tag line. On one single-port array that is about
       3.2 accesses per cycle at the line rate.
     - High
     - Separate arrays for counter blocks and nodes and for tag lines, each
       sliced into 64-bit macros with a read and a write per cycle, so a
       minor or a tag update touches one slice.
     - planned: ctr_write_bandwidth, and a check of the macro
       mapping in make synth
   * - 9
     - Each tracker's three line buffers are each written and read once per
       line, about 1.8 accesses per cycle, which single-port macros cannot
       serve.
     - High
     - 1R1W register-file macros, or single-port macros banked by tracker
       index. The small build gathers its beats in flops.
     - ``make perf``: bypass reaches 99.7% (large) and 99.9% (small) of the
       channel through the 1R1W line buffers. Planned: the XTS and
       counter-mode bandwidth tests, and the macro mapping check
   * - 10
     - With a key per page, an XTS stream of 20,000 lines touches 313 pages,
       misses the page-key cache on each, and becomes bound by derivation at
       roughly 6% to 12% of bypass.
     - High
     - One XTS key pair per key ID, derived once. A page key gave XTS no
       benefit, because XTS has no counter whose use it would bound.
     - ``make perf`` (perf_xts_bandwidth) streams 20,000 distinct XTS lines
       on both builds
   * - 11
     - On distinct lines, counter mode needs a tag line per eight data lines,
       which caps it at 88.9% of bypass, and a derivation per page, which
       caps it near 13% (large) and 50% (small).
     - Medium
     - None in the design. The target applies while counter blocks hit in
       the metadata cache, so it is measured on a resident footprint after
       a warm-up, and the distinct-line figures are reported as known
       limits.
     - planned: the bandwidth target, reporting resident and distinct-line
       figures
   * - 12
     - A tower-field DOM S-box with DOM-dep resharing needs about 70 fresh
       bits per cycle at d = 2, and one Trivium gives 64.
     - High
     - Two Trivium instances in the large build.
     - ``make test-mdu``: the masked unit takes fresh masks in every busy
       cycle and uses 108 of the 128 bits per cycle of two Trivium
       instances in the large build (54 of 64 in the small build)
   * - 13
     - A write-back chain is discarded after its parent fetch fails. A
       counter block that had already reached DRAM can then be replaced by
       an older copy that still verifies against the unchanged parent, and
       its minors roll back.
     - High
     - The engine enters a sticky tree-failed state (STATUS bit 1) in which
       every counter-mode request gets SLVERR until the tree is initialized.
     - planned: tree_chain_discard_replay
   * - 14
     - A tree initialization restarts the counters while a page key of the
       old epoch is still cached or a request still holds an old counter, so
       a (session key, nonce) pair is used twice.
     - High
     - The initialization first drains requests that hold a counter value,
       then advances the generation of every key slot, the tree key
       included, and invalidates every page key.
     - planned: tree_init_under_traffic, with the nonce
       scoreboard kept across the initialization
   * - 15
     - Two partial writes at minor 127 on one page. Each has read its line
       under its current counter, so step 1 of the overflow waits for it to
       complete, while it waits for the job before it can raise its minor.
     - High
     - Step 1 waits only for the memory access each counter value was taken
       for. A partial write keeps its merged data and takes its counter
       after the job.
     - planned: ctr_overflow_two_partial_writes
   * - 16
     - In the large build a working key stored as two shares between
       activation and derivation gives only first-order protection, below
       the d = 2 target.
     - High
     - Each working key is kept as three shares from activation through
       every refresh to every derivation. Software still loads two shares.
     - Built: the key store keeps each working key in one RAM per share,
       three in the large build. Planned: derive_three_shares, and the
       second-order TVLA run on the large build
   * - 17
     - A tree initialization invalidates every working key. XTS keys derived
       from them would change with the new epoch, so XTS data written before
       the initialization could no longer be read.
     - High
     - Activation also computes an XTS working key that does not depend on
       the tree epoch, and a tree initialization leaves it valid.
     - Built: activation computes the XTS working key without the epoch
       (key_load and the XTS tests check the resulting data against
       OpenSSL). Planned, with tree initialization: xts_across_tree_init
   * - 18
     - An evicted tag line is dropped from lookups when its write is issued.
       A fetch of the same tag line before memory has taken the write reads
       the old tags, and a second write-back can overtake the first.
     - High
     - The evicted tag line stays visible to lookups until its write is
       acknowledged, and a fetch or second write-back of it waits until
       then.
     - planned: tag_line_evict_refetch
   * - 19
     - A walk and a write-back chain meet on one node. The walk installs the
       node at version v while the chain updates a child slot in its buffer
       copy and writes the node at v + 1. The cached copy is later written
       back at v + 1 too, over other content, so a node tag nonce repeats.
     - High
     - The eviction buffer entry is the only copy of a line that a walk and
       a chain meet on (a joined fetch, a buffer hit or a pristine
       creation). The walk verifies against it and installs nothing for
       the line until it retires. Creating a pristine line takes a
       pending-fetch entry.
     - Partly built: walks run beside the chain, and a walk whose path
       meets the running chain's lines installs nothing and walks again,
       so two copies are never installed. The walk does not yet verify
       against the eviction-buffer entry, and creating a pristine line
       takes no pending-fetch entry. Test: meta_walk_chain_pristine_node,
       a known failure
   * - 20
     - A write raises a minor in an eviction buffer entry while the tag of
       that entry is computed. DRAM then holds a minor under a tag for the
       previous one, or the next write reuses the minor.
     - High
     - An entry is sealed in the cycle its tag op takes the content.
     - Built. Tests: meta_write_in_tag_window (a known failure, its
       scenario not yet reached), ctr_write_during_writeback,
       murphi_pipe_sealed_write
   * - 21
     - A chain's parent fetch returns one memory error and the chain is
       discarded. The next walk verifies the older block still in DRAM
       against the intact parent, and the next write reuses a minor.
     - High
     - A discarded chain, and a write-back that returns an error, set the
       sticky tree-failed state.
     - Built, ``make test-mde`` (chain_discard, writeback_error). Tests:
       meta_chain_fetch_error_waiters (a known failure),
       tree_chain_discard_replay
   * - 22
     - A chain holds the new tag of a top-level node when the tree key
       slot is zeroized. After the initialization the chain writes its old
       tag into the root, and part of the window fails after the reload. A
       LOAD into a tree key slot that holds a key changes every node key in
       the middle of an epoch.
     - Medium
     - A tree generation carried by walks, chains, buffer entries and tag
       ops drops stale results, new walks and chains stop during an
       initialization, and a LOAD into an occupied tree key slot is
       refused.
     - The refused LOAD is built (PSLVERR, ``make test-regs``). The tree
       generation is built for chains, eviction-buffer entries and their
       tag ops (``make test-mde``: stale_tag_answer,
       init_during_chain_tag, zeroize_during_chain_tag), walks check it
       on their tag answers, and new walks and chains stop during an
       initialization. Tests: meta_tree_init_during_chains,
       meta_tree_zeroize_during_chains and tree_key_load_refused, known
       failures
   * - 23
     - One tree-wide tag key would be used without bound on the unmasked
       pipeline, and its nonce fields are stored in clear, so a first-order
       attack on the side lane recovers it and forges node tags.
     - High
     - The change was rejected. Counter blocks and nodes keep their
       bounded-use keys.
     - None needed
   * - 24
     - Walks and chains that wait for one derivation after another starve
       the footprint tests. Up to 40 keys wait for the masked unit at once,
       and a chain needs one derivation per level behind the page keys.
     - High
     - Walk slots run in parallel and ask for all their levels' keys at
       once, chains run beside walks, chain keys go ahead in an
       oldest-first derivation queue, keys of levels 2 and up keep a
       reserved share, and the specification states the longest wait for
       a key, which the tracker checker asserts.
     - The derivation queue, the reserved share, the key prefetch and the
       progress bound are built (``make test-pkc``), and so are walk
       slots beside the chain. The eighteen write-back tests still fail,
       now limited by the one write-back chain
   * - 25
     - A read of line 5 sends its data fetch at once and waits for the walk
       of its page's block. A whole-line write of line 9 at minor 127 is
       served first and starts the page's job, which commits major m + 1
       and rewrites line 5. The read then checks the old ciphertext at
       (m + 1, 0) and gets SLVERR, with a lockdown if it is enabled.
     - High
     - A counter-mode read fetches its data line only once it holds its
       counter value.
     - ctr_overflow_under_traffic and the other overflow tests, with the
       nonce set of the scoreboard. Not run in this review.
   * - 26
     - A whole-line write sends no lookup, so its increment is the only
       source of its page's major, and it increments before its key is
       pinned. An alarm then runs out the key-wait limit, the write is
       dropped with its minor already advanced, and the next read of the
       line fails on untampered data.
     - High
     - The write pins the key of its page's last answered major and its
       increment carries that major. The engine increments only when the
       block holds that major, and otherwise answers the block's major
       without incrementing. A write to a page whose major is not known
       looks up as before.
     - ctr_key_wait_alarm and the counter-mode tests, with the nonce set.
       A directed test of whole-line writes across a major change during an
       alarm is not written yet.
   * - 27
     - A chain holds dirty block C1 at minor 5 when the tree key slot is
       zeroized. Nothing ends the chain, so after the reload a read of C1 is
       answered minor 5 from its entry instead of pristine and fails, or
       waits for an entry that never retires, and the chain slots are lost.
       The waiters of a discarded chain likewise wait forever.
     - High
     - An initialization or a discarded chain ends every walk and chain it
       affects, frees their slots, entries and held lines, and answers or
       wakes their waiters. An older entry is never read or installed, and
       the initialization completes only once every older write-back has
       seen its B.
     - Chain slot model: ``chains_init`` and ``chains_discard`` pass, and
       ``chains_init_early`` and ``chains_discard_asleep`` give their
       counterexamples. Tests: meta_four_chains_tree_init,
       meta_four_chains_tree_zeroize, meta_four_chains_fetch_error,
       meta_tree_init_during_chains, meta_tree_zeroize_during_chains,
       meta_chain_fetch_error_waiters, murphi_discard_waiters and
       murphi_init_old_writeback.
   * - 28
     - Chain A fetches L1 node N into entry E, chains B to D meet E and
       wait, and a walk waits on E, so E must be installed when it retires.
       Every way of N's set is dirty, so the install needs a victim and a
       chain slot, and the waiting chains hold the slots. Nothing moves.
     - High
     - An install at retire takes only a free or clean way. Otherwise the
       entry retires without installing and its waiters fetch the line.
       Retire and install are one step for the probes and the pending-fetch
       table.
     - Chain slot model: ``chains_collide`` passes, and
       ``chains_install_dirty`` deadlocks without the rule. Tests:
       meta_four_chains_dirty_set and murphi_install_dirty_set.
   * - 29
     - Each new page costs about 1,090 busy cycles of the masked unit, but
       the small build's 24 trackers hold lines 0 to 23 of a page until its
       key arrives and the other 40 lines enter at the channel rate, about
       245 idle cycles per page. The unit is then busy about 82% of the
       time, below the 90% figure.
     - Medium
     - The figure is 90% on the large build and 80% on the small build.
     - ``make perf``, perf_ctr_new_page, which fails when the new-page
       write stream misses the figure. It measured 81.0% busy on the large
       build and 64.8% on the small build (80.1% and 63.5% before the next
       derivation started during the install), both below the figure, with
       1.00 and 1.19 session keys per page of about 509 busy cycles each, so
       the unit is busy about 510 and 600 cycles per page rather than 1,090.
       A page asks for its key only when its first line takes a tracker
       entry, so the large build also waits 116 cycles per page, 53 of them
       for the memory B of a write.
   * - 30
     - Clean L1 node N, with dirty counter blocks below it, is evicted
       first because it is clean, so every later write-back of those blocks
       needs a fetch of N, as in row 28.
     - Medium
     - The victim choice takes counter blocks before nodes and lower levels
       before higher ones, and a clean line before a dirty one within a
       level.
     - The chain-length figures of ``make perf`` and the write-back tests.
       Not run in this review. The chain slot model starts a chain on any
       dirty line, so it does not check the order.
   * - 31
     - Four chains pin up to eight keys beside the trackers and walks, and
       keys of level 2 and up may use only the reserved share, so the small
       build's 48 entries with 8 reserved leave 40 shared entries for up to
       44 pins.
     - High
     - The shared entries number at least trackers + 2 x walk slots + 2 x
       chain slots + 4, and the small build's share or entry count changes
       to meet it.
     - A case of ``make test-pkc`` in which every tracker, walk and chain
       pins a key at once. Not run in this review.
