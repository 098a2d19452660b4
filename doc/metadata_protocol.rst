=================
Metadata protocol
=================

Counter mode keeps three kinds of metadata for every protected page: a
counter block (one major and 64 minors), the data tags in tag lines, and the
nodes of the counter tree above the counter blocks. The metadata engine moves
them between DRAM, the metadata cache, the eviction buffer and the tracker
entries. Every move is a chance to lose an increment, to trust an old copy or
to wait forever, so the protocol was model-checked in Murphi before its RTL
was written.

The models are ``dv/murphi/cie_metadata_msg.m`` (messages between the units),
``dv/murphi/cie_counter_pipe.m`` (the counter pipeline, cycle by cycle) and
``dv/murphi/cie_chain_slots.m`` (write-back chain slots beside the walks).
They are run with rumur, and the generated C is compiled with ``-O2 -mcx16``.


Message model
=============

The message model is an asynchronous model. Each rule is one unit taking one
message, and any enabled rule can fire next. A message that its receiver does
not expect (a fetch return with no waiter, an acknowledge for an entry that
does not wait for one, a tag fill with nobody to serve) is an error.

It is built at the smallest sizes at which requests collide.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Size in the model
   * - Pages, lines per page
     - 2 pages under one L1 node, 2 lines per page
   * - Tree
     - Counter blocks and one L1 node, with the root on chip
   * - Minor, major
     - 1 bit (overflow at the second write of a line), major 0 to 2
   * - Tracker entries, AXI IDs
     - 2 entries, 1 or 2 IDs
   * - Metadata cache
     - 2 lines for counter blocks and the node
   * - Eviction buffer
     - 2 entries, so one counter-block chain (block and node) fits
   * - Tag array
     - 1 tag line with a valid and dirty bit per tag, and 1 tag eviction
       entry
   * - Memory write queue
     - 3 writes, performed in any order
   * - DRAM history
     - The previous image of every metadata line, data line and tag

The units and messages in the model are:

- LLC reads, full writes and partial writes, with the same-line hazard and
  the release of responses in per-ID order.
- Walks that stop at the first cached or pristine level, fetch the missing
  levels and verify them top-down against the root.
- The pending-fetch table, shared by walks and write-back chains.
- Dirty evictions into the eviction buffer, with the chain reserved at entry,
  the parent updated in the cache or fetched into the buffer, the write-back,
  its acknowledge and the retirement of the entry.
- The tag array, its eviction entry and tag line fetches and fills.
- The overflow job with its drain, key and commit steps and its line
  re-encryption.
- Zeroize and reload of the data key ID, and tree initialization.
- A DRAM that performs reads and writes in any order, returns an error on a
  fetch or a write-back (once per run), and an adversary that replays the
  previous image of any metadata, data or tag line (once per run).

Counters are kept as one value per counter block, and a data line or tag
holds the counter it was produced under (epoch, major, minor). A tag verifies
exactly when its counter, the line's counter and the epoch match. A parent
slot holds the content of the child it authenticates, so an old child image
verifies only if the parent holds the same old content.


Pipeline model
==============

The pipeline model is synchronous. Environment rules set input latches
between clock edges (a request, a fill, a write-back acknowledge, a data
completion, a finished derivation, a key-wait timeout, side traffic on the
AES slot, a victim choice), and one clock rule moves every table from its
state before the edge. It has one page of two lines, two tracker entries, a
2-bit minor held in one 64-bit slice, one page-key cache entry with a pin
count, one derivation unit, the key slot with its generation, a health
alarm, zeroize, reload and tree initialization.

A write passes through these stages:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Stage
     - Action at the clock edge
   * - Lookup
     - Reads the counter array, the eviction buffer and the pending-fetch
       table. A miss joins or starts the fetch of the block.
   * - Fill wait, sealed wait
     - Waits for the fill, or for a sealed entry to retire, then looks up
       again.
   * - Key
     - Pins the page key if it is valid with the current generation,
       otherwise asks for a derivation.
   * - Minor read
     - Reads the counter slice and reserves the AES slot of the next cycle.
   * - Minor write
     - Writes the slice with the minor incremented and issues the keystream
       op in the same edge.
   * - Data
     - Writes the ciphertext and tag when memory completes, then unpins.

A read stops at the key stage with the zero-counter fast path or issues its
keystream op when the AES slot is free, and verifies when its data arrives.


Chain slot model
================

The chain slot model checks the write-back chains that run in slots of their
own beside the walks, with one pending-fetch table for both. It is an
asynchronous model like the message model, but it leaves out the data path,
the tag lines and the overflow job, so that the tree and the eviction buffer
can be larger. A request is a read or a write of one counter block, and a
write increments the block. A read must see the last value written, and
every line on chip must hold at least that value. A parent slot holds the
value of a child block or the version of a child node, and a fetched node
verifies only if it matches the content that was sealed under that version.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Size in the model
   * - Tree
     - 3 counter blocks under one L1 node, with the root on chip, or in the
       ``chains_path`` configurations 2 counter blocks under one L1 node
       under one L2 node
   * - Metadata cache
     - 1 set of 2 ways
   * - Eviction buffer
     - 3 entries, so one chain of two lines and a second victim fit, or 4
       entries on the two-level tree for a chain of three lines
   * - Chain slots, walks
     - 2 chain slots, one walk per counter block
   * - Tracker entries
     - 2, at most one write per block in flight
   * - Start state
     - Every block written back once and every node at version 1, and
       blocks 0 and 1 written again and dirty in both ways, so that two
       sibling victims sit under an uncached path from the first step
   * - DRAM
     - Fetches and write-backs in any order, one fetch or write-back error
       and one tree initialization in the configurations that have them

A walk probes upward from its counter block's node. It stops at the first
level that is cached, which it holds, or that a chain holds in an entry,
which it waits on. Every missing level below that point and the counter
block are fetched at once through the pending-fetch table. They are created
instead when the lowest known level above them holds a zero slot for their
run, or when no level is known, the root is pristine and the top node is
not on chip. The levels are verified top-down as their parents
become known and installed top-down, and the walk moves its hold down to
each level it installs. A level whose parent slot turns out to be zero is
created as zeros, whatever its fetch returned.

