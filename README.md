# Caen-IME

Caen-IME is an inline memory encryption and integrity engine that sits between a last-level cache (AXI4 slave port) and an LPDDR memory controller (AXI4 master port), with an APB4 control port, one interrupt and a raw entropy input. Every 64-byte line is looked up in a region table and handled under one of three policies: bypass, AES-256-XTS, or AES-256 counter mode with 64-bit tags and a counter tree. The whole engine runs on one clock, 450 MHz on the ASAP7 reference flow.

Two builds are shipped from one RTL source, selected by the build package in `rtl/build/<build>/cie_build_pkg.sv`:

| | large build | small build |
|---|---|---|
| data path and AXI data width | 512 bits | 128 bits |
| memory channel | LPDDR5 x32, 25.6 GB/s | LPDDR4X x16, 6.4 GB/s |
| trackers (lines in flight) | 64 | 24 |
| key IDs / regions | 64 / 64 | 16 / 16 |
| protected window | 64 GiB | 1 GiB |
| masking order | 2 | 1 |

The interface (ports, registers, bursts, ordering, every error case and the cryptographic constructions of the whole first release) is specified in `doc/interface.rst`. The register header for software is `sw/cie_regs.h`.

## Block diagram

```
                +------------------------------------------ cie_top -------------------------------------------+
 LLC AXI4  ---->| AXI front end --> region lookup --> transaction tracker ---------------------> memory port   |----> memory
 slave          | bursts, W, R, B   policy, key ID    order, hazards, line buffers            data, tag and   |      AXI4
                |                                      |        |          |                  metadata IDs    |      master
                |                               AES pipeline  GHASH    metadata engine <-----------'          |
                |                               data lanes,   unit     counters, walks, root, tree init       |
                |                               side lane       ^      metadata cache (blocks, nodes, tags)   |
                |                                    ^          |           | block and node tags             |
                |                                    +---- page-key cache <-+                                 |
                |                                          XTS pairs, page keys, H powers, tagger             |
                |                                               | derivations                                 |
 APB4 --------->| register file, fault log,  ------------> key store <--> masked derivation unit (DOM)       |
 interrupt <----| counters, lockdown                       (shares)          ^ masks                          |
 entropy bit -->| randomness unit: health tests, Trivium DRBG, tree epoch ---+                                 |
                +----------------------------------------------------------------------------------------------+
```

## Status

This release carries bypass, XTS and counter-mode lines through the real top level. Software loads a key into a key ID as two shares, the key store activates its XTS and counter-mode working keys through the masked derivation unit, and the page-key cache derives the XTS key pair once per key ID and a counter-mode page key per page and major, with its H powers. Counter-mode lines are encrypted with a keystream computed during the memory fetch, tagged with GHASH and checked before release. The metadata engine answers counter lookups and increments from the metadata cache, creates pristine counter blocks and tree nodes on chip, fetches and verifies missing levels against the on-chip root, writes dirty counter blocks and tree nodes back through an eviction buffer with one write-back chain at a time, keeps a sticky tree-failed state, fetches and writes back tag lines, and initializes the tree. A counter-mode write that finds its minor at 127 starts the page's re-encryption job, which commits the next major and re-encrypts the page on its own slots. What the first release still lacks is listed under known issues, chief among them the pending-fetch table and parallel walks, and a hang of the top-level tests that drive write-back chains over footprints larger than the metadata cache.

Built and tested:

- AXI front end: INCR and WRAP bursts of every length, narrow sizes, partial strobes, FIXED and other error bursts answered SLVERR on every beat, exclusive accesses answered OKAY, write data gathered per line, R and B in per-ID order. AWREADY and ARREADY come from registered state only: both are open while the address queue is empty, and an AR and AW taken in one cycle are ordered AW first.
- Transaction tracker: 64 or 24 entries, per-ID order links with no head-of-line blocking across IDs, the same-line hazard rules, line and tweak buffers behind RAM wrappers, the bypass path, the XTS path (tweak on the side lane, decryption on arrival, partial writes by read-modify-write, zeroize outcomes) and the counter-mode path (counter lookup, keystream and E(J0) during the fetch, GHASH over the ciphertext on arrival, tag compare before release, the zero-counter fast path, writes that take their minor only once the key is pinned, and partial writes that read, verify, merge and re-encrypt). The tracker raises fault events and counts answered runs. Plain read beats land in the output buffer in the cycle they arrive, beside the AES results through a short skid, and XTS responses stream as their blocks land. An XTS write starts its tweak on the key answer, requests memory as its encryption is picked and sends each W beat as its ciphertext lands.
- Region lookup (64 or 16 regions, default policy, metadata areas, protected window, counter-mode lines admitted only while the tree is open) and the APB register file with the region refusal rule, the capability, key, health and interrupt registers, the 16-entry fault log with its lost count, the traffic and miss counters, per-key-ID lockdown and the tree command.
- Memory port: full-line AXI4 accesses with tracker-indexed IDs and a second client for tag-line and metadata traffic in its own ID classes, W beats in AW order across both, RREADY and BREADY held high, read data interleaved across IDs, memory errors returned as SLVERR.
- AES pipeline: AES-256 encryption and decryption on 4 or 1 data lanes plus a side lane, on-the-fly key expansion in both directions, 8 cycles from issue to result, with its own testbench.
- Randomness unit: the raw bit through a synchronizer, the SP 800-90B repetition count and adaptive proportion tests with register cutoffs, the 1,024-sample startup test, a seed pool, one or two Trivium instances (64 or 128 bits per cycle), reseeding and the sticky alarm, with its own testbench.
- Masked derivation unit: byte-serial AES-256 with 3 shares (large build) or 2 (small build) under domain-oriented masking, a four-stage tower-field S-box with DOM-dep multipliers, a masked key schedule, activation results kept as shares and derivation results recombined in one place, with its own testbench.
- Key store: two-share loading, activation of the XTS working key and of the counter-mode working key with the tree epoch, key ID locks, working keys kept as d + 1 shares in one RAM per share, background share refresh, zeroize with generations under traffic, during an activation and during an XTS pair derivation.
- Page-key cache: 128 or 48 entries tagged by slot, domain, object, epoch and generation, pins, replacement among unpinned entries, the XTS pair install through the side lane, counter-mode page keys with H = E_K(0) on the side lane and H^2 to H^5 and L*H on the GHASH unit, a tagger for counter-block and tree-node tags under tree-derived keys, and the key-wait limit, with its own testbench against the reference model. XTS pairs stay through a tree initialization.
- GHASH unit: four 128 x 128 multipliers (large build) or one (small build), partial products summed before one reduction, two pipeline stages, a data port that is never refused and a side port for metadata tags and the H-power precompute, with its own testbench against OpenSSL GCM and a bitwise reference.
- Metadata engine: counter lookups answered in 5 cycles on a hit with the line's stored tag, minor increments answered in 2 cycles, walks that create pristine blocks and nodes on chip or fetch every missing level at once and verify them top-down against the root (one walk at a time), an eviction buffer of 16 or 12 entries whose write-back chain climbs to the first cached ancestor or the root, seals each line once its tag is computed and updates the parent slot (one chain at a time, never beside a walk), the tree-failed state after a discarded chain, the re-encryption job's counter-block commit and tag-line reads, tag-line fetches and strobed write-backs that stay visible until their B, tree initialization with a new epoch, fault events and miss counters, with its own testbench.
- Re-encryption job (in the tracker): a write whose increment finds its minor at 127 starts its page's job, which waits for the requests on the page that hold a counter value, holds every other request on the page, derives and pins the page key of the next major, commits the counter block, then reads, verifies and re-encrypts every other line of the page at minor 0 on 8 or 4 slots of its own, with never-written lines written as encrypted zeros and the triggering write taking minor 0 of the new major. It takes the AES lanes, the GHASH data port and the memory port only in cycles the tracker entries leave free. CNT_OVERFLOWS counts committed jobs and IRQ_STATUS bit 6 marks the end of a job.
- Metadata cache arrays: the counter-and-node array and the tag-line array, 4-way, each sliced into eight 64-bit RAMs, with slice forwarding, eviction stall, fill bypass, per-tag valid and dirty bits, and the tag write-back hold, with their own testbench (`doc/metadata_cache.rst`).
- Reference model: counter-mode lines, tags, the tree layout and tags, overflow, tree state, the fault log, the counters and the error table at the ports, a DRAM metadata image verifier, and a nonce set, cross-checked against Python's `cryptography` package.
- Murphi models of the metadata protocol and the counter pipeline (`dv/murphi`, `make model`), described in `doc/metadata_protocol.rst`. Their sixteen counterexamples are kept as directed test cases for counter mode.