A walk's install into a cache whose every way is held is refused. The walk
keeps its own holds and offers the install again after the next release of
a chain's held ancestor, which stands for the cache's release port. The
model has no health alarm, so it refuses such an install at any time, where
the RTL refuses it only while derivation is stopped.

A chain takes a dirty line as its victim and probes upward to its first
cached ancestor or the root. In one step it reserves an entry for the
victim and one for every missing level, starts the fetches of all those
levels at once, holds the cached ancestor and takes the victim out of the
cache. A fetched level is verified when it has arrived and its parent entry
holds verified content, so the levels are verified top-down whatever order
they arrive in. The tag ops seal each entry bottom-up, a node only after its
child's slot update, each slot update goes into the next entry of the chain,
the held ancestor or the root, and each entry retires once its write has
been answered and its parent slot updated.

A counter lookup or the increment of a write whose block is in the buffer
is answered from the entry. An increment goes into an open entry only, and
a write that finds the entry sealed waits for it to retire and looks up
again. A tree initialization or a discarded chain ends every walk and chain
at once, wakes the requests that wait on them, frees their entries and
releases the lines they hold. Fetches still in flight then have no waiter,
and their beats are dropped when they arrive.

The two-level configurations (``chains_path``) use the smallest tree on
which two chains and a walk meet on a path of two uncached levels: two
sibling counter blocks under one L1 node, under the top node whose tags the
root holds.

Rules
-----

These are the rules that the chain slot model had to fix. The last column
names the constant that switches a rule off in the model.

.. list-table::
   :header-rows: 1
   :widths: 45 35 20

   * - Rule
     - Reason
     - Faulty variant
   * - A chain whose parent is in another chain's entry, or in a fetch that
       another chain has joined, waits until that entry retires and then
       probes again. It may join a fetch that only walks wait for, and the
       line then goes into its entry.
     - Two chains under one uncached node would each bring in a copy and
       write two versions of it.
     - ``RULE_CHAIN_WAITS``
   * - A walk that meets a chain's entry on its path verifies against that
       entry and waits for it to retire. When the entry retires, the line is
       installed for the walk if a free or clean way is left, and otherwise
       the walk fetches the line again.
     - A walk that fetched the node itself would install a second copy
       beside the chain's entry.
     - ``RULE_ENTRY_ONLY_COPY``
   * - An entry is sealed in the step in which its tag op reads its content,
       and a write that finds a sealed block waits for the entry to retire.
     - A write that lands between the tag op and its result is written to
       DRAM under a tag for the previous value, and the block then fails.
     - ``RULE_SEAL_AT_TAG``
   * - An install at retire takes a free or clean way only, otherwise the
       entry retires without installing and its waiters fetch the line.
     - Found by the model. With every way dirty, the install needs a chain
       slot for a victim, and the slots are held by the retiring chain and
       by chains that wait on the retiring entry.
     - ``RULE_INSTALL_CLEAN_ONLY``
   * - A chain reserves an entry for its victim and for every uncached level
       up to its first cached ancestor before it takes the victim.
     - Two victims that each hold the last free entry wait for each other's
       parent entry.
     - ``RULE_RESERVE_PATH``
   * - A discarded chain ends every walk and chain, and wakes every request
       that waits on one of them, which is then answered SLVERR because the
       tree has failed.
     - Found by the model. A walk that joined the failed parent fetch would
       otherwise wait forever.
     - ``RULE_DISCARD_WAKES``
   * - A level that was fetched before its parent was verified is created as
       zeros when the parent's slot for it is zero, and its fetched image is
       dropped.
     - A walk or chain fetches every missing level at once, so a level under
       a zero slot has been read from DRAM, which holds no valid image of
       it, and the level would fail on a clean tree.
     - ``RULE_ZERO_SLOT_CREATES``
   * - A discard gives up the chains' claims on their fetches still in
       flight. Such a fetch has no waiter, and its beats are dropped.
     - Found by the model. A chain discarded on its top level while a lower
       level is still being fetched leaves that fetch claimed, and every
       later chain through the level waits on it forever.
     - ``RULE_DISCARD_FETCHES``
   * - A chain whose path meets a fetch without a waiter waits until its
       beats have been dropped, and then probes again.
     - Found by the model. A chain that joins such a fetch loses it when the
       beats are dropped, and its entry waits for a line that never
       arrives.
     - ``RULE_STALE_FETCH_WAIT``
   * - A walk creates a level without a fetch only if the lowest level it
       knows above holds a zero slot for it, or if it knows no level, the
       root is pristine and the top node is not on chip.
     - Found by the model. A top node that is dirty on chip, or sealed in an
       entry before its root update, is ahead of a pristine root, and a
       block created on the root's word fails against its written slot.
     - none (model fix)
   * - A tree initialization ends every walk and chain, drops their entries
       and completes only once every write-back already sent has been
       answered.
     - Found by the model. An old write that lands after the new tree has
       written the same line replaces it, and the next walk fails a clean
       line.
     - ``RULE_INIT_DRAIN``
   * - A chain ends when the entries it took have retired, and it tells its
       own entries from others by the chain that owns each one.
     - Found by the model. Entries are reused as soon as they retire, so a
       chain that checks entry indices alone can wait for an entry that
       another chain has taken.
     - none (model fix)
   * - Walks install their levels top-down, and a walk holds its lowest
       cached level until the level below it is installed.
     - A node dropped under a walk would leave the walk verifying against a
       line that is no longer on chip.
     - none
   * - A walk install into a set whose every way is held is refused, and
       the walk tries again after the next release of a chain's held line.
     - The refused walk keeps the hold on its own level. Without the wake
       it waits forever once the chain that held the other way has ended.
     - ``RULE_RELEASE_WAKES``


Invariants
==========

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Invariant
     - Model
     - How it is checked
   * - No stale or tampered data is released as OKAY
     - Message
     - A verified read, a zero-counter read and a re-encryption read must
       match the last write of the line in the current epoch.
   * - Clean reads are never flagged
     - All
     - A failed verification is an error unless the adversary, a memory error
       or a key change has touched the run.
   * - No (key, nonce) pair is used twice
     - Both
     - Each use of a data nonce, a counter-block tag nonce (major and sum of
       minors) and a node version must be greater than the last one in the
       epoch. The pipeline model also rejects a keystream op under a
       zeroized or replaced key.
   * - Counters never decrease
     - All
     - Every on-chip copy of a counter (and in the pipeline model the copy in
       DRAM) is at least the last minor used for its line.
   * - No version is tagged twice
     - Chain
     - Each seal of a counter block uses a larger value than the last seal
       of that block, and each seal of the node a larger version.
   * - At most one copy of a metadata line on chip
     - Message, chain
     - A counter block or node is held in at most one of the cache and the
       eviction buffer. In the chain model a fetch counts once it is in an
       entry or installed.
   * - Reservations are backed
     - Message
     - The count of reserved eviction buffer entries never exceeds the free
       entries.
   * - Pins are exact
     - Pipeline
     - The pin count of the page key equals the entries that hold it.
   * - Per-ID order holds
     - Message
     - A response is released only when no older request of its ID is in
       flight. The configuration with two IDs checks that this never blocks
       progress.
   * - Nothing deadlocks
     - All
     - A state with a request in flight and no enabled rule is an error.
       Where the run is small enough, every state must also be able to reach
       a state with no request in flight.


Decisions
=========

The architecture leaves some choices open. The models fix them as follows.
The last column names the constant that switches the rule off. With it off
the model produces a counterexample, which is kept as a directed test case.

.. list-table::
   :header-rows: 1
   :widths: 45 35 20

   * - Decision
     - Reason
     - Faulty variant
   * - The overflow job waits only for the memory access each counter value
       was taken for. A merged partial write keeps its data and takes its
       write counter after the job.
     - A job that waits for responses deadlocks on per-ID order and on two
       partial writes at minor max.
     - ``RULE_DRAIN``
   * - A write never changes a sealed eviction buffer entry. It waits for the
       entry to retire and walks again. Reads may use the sealed entry.
     - The change would leave with the retiring entry.
     - ``RULE_SEALED_WAIT``
   * - A chain's parent fetch joins the pending-fetch table. When a walk and
       a chain share a node fetch, the node goes into the chain's reserved
       entry, and the walk reads it there.
     - Two fetches of one node give two copies and a lost slot update.
     - ``RULE_SHARED_FETCH``
   * - A dirty counter block enters the eviction buffer only with a second
       entry reserved for its parent.
     - Chains without a reservation fill the buffer and wait for each other.
     - ``RULE_CHAIN_RESERVE``
   * - A discarded chain sets a sticky tree-failed state. Every counter-mode
       request then gets SLVERR until the tree is initialized.
     - Without it a transient parent fetch error rolls a counter block back,
       and its line reads as stale zeros with OKAY.
     - ``RULE_TREE_FAILED``
   * - A chain whose tag op is answered ``no_key`` sends it again, and only
       a failed parent fetch, a failed verification or a failed write-back
       fails the tree. This rule is in the RTL only.
     - A chain discarded for a key that a health alarm holds back fails the
       whole tree for a transient condition.
     - none
   * - An eviction buffer entry retires only after its write is
       acknowledged and its parent updated.
     - A fetch in between reads the old image from a reordering DRAM.
     - ``RULE_META_HOLD``
   * - An evicted tag line serves lookups until its write is acknowledged. A
       fetch or a second write-back of it waits.
     - As above, for tags.
     - ``RULE_TAG_HOLD``
   * - A tag line write-back is not issued while a fetch of that tag line is
       outstanding, and a fill gives each waiting request the on-chip tag
       where there is one.
     - Found by the model. A request that joins a fetch performed before the
       write-back gets the old tag.
     - ``RULE_TAG_FETCH_ORDER``
   * - A minor write checks its target again. If the block has left the
       cache, the write does not happen and the request waits for the entry
       to retire.
     - The increment would land in a line that is no longer there.
     - ``RULE_SEALED_CHECK``
   * - The metadata cache does not evict a block in the cycle of a minor
       write to it.
     - Found by the model. The evicted copy and its tag would miss the new
       minor.
     - ``RULE_EVICT_STALL``
   * - A minor write forwards its slice to a minor read of the same slice in
       the same cycle.
     - Found by the model. Increments in consecutive cycles would overwrite
       each other.
     - ``RULE_SLICE_FORWARD``
   * - A lookup in the cycle of a fill of its block takes the fill as a hit.
     - Found by the model. The lookup would join a fetch that is being freed
       and wait forever.
     - ``RULE_FILL_BYPASS``
   * - A write increments its minor only with its page key pinned and the AES
       slot of the next cycle reserved.
     - A write dropped after the increment leaves a line that fails later.
     - ``RULE_KEY_BEFORE_INCREMENT``
   * - A derivation carries the generation it started with, and its result is
       installed with that generation or discarded.
     - A result installed with the current generation serves the zeroized
       key.
     - ``RULE_GENERATION``
   * - A tree initialization drains the requests that hold a counter value,
       then increments every generation and invalidates the page keys.
     - A derivation that spans the initialization installs a key of the old
       epoch.
     - ``RULE_INIT_GENERATION``
   * - The job ends only after its triggering write has been encrypted under
       the new major.
     - A second overflow could otherwise start while the trigger still waits.
     - none (model fix)
   * - A walk installs the counter block and keeps the verified node only if
       a cache line is free, otherwise it drops the node clean. The RTL
       instead evicts a dirty victim of a node fill through the eviction
       buffer, as for a block fill, and does not pin the node.
     - Pinning the node for the walk deadlocks a two-line cache while the
       job pins a block.
     - none