## Measured results

| Figure | Large build | Small build | Measured by |
|---|---|---|---|
| Bypass streaming reads, 20,000 lines | 25.53 GB/s, 99.7% of the channel | 6.40 GB/s, 99.9% | `make perf` |
| Bypass streaming writes, 20,000 lines | 25.54 GB/s, 99.7% | 6.40 GB/s, 99.9% | `make perf` |
| Bypass even mix, 20,000 lines | 25.52 GB/s, 99.7% | 6.40 GB/s, 99.9% | `make perf` |
| XTS streaming reads, 20,000 distinct lines, % of bypass (target 90%) | 95.8% | 98.9% | `make perf` |
| XTS streaming writes, 20,000 distinct lines, % of bypass (target 90%) | 93.5% | 100.0% | `make perf` |
| XTS even mix, 20,000 distinct lines, % of bypass (target 90%) | 97.0% | 100.0% | `make perf` |
| Bypass read latency, last memory beat to last response beat | 6 cycles | 9 cycles | `make perf` |
| XTS read latency, last memory beat to last response beat (target at most 16) | 12 cycles | 12 cycles | `make perf` |
| XTS write entry lifetime, reservation to free, mean in the write stream | 76.5 cycles | 118.7 cycles, channel-bound | `make perf` |
| Counter-mode read latency with a metadata hit, last memory beat to last response beat (target at most 8) | 6 cycles | 8 cycles | `make perf` |
| Counter-mode streaming reads, writes and even mix over the resident footprint, 20,000 lines each, % of bypass (target 90%) | 99.9%, 86.7% and 84.1%, writes and mix below target | 98.3%, 100.0% and 100.0% | `make perf` |
| Standard-cell area after synthesis, ASAP7 slow corner, on the tree before the GHASH unit, the metadata cache and the metadata engine joined the top | 143,457 µm² including macros (Yosys total; the per-unit report was not read) | 59,725 µm², 41 macros (5,611 µm²) | `make synth` |
| Worst setup slack at 2222 ps after synthesis, and after OpenROAD's repair_design, same tree, before the key store and page-key cache register stages (target 0) | −2,241.2 ps and −1,920.6 ps, target missed | −83.5 ps and +340.6 ps | `make synth` |
| Masked derivation unit and its DRBG, share of the standard-cell area, same tree (target below 15% of the small build) | not read | 4.8% | `make synth` |
| Standard-cell area of the integrated tree after synthesis, ASAP7 slow corner | not measured (the run stopped at the array check before the metadata cache's tag arrays were packed) | 165,883 µm², 49 macros (7,538 µm²); largest units the metadata cache 34.3%, AES pipeline 24.4%, tracker 14.4%, metadata engine 10.5% | `make synth-small` |
| Worst setup slack of the integrated tree at 2222 ps after synthesis, and after repair_design (target 0) | not measured | −519.1 ps and −519.1 ps, target missed | `make synth-small` |
| Masked derivation unit and its Trivium DRBG, share of the integrated small build's standard-cell area (target below 15%) | not measured | 1.7% (2,850 µm²) | `make synth-small` |
| GHASH unit alone after synthesis, 2222 ps | +1,279 ps, 19,388 µm² | +1,475 ps, 4,900 µm² | `make synth-ghash` |
| AES stage (two rounds and key path, both directions), ASAP7 slow corner, 2222 ps clock, after synthesis | +605 ps worst slack, 3,798 µm² | same stage | `make synth-aes-stage` |
| Masked derivation, 2-block and 4-block job | 510 and 958 cycles | 510 and 958 cycles | `make test-mdu` |
| Masked derivation unit, Yosys generic cells (not a standard-cell area) | 29,207 | 19,076 | `make cells-mdu` |
| Randomness startup and first seed at the reset settings | 2,048 samples | 1,536 samples | `make test-rng` |

The bandwidth and latency figures are taken against the testbench's DRAM model with 100 ns latency and the channel bandwidth of the build. The counter-mode bandwidth row and the counter-mode latency row were measured by running `perf_ctr_bandwidth` and `perf_ctr_latency` one at a time with their cases in `dv/tests/cases/perf.txt`, on the tree of the perf branch, which adds the tracker's page-key buffer, keystream sequencer and write hash queue to this release. On the same branch before those changes the bandwidth test gave 56.4%, 56.2% and 56.3% on the large build and 95.7%, 56.2% and 59.2% on the small build. The other latency rows were measured the same way on the tree just before the re-encryption job and the metadata write-back were merged, and not again since. The other bypass and XTS rows come from an earlier `make perf` run. Read latency is absolute, measured on single reads that meet no other traffic. The write lifetime is broken down step by step in `doc/test_plan.rst`. The area per unit and the failing paths are in `doc/synthesis.rst`. The synthesis figures are taken before placement and without wiring. The rows marked integrated come from this tree's RTL, the others from the tree before the GHASH unit, the metadata cache and the metadata engine were instantiated in `cie_top`. The repair step resizes cells for slew and capacitance and inserts no buffers.

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, Verible (`verible-verilog-format`), Python 3 with `venv`, and the OpenSSL headers (Debian package `libssl-dev`). `make synth` also needs OpenSTA and the OpenROAD flow's ASAP7 platform (`FLOW_HOME`). ccache is optional. When it is installed, every Verilator build compiles through it, with the cache in `build/ccache`. `.ci/run` installs the Debian packages, ccache among them, and runs the same targets as CI.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds and on each unit with a testbench of its own; every waiver in `rtl/lint/waivers.vlt` or inline states its reason; and a check that every RTL and testbench file matches `verible-verilog-format` with the flags in `rtl/lint/verible_format.flags` |
| `make format` | formats every RTL and testbench file in place |
| `make elab` | Yosys reads each build and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | the reference model self-test and vector cross-check, the AES pipeline, randomness unit, masked derivation unit, GHASH unit, metadata cache, metadata engine, page-key cache, register file and tracker testbenches, and every top-level test on both builds |
| `make perf` | the bandwidth and latency measurements above; it fails while a target is missed |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree (`MUTANTS="M41 M57"` runs some, `MUTANT_JOBS` sets how many run at once) |
| `make test-trk` | the tracker's own testbench (20 tests a build, with a behavioural metadata engine and page-key cache, including the re-encryption job), also run by `make test` |
| `make test-one BUILD=large TEST=bypass_incr` | one top-level test |
| `make synth` | synthesis and timing of both builds on ASAP7 at 2222 ps, then OpenROAD's repair_design and timing again, with area per unit and the masked-unit ratio (outside CI; on the integrated tree the small build alone takes more than an hour on a shared machine); `make synth-large` and `make synth-small` run one |
| `make test-ram` | the RAM wrappers' macro tiling against their flop model (run by `make synth`) |
| `make synth-aes-stage`, `make synth-ghash` | synthesis and timing of one AES stage or of the GHASH unit with the OpenROAD flow (outside CI) |
| `make model` | the Murphi models (outside CI; needs the Debian package `rumur`) |

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test` and `make mutants` and prints the wall-clock time of each. Lint and elaboration run their targets in parallel on every core (`CI_JOBS` to change).

Most of the CI time is spent compiling the C++ that Verilator writes for the top-level testbench, once for each build in `make test` and once for every mutant row that is caught by a top-level test. The top-level testbench is therefore written as one C++ file per generated class file (`--output-groups 0`) rather than a few large ones, and `make mutants` builds the tree's own testbenches before the copies. A mutant's copy then finds almost every object in the compiler cache and recompiles only the files that its fault changes.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file; `cie_large.f` and `cie_small.f` list each build, `cie_checkers.f` the bound checker modules, and `cie_aes.f`, `cie_rng.f`, `cie_mdu.f`, `cie_ghash.f`, `cie_mdc.f`, `cie_mde.f` and `cie_pkc.f` the units that are also linted and tested on their own |
| `dv/` | top-level testbench (`tb`), C reference model (`model`), unit testbenches (`aes`, `rng`, `mdu`, `ghash`, `mdc`, `mde`, `pkc`, `regs`, `trk` for the tracker, and `ram` for the macro tiling), metadata protocol models (`murphi`), mutant table and scripts (`mutants`), test inputs (`tests/cases`) |
| `doc/` | interface specification, design review, metadata protocol, metadata cache, synthesis, test plan |
| `syn/` | elaboration check, whole-design synthesis and timing, AES stage synthesis scripts, macro models |
| `sw/` | C register header |

## Known issues

- Not built yet: the pending-fetch table and parallel walk slots. One walk or one write-back chain runs at a time and never beside the other, so metadata misses are served one after another, and a counter block held in the eviction buffer is not read from there: its lookup waits for the entry to retire and walks again. A walk places a fetched tree node only where its victim is clean, and otherwise drops the node clean and keeps its verified parent path. A no_key answer from the tagger during a chain, or a cached ancestor that has gone, is treated as a discarded chain (type 7). Chains whose parent fetch fails or mismatches have no test of their own yet.
- The top-level tests that drive write-back chains over footprints larger than the metadata cache stop with the tracker checker's progress assertion (an entry busy for 100,000 cycles) on both builds. The engine keeps working, but too slowly and unfairly: one walk or one chain runs at a time, a chain takes 3,000 to 5,000 cycles (about 560 cycles a level in the tag step, thought to be a page-key derivation for each node tag key, not confirmed), and the waiting entries are replayed lowest index first, so high-numbered entries can wait for a walk past the bound. The write-back side is therefore exercised only in the metadata engine's own testbench (`make test-mde`, with evicting random traffic, memory flips at every level, commits, tag reads and a discarded chain). The affected tests are listed in `dv/tests/cases/known_failures.txt`: meta_footprint_random, the four meta_attack tests, walk_vs_sibling_eviction, writeback_stress_scattered, tree_flip_under_writeback, ctr_write_during_writeback, tree_chain_discard_replay and eight of the Murphi counterexample tests.
- `xts_zeroize_under_load` fails on the large build with seed kyanite, an XTS regression of this release: after a zeroize under load and a reload, two reads of line 0x00400047c0 return the line's blocks 2 and 3 different from the model. The test passes on a tree with the re-encryption job alone and on a tree with the counter-mode bandwidth and latency changes of the tracker alone, and fails with both. It is listed in `dv/tests/cases/known_failures.txt` and not yet diagnosed.
- Other known failing top-level tests, run by `make test` and reported as known failures: traffic_counters on the large build with seed galena, and zeroize_during_overflow (a zeroize after the job's commit; the model counts no committed job and leaves writes unchecked, not yet diagnosed), counters_after_random on the large build with seed calcite (in both, a traffic counter read during traffic shows one run fewer than the model's lower bound), tree_init_under_traffic (counter-mode reads accepted a few cycles after the TREE_CMD write are answered OKAY, where the test expects SLVERR; the specification does not yet say from which cycle a request sees the command), murphi_pipe_early_increment (the model expects no key wait for a page whose session key was evicted from the page-key cache), and tag_line_evict_refetch, murphi_tag_fetch_order and murphi_tag_retire_ack on the large build (the scoreboard reports a tag stored for a line never written with it, not yet diagnosed).
- The re-encryption job takes the AES lanes, the GHASH data port and the memory port only in cycles the tracker entries leave free, so heavy traffic on other pages can delay a job without bound while the requests on its page wait. Each job slot is held until the B of its line's write, so the job time is mostly memory latency (855 cycles a page on the large build and 1,880 on the small one in `make test-trk`, with 40-cycle memory and no other traffic). A tag-line read that fails skips its eight lines without a fault entry, and a failed commit answers the triggering write SLVERR without a fault entry. The slots' line buffers and the job's old and new page keys with their H powers are kept in flops. Abandonment through the key-wait limit and a health alarm after the commit are not tested.
- The re-encryption job's tag-line read returns the stored tags of a line that was never written (whatever DRAM or the tag array holds, not zero), because the metadata engine cannot tell such a line once the commit has cleared the minors. The job ignores the tags of lines whose counter was (0, 0).
- The page-key cache's data bank still holds K beside the H powers for a counter-mode entry (896 bits per entry instead of 640), because the re-encryption job reads its page keys from the data bank. The tracker entries no longer read K there. Each counter-mode entry keeps the K of its issue-bank read for E(J0) in the tracker's own key buffer (256 bits per entry) for its keystream and write ops. Like the tweak buffers, this buffer is not cleared by a zeroize, so an old page key stays in it until the entry takes another counter-mode line.
- A counter-mode write looks up its counter like a read, which returns the line's stored tag and may fetch its tag line, unless its write data is already complete and covers the whole line when the lookup is sent.
- Counter-mode bandwidth targets missed on the large build (`make perf`). Streaming writes reach 86.7% of bypass and the even mix 84.1%, against 90%, while reads reach 99.9% (the small build meets all three). The cause has not been analysed yet. A likely limit is the entry count, because a counter-mode write holds its entry through its counter lookup, increment, J0, encryption, hash and memory B, and 64 entries at 0.77 lines a cycle means about 83 cycles per write.
- The large build's `perf_ctr_bandwidth` now runs about 156,000 cycles (it ran 202,000 before the bandwidth changes), which took about 11 minutes on a loaded machine, past the runner's 600 s limit (`TB_TIMEOUT`). Set a longer `TB_TIMEOUT` when you run it beside other jobs.
- `make synth` misses 2222 ps. The integrated small build, synthesized from this tree's RTL by `make synth-small` in 64 minutes, has a worst slack of −519.1 ps after repair, with 192 failing endpoints: from the metadata engine's tree-initialization state into the page-key cache's issue-bank read address (−519.1 ps), into the tracker's side-lane minor (−349.1 ps) and into the metadata cache's victim pointer (−313.2 ps), and from the re-encryption job's state into the tracker entries' control (−313.0 ps). None of these has been fixed yet. The large build has not been synthesized since the integration: its first run stopped after 41 minutes at the array check on the metadata cache's two tag arrays, which are now packed, and no second run was made. The register stages added on the key store's share RAM port and on the page-key cache's pin returns are in the small build's figures. The last large-build figures, on the tree before the GHASH unit, the metadata cache and the metadata engine joined the top, missed 2222 ps by 1,920.6 ps after repair.
- The masked derivation unit has had no leakage (TVLA) run and no formal masking check, and its DOM-dep multipliers open the blinded operand (a fresh random value) inside the S-box, as that gadget does.
- Two mutants survive their tests and are not yet proved equivalent. M42 runs a pin-count loop of the page-key cache one index past its last entry, and eqy proved 4,080 of its 4,081 partitions earlier, the one holding `pkc_ks_slot_pinned_o` not finishing in 20 minutes. M57 lets a zeroize withdraw the page-key cache's counter-mode lookups and waiters only when the slot's generation moves in the same cycle. The key store always moves the generation with the zeroize broadcast, so M57 can only act on stimulus that the key store never produces, but no eqy proof with that assumption has been written. Both are listed in `dv/mutants/known_survivors.txt`, reported by `make mutants` and not counted as killed, proved or waived. Two rows (M03, M33) are waived with their reasons in the table, and three (M07, M23, M48) are proved equivalent by eqy, M07 and M48 with a sequential proof. Nine rows left the table because later work removed their lines (M01, M13, M20, M26, M30, the tracker allocation's M10, the key store's M39, and the metadata cache's M50 and M52). The metadata engine and the lockdown unit have no mutant rows yet.
- The metadata cache's slice-read ready depends combinationally on an update request in the same cycle, a tag fill that finds every way of its set blocked is dropped and its waiters must look up again, and its update merge (about 55 gate levels in a generic mapping) has not been timed at the top.
- With one burst already in the front end's address queue, only one address channel is open, chosen from the previous cycle's valids, so a request on the other channel can wait one cycle.
- Not run yet: coverage, formal proofs, `make pnr`, the gate-level run from X, and the TVLA leakage check. The cover points of `doc/test_plan.rst` are listed but not measured.
- The specification leaves open questions raised by the tests, among them how soon a fault entry must be visible after its response, whether a flipped tag in DRAM must be caught while its tag line is held on chip, from which cycle after the TREE_CMD write a new counter-mode request is refused, which key slot and address an internal fault entry of types 2, 3, 4 and 7 carries, whether a request held behind a re-encryption job counts key-wait cycles, and how soon a traffic counter shows a run. The tests take the readings stated in `doc/test_plan.rst`.
- Verible's parameter-name rule asks for CamelCase, which the house style does not use, so Verible lint is not part of `make lint` (its formatter is).