Only one overflow job runs at a time, and a job is abandoned only before its
commit. A write dropped by a zeroize or the key-wait limit has not advanced
its minor, so the line keeps its previous data.


Walks in the RTL
================

The RTL runs up to ``WALK_SLOTS`` walks at once (8 on the large build, 4 on
the small one), in ``rtl/mde/cie_mde_walks.sv``. A lookup that misses its
counter block joins the walk of its page if one is running, and otherwise
starts a walk in a free slot. It never waits behind the walk of another
page. A miss that finds every slot busy waits for the next walk to end and
looks up again. No walk starts while a tree initialization runs, and a walk
in flight when it starts stops without a fault.

The walks share the ports of the engine. The cache lookup and the eviction
buffer probe, the cache read, the fill and the eviction buffer reservation,
the fetch, tag, key and fault ports are each given to one walk per cycle in
round-robin order. The write-back chains come first on the lookup, read,
fetch, tag and key ports. A tag op carries the walk's slot, the level and the
tree generation that the walk took when it started, and a walk takes only the
answers with its own slot and generation. The generation is held at zero
until the tree state provides one.

A walk fetches through a table of pending fetches with ``4 x WALK_SLOTS``
entries, whose index is the memory ID of the fetch (ID class
``MEM_CLASS_META``, index below 32). A walk that asks for a line already in
the table before its first beat has arrived joins that entry and sends no
memory request, and every walk waiting on the entry takes its beats. A walk
still sends at most one fetch and one tag op for each level. A fetch offered
to memory stays offered, unchanged, until memory takes it, and a chain's
parent fetch waits behind it. If its walk has stopped meanwhile, the fetch
is issued without a waiter and its beats are dropped. No write-back address
is taken in behind a read request that memory has not yet taken, and a
metadata fetch does not replace a tag line fetch already offered, because
the memory port needs every request to stay unchanged until it is ready.

Walks run beside the write-back chains. Because two walks, or a walk and a
chain, must never install two copies of one line, a walk becomes stale when
either of these touches a line of its path at or below the highest level it
has probed:

- another walk installs a line in the cache, or
- a running chain takes its victim or probes a level. A chain's footprint
  is its page and the levels from its victim up to its highest probe, and
  it lasts until the chain ends.

A stale walk sends no more fetches or lookups and installs nothing more.
Once its fetches and tag ops have been answered it keeps its slot and its
waiting lookups, waits until the chains that covered the levels it had
reached have ended, and probes again from the counter block. Chains that
start during that wait are not waited for. It ends only when it has
installed the block, found it cached, failed, or been stopped by a tree
initialization, so a chain never makes the lookups behind a walk replay and
start a new one. The model's rule for a shared node fetch (the walk reads
the node from the chain's entry) is met in this stricter form, and the table
does not serve chain fetches. A walk whose
fill evicts a dirty victim goes on installing its lower levels unless the
victim's chain makes it stale.

The walks keep their fetched lines in a line store
(``rtl/mde/cie_mde_walk_lines.sv``), a ``cie_ram_1r1w`` with one row for
each walk slot and level, split into one bank per beat so that a whole line
is read in one cycle. The rows of a level are shared by the walks. A walk
takes a free row of its level when its fetch is issued, and a walk that
joins a fetch takes the row of that fetch, so each beat is written once
however many walks wait on it. A row is free again once every walk holding
it has ended or gone back to probe its counter block. A level has as many
rows as there are walk slots and a walk holds at most one row per level, so
a fetch always finds a free row. The store has one read port. The walk
picked for the fill port reads its line first, and a tag request reads its
line in any other cycle. A node's tag request leaves in the cycle after the
read, and the slot of the child below it is passed back to its walk in that
cycle for the walk's next level. A block's tag request waits two more cycles
for the sum of its minors. Each walk keeps in flops only the first 64 bits
of each fetched line, which its key request needs, and the child slot of
each node.

A walk that has chosen its levels and then sees another walk install one of
them skips that fill, because both copies come from the same DRAM line and
were verified against the same slot. A walk still probing ends instead.
Fills are taken one at a time, and the next one only after the other walks
have seen the last one installed.

A fill reserves a chain slot and one eviction buffer entry for the chain of
a dirty victim, as described under "Chain slots". Without room, a walk may
still fill with ``keep_dirty`` set, and the cache refuses the fill if the
set has no free or clean way. After a refusal the walk waits for room. A
fill whose set has every way held waits in the cache until a way is
released, except while derivation is stopped by a health alarm or a wait
for a seed. A chain keeps its hold while it asks again for a key that
cannot be derived, so the cache then refuses such a fill rather than stop
every fill behind it. The walk gives back its reservation, offers no fill
until a line of that set is released, and counts the stopped cycles of that
wait toward the key-wait limit, while the other walks fill. No fill is
taken in the cycle of a chain probe, which could miss the line and bring a
second copy into the buffer. A chain's write-back of a line waits
while a walk's fetch of that line is outstanding.

A counter block found in the eviction buffer still makes the walk wait until
the entry retires and probe again, and a walk asks for a level's key when
the line's first beat arrives, because the key's epoch is the line's major
or version.


Chain slots
===========

A dirty line that leaves the metadata cache is written back by a chain. The
engine runs up to ``CHAIN_SLOTS`` chains at once (4 on both builds), in
``rtl/mde/cie_mde_chain.sv``, beside the walk slots. The slots and the
ports they share are in ``rtl/mde/cie_mde_evb.sv``, and the eviction buffer
entries (allocation, sealing, write-back, retire and install) are in
``rtl/mde/cie_mde_evb_entries.sv``. The counter lookup pipeline, its wait
table and the increments are in ``rtl/mde/cie_mde_lookup.sv``.

A chain goes through these steps:

1. A walk fill that has room reserves an idle slot. Room means an idle
   slot, no other slot reserved, no chain waiting for entries, and at least
   one buffer entry that no chain has claimed. The reserved slot counts one
   entry as claimed until its victim arrives. The victim is taken into a
   free entry in the cycle the cache offers it, and the victim's tag key is
   asked for at once.
2. The chain probes upward from the victim's parent to the first cached
   ancestor or the root. Its probe of the cached ancestor sets the cache's
   hold flag, so that no fill can evict that line before the chain updates
   its slot.
3. The chain claims one entry for every level between the victim and that
   ancestor, all at once, and waits until enough unclaimed entries are free.
4. The missing levels are brought in from the top down. Each is fetched and
   verified against its parent's slot, or created as zeros under a zero
   slot. The tag key of a fetched level is asked for as its first beat
   lands, with the version that beat holds.
5. Tags are computed from the victim upward. Each tag goes into the slot of
   the next level in the chain, then into the held ancestor with a cache
   update, or into the root for a top-level node. The hold is then released.

Only one chain probes at a time, and it keeps the probe turn until it
leaves its probe loop. A level that a chain has probed and missed is part of
its claim from then on. A chain whose probe meets a buffer entry waits for
that entry to retire, and a chain whose probe meets a level that another
chain has claimed waits for that chain to end. Both then probe the same
level again. A chain only ever waits on lines above its own victim, so waits
cannot form a cycle.

The cache has one hold flag per line, so two chains can hold the same
ancestor. A chain that ends does not release the line while another chain
holds it or is probing it, and the last one releases it. The releases use
the release port of the re-encryption job, which comes first.

A waiting chain holds only its victim's entry, so the buffer must hold one
full chain beside the victims of the other slots. The design checks at
elaboration that ``EVB_ENTRIES`` is at least ``CHAIN_SLOTS - 1 +
TOP_LEVEL + 1`` (11 on the large build, 9 on the small one).

Every chain port is given to one chain a cycle. Claims go round in turn,
and the fetch and tag ports are shared round-robin. A parent fetch offered
to memory stays with its chain until memory takes it. A fetch's memory ID
is its entry index, so the beats go to the chain whose current level uses
that entry. Tag ops carry the chain's slot and generation, and a chain takes
only the answers with both.

A walk and a chain meet only where the walk would install a line that the
chain holds or brings in. The walk keeps a span, the highest level that
missed both the cache and the buffer, and each chain shows the levels from
its victim to the highest level it has probed, or once its probe has ended,
to the highest level it brings in. The walk is stale only when the two runs
share a line, and it then waits in its slot for that chain to end before it
probes again. Walks under a sibling of a chain's victim are not affected.

A walk whose probe finds a line in the buffer reads it there and installs
nothing for it. A counter block in the buffer makes the walk wait until the
entry retires. A node entry that its chain has not yet fetched and verified
makes the walk wait until the entry holds verified content, after which the
walk takes its slot from the entry as from a cached node. A read lookup
whose counter block is in the buffer is answered from the entry without a
walk, and the answer sets no line handle for later increments.

A write lookup is answered from the entry in the same way while the entry is
still open, and every increment of that block then goes into the entry,
whether or not a lookup came first. The entry is compared by key for each
increment, with the same major check and overflow answer as the cache. An
entry stops taking increments in the cycle its chain loads it for the seal,
because the seal writes the loaded copy back into the entry and would drop a
later increment. From then on the block counts as sealed. An increment of a
sealed block is answered ``CTR_INCR_RETRY`` from the entry, and the write's
next lookup walks and waits for the entry to retire, as for any write that
finds a sealed block. An entry that is being installed at retire takes no
increment, because the cache may already hold the line. An increment taken
by an open entry is lost only when its chain is discarded or stopped by a
tree initialization, and the tree has then failed or been replaced.

An entry that a walk has found is installed in the cache when it retires.
The buffer offers it as a clean-only fill once it is written and linked,
only in a cycle in which no walk fill is offered. The cache takes a free or
clean way, or refuses in the next cycle, and the entry is freed after that
cycle in both cases. Walk fills are held back for the two cycles in which the
cache handles the install. A refused entry retires without installing, and
the walks waiting on it fetch the line. No entry is installed during a tree
initialization or while the tree has failed, and an entry of an older tree
never is.

A tree initialization stops every chain at its next safe point and frees
its open entries, and its sealed entries retire once written. A discarded
chain does the same for its own entries only, releases its held ancestor,
and fails the tree.

You can follow the chains with ``+mde_trace``, on the unit testbench
(``make test-mde``) or on a top-level test binary, which prints every
chain's start and end by slot and, every 10,000 cycles, the chain slot
cycles spent so far in each chain state. The checker prints the mean and
longest walk and chain times at the end of each run that reaches its end.

.. list-table:: Unit testbench cases of the chain slots
   :header-rows: 1

   * - Case
     - What it checks
   * - ``two_chains_shared_parent``
     - Two dirty blocks under one uncached L1 node leave the cache together.
       At least two chains run at once, a chain fetches the node and writes
       it back, and both blocks read back through the tree.
   * - ``four_chains``
     - Dirty blocks in four sets leave the cache at once. Every chain slot
       is busy at some point, and every page reads back through the tree.
   * - ``init_under_chains``
     - A tree initialization starts while every chain slot is busy and
       their tag answers are held. It ends without a fault, and the pages
       read back under the new tree.
   * - ``walk_waits_for_chain``
     - A read under an L1 node that a held chain has fetched starts exactly
       one walk, which waits on the chain's node entry, takes its slot from
       it and answers ``CTR_OK``. The node is fetched once.
   * - ``evb_held_block``
     - Reads of a block held in the buffer are answered from the entry, and
       the writes beside them end ``CTR_OK``.
   * - ``evb_open_write``
     - A chain is held at its uncached L1 node, so its victim block stays
       open. A write lookup and an increment without a lookup are answered
       from the entry, the entry takes exactly two increments and no walk
       starts for the block. Once the block is sealed, an increment is
       answered ``CTR_INCR_RETRY`` once and the write starts one walk. All
       four lines read back through the tree.
   * - ``install_at_retire``
     - A write to a sealed block in a set with a clean way is served by the
       install at retire, so the block is not fetched again.
   * - ``retire_without_install``
     - With every way of the set dirty the install is refused, and the
       waiting walk fetches the block.
   * - ``stale_install``
     - A tree initialization while a walk waits on a held block installs
       nothing, and the block reads back under the new tree.
   * - ``walk_init_before_install``
     - A walk has fetched its whole path and sent every tag op. Its answers
       are released, and a tree initialization starts 0 to 47 cycles later,
       one round per offset, so that some starts fall in a cycle in which
       the walk is filling. The case fails if none does. The walk installs
       nothing of the older tree, and the page then reads as pristine
       without a fetch. Every walk fill in every case is also checked to
       carry the current tree generation.
   * - ``walk_init_held_install``
     - The same walk with its answers held for 200 cycles into the
       initialization. It drains without verifying and installs nothing.
   * - ``walk_restart_init``
     - A sibling walk meets the chain of a dirty block under a pristine L1
       node, with the chain's tag answers held, so that it waits to probe
       again. A tree initialization then starts, and the case fails unless
       a walk is still waiting at that point. The walk ends without a
       fault, the tree reopens and the sibling page reads back.
   * - ``walk_blocked_set_alarm``
     - Four chains whose tag ops are answered ``no_key`` in a health alarm
       hold the four L1 nodes of one set. A read and a write of a block in
       that set share one walk, whose fill is refused once. Both are
       answered ``CTR_KEY_WAIT`` more than KEY_WAIT_LIMIT (300) cycles after
       the refusal and at most 256 cycles after the walk's count passes it,
       with no engine fault. A read and a write in other sets, started after
       the refusal, are answered ``CTR_OK`` first. After the alarm no way of
       the set stays held, the blocked block walks once and is installed,
       and every page reads back.

Design review coverage
======================

Findings 1 to 6 of the design review, and the four decisions taken after it,
are covered as follows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Finding or rule
     - Covered by
   * - 1, second overflow on one page
     - Configuration ``msg_overflow`` with ``RULE_DRAIN=0`` deadlocks and
       with the drain rule passes the progress check.
   * - 2, update merged into a sealed entry
     - ``RULE_SEALED_WAIT=false`` breaks "counters never decrease" in the
       message model, and ``RULE_SEALED_CHECK=false`` and
       ``RULE_EVICT_STALL=false`` break it in the pipeline model.
   * - 3, walk and chain fetch one node
     - ``RULE_SHARED_FETCH=false`` breaks "at most one copy of a metadata
       line on chip".
   * - 4, eviction buffer full of waiting chains
     - ``RULE_CHAIN_RESERVE=false`` reaches a stuck state. Chain discard on
       a failed parent is exercised by the fetch error of ``msg_tree``.
   * - 5, zeroize during a derivation
     - ``RULE_GENERATION=false`` issues a keystream op under the zeroized
       key.
   * - 6, committed job stalls or a write advances too early
     - The job commits only after its keys, and ``RULE_KEY_BEFORE_INCREMENT``
       set to false flags a clean read after a key-wait timeout.
   * - Sticky tree-failed state
     - ``RULE_TREE_FAILED=false`` releases stale zeros as OKAY after a
       transient parent fetch error.
   * - Tree initialization drains, then bumps generations
     - ``msg_keys`` runs an initialization under traffic, and
       ``RULE_INIT_GENERATION=false`` uses a key of the old epoch.
   * - Overflow waits for memory accesses only
     - ``RULE_DRAIN=1`` deadlocks with two partial writes at minor max.
   * - Evicted tag line visible until acknowledged
     - ``RULE_TAG_HOLD=false`` flags a clean read in ``msg_tags``.
   * - 21, an initialization or a discard leaves older chains and entries
     - ``chains_init`` and ``chains_path_init`` end every walk and chain at
       the initialization, and ``chains_discard`` and
       ``chains_path_discard`` at the discard.
       ``RULE_DISCARD_FETCHES=false`` and ``RULE_STALE_FETCH_WAIT=false``
       deadlock in ``chains_path_discard``.


Running the models
==================

You run every configuration with::

   make -f dv/murphi/murphi.mk model

It prints a line for each configuration and fails if any of them finds an
error or runs out of its time limit. The variants with a rule switched off
run with ``make -f dv/murphi/murphi.mk model-variants``, which fails if a
variant does not produce its counterexample. Generated files and logs go to
``build/murphi/``, and the error trace of a run is in its ``.log`` file.
The environment variables ``MODEL_THREADS`` (default 4) and
``MODEL_TIMEOUT`` (default 300 seconds) set the threads and the limit.

Each configuration is a set of constants applied to the model file. The
states and times below are those printed by ``make model`` with 4 threads
and ``MODEL_TIMEOUT=1500`` on a shared 8-core host, beside other model runs
and jobs (load average about 6 to 17). The times are for the exploration
alone, and the whole target took 18 minutes 52 seconds with its thirteen
compiles. ``chains_collide`` ran longer than the default limit of 300
seconds, so on a busy host the target passes only with a raised
``MODEL_TIMEOUT``. The one-level chain configurations found the same state
counts as before the held-set refusal, which they cannot reach, and the
two-level ones found 192 to 3,160 states more.

The chain slot configurations do not check progress in the target. The
eight of them were also run by ``dv/murphi/check_model.sh`` with
``CHECK_PROGRESS=true`` and 2 threads, and each passed with the same state
count, ``chains_collide`` in 427 seconds and the others within 134 seconds
except ``chains_path_discard`` (418 seconds).

.. list-table::
   :header-rows: 1
   :widths: 18 52 15 15

   * - Configuration
     - Contents
     - States
     - Time
   * - ``msg_tree``
     - Both pages, three reads or full writes, one ID, evictions and
       chains, one replay and one memory error, ideal tag store
     - 8,484,595
     - 112 s
   * - ``msg_overflow``
     - One page preset at minor max, reads, writes and partial writes, two
       IDs, no evictions, progress check
     - 47,401
     - 1 s
   * - ``msg_tags``
     - One page, reads and writes, tag array and tag eviction, one replay,
       four requests, progress check
     - 706,752
     - 21 s
   * - ``msg_keys``
     - One page, one zeroize and reload, one tree initialization, progress
       check
     - 1,634,485
     - 168 s
   * - ``pipe``
     - The counter pipeline with one zeroize, one health alarm and one tree
       initialization, four requests, progress check
     - 6,439,364
     - 87 s
   * - ``chains_collide``
     - Chain slot model from the preset tree, three reads or writes
     - 7,496,771
     - 330 s
   * - ``chains_pristine``
     - Chain slot model from a pristine tree, four reads or writes
     - 2,218,250
     - 48 s
   * - ``chains_discard``
     - Preset tree, two reads or writes, one fetch or write-back error
     - 2,420,046
     - 47 s
   * - ``chains_init``
     - Preset tree, two reads or writes, one tree initialization
     - 953,895
     - 14 s
   * - ``chains_path``
     - Two-level tree from the preset tree, two reads or writes
     - 1,344,061
     - 17 s
   * - ``chains_path_pristine``
     - Two-level tree from a pristine tree, three reads or writes
     - 252,351
     - 3 s
   * - ``chains_path_discard``
     - Two-level preset tree, two reads or writes, one fetch or write-back
       error
     - 4,011,727
     - 47 s
   * - ``chains_path_init``
     - Two-level preset tree, two reads or writes, one tree initialization
     - 1,553,915
     - 25 s


Counterexamples
===============

Every counterexample but one is kept as a directed test case in
``dv/tests/cases/``, to be run against the RTL once counter mode exists. The
steps in each file come from the error trace in
``build/murphi/<variant>.log``, written as stimulus at the ports and the
DRAM model. The sixteen variants of the message and pipeline models
reproduced their counterexample in a run of
``make -j4 -f dv/murphi/murphi.mk model-variants MODEL_THREADS=1``, which
took 7 minutes 43 seconds. The largest variant explored 10,664,137 states.
After the held-set refusal was added, all the variants were run again with
``-j2`` and ``MODEL_THREADS=1``, which took 10 minutes 37 seconds, and each
reproduced its counterexample. The chain slot variants took at most 43
seconds each, and the largest explored 897,062 states. The variant
``chains_path_held_set`` has no test case, because its held set contains a
walk's hold, which the RTL's walks do not take. The other eleven chain slot
cases in the table run as top-level tests of the same names. The ports
cannot order a chain's steps, so each one runs the scenario that contains
its case. The one-level cases run four chains under one node whose first
fetch is held in the DRAM model (``meta_four_chains_*`` in
``dv/tb/cie_tests_concurrency.svh``), or, for the tag window, the test
``meta_write_in_tag_window``. The two-level cases are in
``dv/tb/cie_tests_path.svh``. ``murphi_path_zero_slot`` walks never written
pages under a written node and under a never written node, with both node
levels pushed out of the cache. ``murphi_path_discard_fetch`` and
``murphi_path_stale_join`` run the same scenario, in which the chains of
four dirty blocks fetch N and M at once, the read of N is held and the read
of M fails once, more blocks under N are pushed out before N is released,
and the tree is initialized afterwards. Each test fails if its case is not
reached. On the small build (``make test-one BUILD=small TEST=<name>
TB_COVERAGE=0``), ``murphi_path_zero_slot`` passed in 503,879 cycles and
reached its case in both rounds. The two discard tests failed only on that
check, because the design fetches a chain's levels one at a time, so N was
never in flight when M failed. They are listed as known failures. None of
the three was run on the large build.

.. list-table::
   :header-rows: 1
   :widths: 38 30 32

   * - Test case
     - Variant
     - Failure in the model
   * - ``murphi_overflow_second_write.txt``
     - ``msg_drain_all`` (``msg_overflow`` with ``RULE_DRAIN=0``)
     - Deadlock
   * - ``murphi_overflow_partial_pair.txt``
     - ``msg_drain_response`` (``msg_overflow`` with ``RULE_DRAIN=1``)
     - Deadlock
   * - ``murphi_sealed_increment.txt``
     - ``msg_sealed_merge`` (``msg_tree`` with ``RULE_SEALED_WAIT=false``)
     - Counters never decrease
   * - ``murphi_shared_node_fetch.txt``
     - ``msg_private_fetch`` (``msg_tree`` with ``RULE_SHARED_FETCH=false``)
     - At most one copy on chip
   * - ``murphi_chain_reservation.txt``
     - ``msg_no_reservation`` (``msg_tree`` with ``RULE_CHAIN_RESERVE=false``)
     - Deadlock
   * - ``murphi_tree_failed.txt``
     - ``msg_no_tree_failed`` (``msg_tree`` with ``RULE_TREE_FAILED=false`` and ``CHECK_ROLLBACK=false``)
     - Stale data released as OKAY
   * - ``murphi_entry_retire_ack.txt``
     - ``msg_early_retire`` (``msg_tree`` with ``RULE_META_HOLD=false``)
     - Clean access flagged
   * - ``murphi_tag_retire_ack.txt``
     - ``msg_tag_early_retire`` (``msg_tags`` with ``RULE_TAG_HOLD=false``)
     - Clean access flagged
   * - ``murphi_tag_fetch_order.txt``
     - ``msg_tag_fetch_order`` (``msg_tags`` with ``RULE_TAG_FETCH_ORDER=false``)
     - Clean access flagged
   * - ``murphi_pipe_sealed_write.txt``
     - ``pipe_sealed_write`` (``pipe`` with ``RULE_SEALED_CHECK=false``)
     - Counters never decrease
   * - ``murphi_pipe_evict_race.txt``
     - ``pipe_evict_race`` (``pipe`` with ``RULE_EVICT_STALL=false``)
     - Counters never decrease
   * - ``murphi_pipe_slice_forward.txt``
     - ``pipe_slice_forward`` (``pipe`` with ``RULE_SLICE_FORWARD=false``)
     - Counters never decrease
   * - ``murphi_pipe_fill_bypass.txt``
     - ``pipe_fill_bypass`` (``pipe`` with ``RULE_FILL_BYPASS=false``)
     - Every request completes
   * - ``murphi_pipe_early_increment.txt``
     - ``pipe_early_increment`` (``pipe`` with ``RULE_KEY_BEFORE_INCREMENT=false``)
     - Clean read flagged
   * - ``murphi_pipe_install_generation.txt``
     - ``pipe_install_generation`` (``pipe`` with ``RULE_GENERATION=false``)
     - Keystream op under a zeroized key
   * - ``murphi_pipe_init_generation.txt``
     - ``pipe_init_generation`` (``pipe`` with ``RULE_INIT_GENERATION=false``)
     - Keystream op under a replaced key
   * - ``murphi_chain_sibling_wait.txt``
     - ``chains_chain_copy`` (``chains_collide`` with ``RULE_CHAIN_WAITS=false``)
     - At most one copy on chip
   * - ``murphi_walk_chain_entry.txt``
     - ``chains_walk_copy`` (``chains_collide`` with ``RULE_ENTRY_ONLY_COPY=false``)
     - At most one copy on chip
   * - ``murphi_chain_tag_window.txt``
     - ``chains_tag_window`` (``chains_collide`` with ``RULE_SEAL_AT_TAG=false``)
     - Clean access flagged
   * - ``murphi_install_dirty_set.txt``
     - ``chains_install_dirty`` (``chains_collide`` with ``RULE_INSTALL_CLEAN_ONLY=false``)
     - Deadlock
   * - ``murphi_chain_path_reserve.txt``
     - ``chains_no_reserve`` (``chains_collide`` with ``ENTRIES=2`` and ``RULE_RESERVE_PATH=false``)
     - Deadlock
   * - ``murphi_discard_waiters.txt``
     - ``chains_discard_asleep`` (``chains_discard`` with ``RULE_DISCARD_WAKES=false``)
     - Deadlock
   * - ``murphi_init_old_writeback.txt``
     - ``chains_init_early`` (``chains_init`` with ``RULE_INIT_DRAIN=false``)
     - Clean access flagged
   * - ``murphi_chain_entry_reuse.txt``
     - First run of ``chains_collide``, before the model fix
     - Deadlock
   * - ``murphi_path_zero_slot.txt``
     - ``chains_path_zero_slot`` (``chains_path_pristine`` with ``RULE_ZERO_SLOT_CREATES=false``)
     - Clean access flagged
   * - ``murphi_path_discard_fetch.txt``
     - ``chains_path_discard_fetch`` (``chains_path_discard`` with ``RULE_DISCARD_FETCHES=false``)
     - Deadlock
   * - ``murphi_path_stale_join.txt``
     - ``chains_path_stale_join`` (``chains_path_discard`` with ``RULE_STALE_FETCH_WAIT=false``)
     - Deadlock
   * - none
     - ``chains_path_held_set`` (``chains_path`` with ``RULE_RELEASE_WAKES=false``)
     - Deadlock


What the models leave out
=========================

- Each message configuration leaves out part of the model to stay under five
  minutes. ``msg_tree`` has an ideal tag store and no partial writes,
  ``msg_overflow`` and ``msg_tags`` have one page and no metadata evictions,
  and ``msg_keys`` has no replay and no memory error.
- Only one L1 node lies under the root in the message model, and the chain
  slot model has at most two node levels, so no chain climbs through a
  second cached level.
- The walk slot count, the stale rule of the RTL's walks and the priority
  of chain fetches over walk fetches are not modelled, and the key-wait limit is a timeout that can fire at any
  time. Starvation is not checked, only that a state without requests in
  flight stays reachable.
- Key derivation in the message model is abstract (it succeeds while the key
  ID is loaded, or the job is abandoned). Masking, the DRBG and the health
  tests are left out.
- The pipeline model has a single counter block and a single page key, no
  tree above the block and no overflow. The metadata in its DRAM is trusted.
- Per-ID order is enforced by the release rule and not checked separately
  against a ghost order.
- Counters, versions and epochs are bounded (major 2, node version 7, one
  initialization). A run that would pass a bound stops with a model-bound
  error, and none of the runs above reached one.
- The chain slot model has at most two node levels with one node each, so
  a chain is at most three entries long, and the two-level configurations
  have two counter blocks only, so no walk or chain meets the path at the
  top node alone. It has 2 chain slots instead of 4 and a single cache set,
  and its counter value stands for the sum of a block's minors. A chain
  probes its whole path in one step, so the probe turn of the RTL and the
  stale rule of its walks are not modelled. The two-level configurations
  run two requests only (three from a pristine tree) to stay within the
  time limit. Tag lines, data lines, the
  overflow job and key derivation are left out, and a walk's levels are not
  bounded by walk slots.
- The chain slot model starts a chain on any dirty line at any time, which
  covers every victim choice, so the choice that takes blocks before nodes
  and clean lines before dirty ones is not checked. Its progress check
  finds stuck states only, so a chain that is overtaken forever is not
  found.
- The chain slot model has no key waits and no health alarm, so every chain
  ends and releases its held ancestor. Its walks hold their lowest cached
  level, which the RTL's walks do not. A set whose every way is held always
  contains a walk's hold in the model, because with a single cache set the
  last chain to take its victim would need that victim beside every chain's
  held ancestor, one line more than the set has ways. The RTL's case of a
  set held by chains alone, with their victims in other sets, is therefore
  not reached. Counter blocks are never held, so with two ways the
  held-set refusal is reached only in the ``chains_path`` configurations,
  with the L1 node held by walks and the top node by a chain. The walk's
  give-up at the key-wait limit, the reservation that a refused fill gives
  back and the cache's single fill in flight are not modelled.
- A tree-slot zeroize is the same step as a TREE_CMD in the chain slot
  model, because both start a tree initialization.
