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

This release carries bypass, XTS and counter-mode lines through the real top level. Software loads a key into a key ID as two shares, the key store activates its XTS and counter-mode working keys through the masked derivation unit, and the page-key cache derives the XTS key pair once per key ID and a counter-mode page key per page and major, with its H powers. Counter-mode lines are encrypted with a keystream computed during the memory fetch, tagged with GHASH and checked before release. The metadata engine answers counter lookups and increments from the metadata cache, creates pristine counter blocks and tree nodes on chip, fetches and verifies missing levels against the on-chip root in up to 8 or 4 walks at once beside the write-back chain, joins a second fetch of a metadata line to the first, writes dirty counter blocks and tree nodes back through an eviction buffer with up to four write-back chains at once, each in a chain slot that claims the buffer entries of its path, carries a tree generation through its chains so that a chain from before a tree initialization changes nothing, keeps a sticky tree-failed state, fetches and writes back tag lines, and initializes the tree. A counter-mode write that finds its minor at 127 starts the page's re-encryption job, which commits the next major and re-encrypts the page on its own slots. What the first release still lacks is listed under known issues. The top-level tests that drive write-back chains over footprints larger than the metadata cache still do not finish within the runner's limit. Walks and four write-back chains run in parallel, lookups and increments are answered from the eviction buffer, entries that walks wait on are installed in the cache as they retire, but a chain still fetches and verifies the levels of its path one at a time, and every chain and walk level waits for the derivation of its own tree key on the one masked unit.

Built and tested:

- AXI front end: INCR and WRAP bursts of every length, narrow sizes, partial strobes, FIXED and other error bursts answered SLVERR on every beat, exclusive accesses answered OKAY, write data gathered per line, R and B in per-ID order. AWREADY and ARREADY come from registered state only: both are open while the address queue is empty, and an AR and AW taken in one cycle are ordered AW first.
- Transaction tracker: 64 or 24 entries, per-ID order links with no head-of-line blocking across IDs, the same-line hazard rules, line and tweak buffers behind RAM wrappers, the bypass path, the XTS path (tweak on the side lane, decryption on arrival, partial writes by read-modify-write, zeroize outcomes) and the counter-mode path (counter lookup, keystream and E(J0) during the fetch, GHASH over the ciphertext on arrival, tag compare before release, the zero-counter fast path, writes that take their minor only once the key is pinned, whole-line writes to a page of known major that increment without a counter lookup, and partial writes that read, verify, merge and re-encrypt). The tracker raises fault events and counts answered runs. Plain read beats land in the output buffer in the cycle they arrive, beside the AES results through a short skid, and XTS responses stream as their blocks land. An XTS write starts its tweak on the key answer, requests memory as its encryption is picked and sends each W beat as its ciphertext lands. The memory request, pin release, fault and write response picks take their requests from entry flops and hold their grant in a register, and the granted entry's fields are read through the held index in the next cycle. An XTS write starts its encryption only once every older write on its line has started its own, or an older read on the line has started its fetch, so a zeroize never keeps a younger write and drops an older one.
- Region lookup (64 or 16 regions, default policy, metadata areas, protected window, counter-mode lines admitted only while the tree is open) and the APB register file with the region refusal rule, the capability, key, health and interrupt registers, the 16-entry fault log with its lost count, the traffic and miss counters, per-key-ID lockdown and the tree command.
- Memory port: full-line AXI4 accesses with tracker-indexed IDs and a second client for tag-line and metadata traffic in its own ID classes, W beats in AW order across both, RREADY and BREADY held high, read data interleaved across IDs, memory errors returned as SLVERR.
- AES pipeline: AES-256 encryption and decryption on 4 or 1 data lanes plus a side lane, on-the-fly key expansion in both directions, 8 cycles from issue to result, with its own testbench.
- Randomness unit: the raw bit through a synchronizer, the SP 800-90B repetition count and adaptive proportion tests with register cutoffs, the 1,024-sample startup test, a seed pool, one or two Trivium instances (64 or 128 bits per cycle), reseeding and the sticky alarm, with its own testbench.
- Masked derivation unit: byte-serial AES-256 with 3 shares (large build) or 2 (small build) under domain-oriented masking, a four-stage tower-field S-box with DOM-dep multipliers, a masked key schedule, activation results kept as shares and derivation results recombined in one place, with its own testbench.
- Key store: two-share loading, activation of the XTS working key and of the counter-mode working key with the tree epoch, a LOAD into the tree key slot refused with PSLVERR while the slot holds a key, key ID locks, working keys kept as d + 1 shares in one RAM per share, background share refresh, zeroize with generations under traffic, during an activation and during an XTS pair derivation.
- Page-key cache: 128 or 56 entries tagged by slot, domain, object, epoch and generation, pins, replacement among unpinned entries (free, then installed, then, when the shared entries hold neither, a key still waiting in a queue), the XTS pair install through the side lane, counter-mode page keys with H = E_K(0) on the side lane and H^2 to H^5 and L*H on the GHASH unit, a tagger for counter-block and tree-node tags under tree-derived keys, and the key-wait limit, with its own testbench against the reference model. Keys that are not cached wait in two queues in arrival order: the keys that write-back chains ask for go first, and after three chain keys in a row the oldest other key takes a turn. The metadata engine can ask for a tree-derived key ahead of its tag op, without a pin, and keys of tree levels 2 and up keep a reserved share of 16 or 8 entries. `doc/interface.rst` gives the longest wait for a key under "Longest wait for a key". XTS pairs stay through a tree initialization.
- GHASH unit: four 128 x 128 multipliers (large build) or one (small build), partial products summed before one reduction, two pipeline stages, a data port that is never refused and a side port for metadata tags and the H-power precompute, with its own testbench against OpenSSL GCM and a bitwise reference.
- Metadata engine: counter lookups answered in 5 cycles on a hit with the line's stored tag, minor increments answered in 2 cycles through the block handle of the page's last answer, with the block's major when it holds another, walks that create pristine blocks and nodes on chip or fetch every missing level at once and verify them top-down against the root, in up to 8 or 4 walk slots at once, whose fetched lines wait in a line store behind the RAM wrapper, with a miss waiting only for the walk of its own counter block and the shared ports given out round-robin after the chain's, a pending-fetch table of four entries per walk slot whose index is the fetch's memory ID, where a second fetch of a line joins the first and a chain's write-back of a line waits while a walk fetches it, an eviction buffer of 16 or 12 entries whose write-back chain climbs to the first cached ancestor or the root, seals each line in the cycle its tag op takes the content and updates the parent slot, in four chain slots beside the walks, where a chain probes from its victim's parent to the first cached ancestor or the root, holds that ancestor, claims one buffer entry per level of its path before it takes the victim, and waits for another chain's entry or claimed level that its path meets, walks that go stale when a line they will install is one a chain holds or brings in keep their slot and lookups and wait for those chains to end, counter lookups whose block waits in the eviction buffer answered from the entry, and the increments of a block whose entry is still open taken by that entry, entries that a walk has met installed in the cache as clean lines through the cache's clean-only fill as they retire (or freed without install when the cache refuses), a 2-bit tree generation carried by chains, eviction-buffer entries and their tag ops, with which a chain's stale tag answer, slot update, root write or write-back error is dropped, a chain that waits and asks again after a no_key answer, walk and chain tag ops that take turns at the tagger, walks that count the stopped cycles of a health alarm or seed wait for the lookups waiting on them and answer those lookups with a key-wait fault past KEY_WAIT_LIMIT, tree nodes whose dirty victim leaves through the eviction buffer, a counter block kept from eviction between a write's lookup and its increment, tree-key requests sent as a chain's line enters the buffer and as a walk's line arrives, the tree-failed state after a discarded chain or a failed write-back, the re-encryption job's counter-block commit and tag-line reads, tag-line fetches and strobed write-backs that stay visible until their B, tree initialization with a new epoch, fault events and miss counters, with its own testbench.
- Re-encryption job (in the tracker): a write whose increment finds its minor at 127 starts its page's job, which waits for the requests on the page that hold a counter value, holds every other request on the page, derives and pins the page key of the next major, commits the counter block, then reads, verifies and re-encrypts every other line of the page at minor 0 on 8 or 4 slots of its own, with never-written lines written as encrypted zeros and the triggering write taking minor 0 of the new major. The slots' line buffers are kept in two banks behind the RAM wrapper, and the old and new keystream of a beat are merged into the buffer in one write. It takes the AES lanes, the GHASH data port, the page-key read port and the memory port in cycles the tracker entries leave free, and takes a port for itself after waiting 16 cycles for it. CNT_OVERFLOWS counts committed jobs and IRQ_STATUS bit 6 marks the end of a job.
- Metadata cache arrays: the counter-and-node array and the tag-line array, 4-way, each sliced into eight 64-bit RAMs, with slice forwarding, eviction stall, fill bypass, per-tag valid and dirty bits, and the tag write-back hold, with their own testbench (`doc/metadata_cache.rst`).
- Reference model: counter-mode lines, tags, the tree layout and tags, overflow, tree state, the fault log, the counters and the error table at the ports, a DRAM metadata image verifier, and a nonce set, cross-checked against Python's `cryptography` package.
- Release checks: `make formal` proves release ordering, per-ID order, one response per request and a tracker step bound over the front end and tracker with SymbiYosys at reduced sizes, to a stated depth, and both its LLC-level and its tracker-level properties also run as concurrent SVA in every top-level test. `make formal-prove` tries the same release, order and once properties without a bound by k-induction, outside CI. `make coverage` reports line and branch coverage per unit and the cover points of `doc/test_plan.rst` from the top-level runs of `make test`. `make leakage` runs fixed-vs-random TVLA on a Verilator toggle-count model of the masked derivation unit, with a zero-mask control. `make synth-unit` synthesizes and times one unit of `cie_top` on its own.
- Murphi models of the metadata protocol and the counter pipeline (`dv/murphi`, `make model`), described in `doc/metadata_protocol.rst`. Their sixteen counterexamples, and the eleven cases of the chain-slot model (`dv/murphi/cie_chain_slots.m`, with one or two node levels), are kept as directed test cases for counter mode.

## Measured results

| Figure | Large build | Small build | Measured by |
|---|---|---|---|
| Bypass streaming reads, 20,000 lines | 25.53 GB/s, 99.7% of the channel | 6.40 GB/s, 99.9% | `make perf` |
| Bypass streaming writes, 20,000 lines | 25.54 GB/s, 99.7% | 6.40 GB/s, 99.9% | `make perf` |
| Bypass even mix, 20,000 lines | 25.52 GB/s, 99.7% | 6.40 GB/s, 99.9% | `make perf` |
| XTS streaming reads, 20,000 distinct lines, % of bypass (target 90%) | 95.8% | 98.9% | `make test-one BUILD=large TEST=perf_xts_bandwidth TB_COVERAGE=0`, and the same with `BUILD=small` |
| XTS streaming writes, 20,000 distinct lines, % of bypass (target 90%) | 91.1% | 100.0% | `make test-one BUILD=large TEST=perf_xts_bandwidth TB_COVERAGE=0`, and the same with `BUILD=small` |
| XTS even mix, 20,000 distinct lines, % of bypass (target 90%) | 95.2% | 100.0% | `make test-one BUILD=large TEST=perf_xts_bandwidth TB_COVERAGE=0`, and the same with `BUILD=small` |
| Bypass read latency, last memory beat to last response beat | 6 cycles | 9 cycles | `make perf` |
| XTS read latency, last memory beat to last response beat (target at most 16) | 12 cycles | 12 cycles | `make perf` |
| XTS write entry lifetime, reservation to free, mean in the write stream | 76.5 cycles | 118.7 cycles, channel-bound | `make perf` |
| Counter-mode read latency with a metadata hit, last memory beat to last response beat (target at most 8) | 6 cycles | 8 cycles | `make test-one BUILD=large TEST=perf_ctr_latency TB_COVERAGE=0`, and the same with `BUILD=small` |
| Counter-mode streaming reads, writes and even mix over the resident footprint, 20,000 lines each, % of bypass (target 90%) | 98.6%, 97.2% and 93.7% | 98.4%, 100.0% and 100.0% | `make test-one BUILD=large TEST=perf_ctr_bandwidth TB_COVERAGE=0 TB_TIMEOUT=3600`, and the same with `BUILD=small` |
| Counter-mode streaming reads and writes over distinct lines whose metadata is not resident, % of bypass (known limit, no target) | 3.0% and 2.5% | 11.2% and 10.6% | `make test-one BUILD=large TEST=perf_ctr_distinct TB_COVERAGE=0 TB_TIMEOUT=4000 KNOWN_FAILURE_CYCLE_CAP=0`, and the same with `BUILD=small` |
| Counter-mode streaming reads and writes into pages never touched, with a page-key derivation per page, % of bypass (known limit, no target) | 95.7% and 11.6% | 112.5% and 31.0% | `make test-one BUILD=large TEST=perf_ctr_new_page TB_COVERAGE=0 TB_TIMEOUT=3600 KNOWN_FAILURE_CYCLE_CAP=0`, and the same with `BUILD=small` |
| Derivation unit busy (`mdu_busy_o`) in the new-page write stream, and session keys per new page (target at least 90% large, 80% small) | 81.0%, 1.00 keys a page, target missed | 64.8%, 1.19 keys a page, target missed | the same `perf_ctr_new_page` runs |
| Derivation unit busy and session keys per page in the distinct-line reads and writes | 85.5% and 3.99, 88.8% and 5.08 | 76.3% and 3.91, 82.7% and 4.44 | the same `perf_ctr_distinct` runs |
| Standard-cell area after synthesis, ASAP7 slow corner, RTL of the tree before this release's RTL changes (`8a3c7e1`) | 295,167 µm², 189 macros (28,613 µm²); AES pipeline 29.8%, metadata engine 20.1%, tracker 18.6%, page-key cache 11.6%, metadata cache 6.9%, GHASH unit 6.8% | 155,044 µm², 67 macros (10,784 µm²); metadata engine 31.6%, AES pipeline 26.0%, tracker 18.3%, page-key cache 8.9%, metadata cache 5.3%, GHASH unit 3.3% | `make synth` |
| Worst setup slack at 2222 ps after synthesis and after OpenROAD's repair_design, same RTL, of the paths that do not start at the reset synchronizer (target 0) | −10,531.3 ps and −2,298.0 ps, more than 5,000 failing endpoints, target missed | −1,415.6 ps and −1,182.8 ps, more than 5,000 failing endpoints, target missed | `make synth` |
| Worst setup slack of the synchronized reset's data fan-out (its readies, takes and first-cycle handshakes), same RTL, after synthesis and after repair, with the reset net not yet buffered (target 0) | −185,777.6 ps and −46,489.0 ps, target missed | −84,225.2 ps and −20,561.1 ps, target missed | `make synth` |
| Whole build on this tree's RTL (`263b12f`): standard cells and macros, worst setup slack after synthesis and after repair of the paths that do not start at the reset synchronizer, and of the reset fan-out, masked unit and DRBG share, run time (target 0 ps, below 15%) | not run on this tree | 1,228,901 cells, 154,871.2 µm² and 67 macros (10,784.0 µm²); −2,036.9 and −1,236.0 ps, more than 5,000 failing endpoints; −92,783.3 and −22,631.7 ps; 1.8% (2,858.5 µm²); 62.7 min; targets missed | `make synth-small` |
| Layout of each unit at 2222 ps, setup and hold at the slow and fast corners after routing (target: routed, no DRC violation, no negative slack) | fails: region lookup −68.6 ps setup at WC, AES side-lane arbiter −233.8 ps, randomness unit −118.8 ps, memory port stopped at the hold repair's buffer cap, GHASH unit 164,246 cells (above the flow's 75,000-cell limit), the other units in `doc/layout.rst` | fails: region lookup passes (+203.9 ps setup, +4.1 ps hold at BC), AES side-lane arbiter −233.8 ps, randomness unit −220.7 ps, register file −120.3 ps, memory port −158.2 ps, AXI front end −93.5 ps, page-key cache 101,810 cells, the other units in `doc/layout.rst` | `make pnr-unit UNIT=<unit> BUILD=<build>` (`make pnr` runs them all) |
| Masked derivation unit and its DRBG, share of the standard-cell area, same RTL (target below 15% of the small build) | 1.5% | 1.8% (2,859 µm²) | `make synth` |
| Run time of synthesis, timing and repair, same RTL, beside other jobs on an 8-core machine | 131.7 min | 50.4 min | `make synth` |
| GHASH unit alone after synthesis, 2222 ps | +1,279 ps, 19,388 µm² | +1,475 ps, 4,900 µm² | `make synth-ghash` |
| AES stage (two rounds and key path, both directions), ASAP7 slow corner, 2222 ps clock, after synthesis | +605 ps worst slack, 3,798 µm² | same stage | `make synth-aes-stage` |
| Masked derivation, 2-block and 4-block job | 510 and 958 cycles | 510 and 958 cycles | `make test-mdu` |
| Masked derivation unit, Yosys generic cells (not a standard-cell area) | 29,207 | 19,076 | `make cells-mdu` |
| Counter-mode write, mean cycle after reservation at which memory's B arrives and the entry is freed, write stream and even mix | 71.0 and 73.0, 73.7 and 75.7 | channel-bound | `make test-one BUILD=large TEST=perf_ctr_bandwidth TB_COVERAGE=0` (the tracker checker's write profile) |
| Counter-mode read of the even mix, mean cycle after reservation of its counter answer and of its entry's free | 10.8 and 73.6 | 9.2 and 80.1 | `make test-one BUILD=large TEST=perf_ctr_bandwidth TB_COVERAGE=0`, and the same with `BUILD=small` (the tracker checker's read profile) |
| Worst setup slack of each unit timed alone at 2222 ps after repair, all paths and paths between registers only (target 0) | tracker −1,559.3 and −392.3 ps (`330e53c`), page-key cache −225.3 and +168.9 ps (`59c1db8`), key store −156.3 and +648.2 ps (`ba5a796`), register file −109.1 ps and no failing path between registers (`d13cd2f`), AES pipeline +347.9 ps, masked unit +609.6 ps | tracker −1,214.4 and +28.0 ps (`330e53c`), page-key cache +132.0 and +632.7 ps (`59c1db8`), key store −147.9 and +1,217.1 ps (`ba5a796`), metadata engine −919.0 and −108.8 ps with the registered victim choice that is not in this release (`6b4fba4`), AES pipeline +374.8 ps, masked unit +642.9 ps | `make synth-unit` (the commits named are on this release's branches, the others on earlier trees) |
| Metadata cache of the small build, standard cells and register-file macros | | 8,111 µm² and 16 `fakeregfile_64x64` macros (3,669 µm²), from about 56,900 µm² of standard cells | `make synth-unit UNIT=mde BUILD=small` |
| Leakage of the masked derivation unit, 50,000 fixed-vs-random-key traces, max \|t\| first order in the test window, cycles 0 to 508 of the job (threshold 4.5) | 3.18 | 3.57 | `make leakage` |
| Leakage, second order with centred products of sample pairs up to 8 cycles apart, max \|t\| in the test window | 3.45 | not run (d = 1) | `make leakage` |
| Leakage at the result cycle 509, which presents the recombined session key and lies outside the window, \|t\| first order and second order (a stated limit, not a verdict) | 14.22 and 9.85 | 15.55, second order not run | `make leakage` |
| Leakage, zero-mask control, max \|t\| in the test window (must exceed 4.5) | 596.86 | 596.86 | `make leakage` |
| Line and branch coverage of the RTL from the passing top-level runs, and cover points hit (target 90% and every point) | 98.2% and 94.0%; 201 of 201 | 98.5% and 96.4%; 198 of 198 | `make coverage` (in `.ci/run`) |
| Formal proofs at reduced sizes (8 trackers, 2 AXI IDs, 128-bit data path) | release ordering, per-ID order and one response per request bounded to depth 16, one-burst order to 20, tracker step bound to 36, no unbounded proof | same proofs | `make formal` |
| Unbounded proofs of release, order and once by k-induction at depth 8, 600 s each | none proved: release and order timed out, once has a counterexample to induction from a free state | same proofs | `make formal-prove` |
| Randomness startup and first seed at the reset settings | 2,048 samples | 1,536 samples | `make test-rng` |

The bandwidth and latency figures are taken against the testbench's DRAM model with 100 ns latency and the channel bandwidth of the build. The counter-mode bandwidth and latency rows and the XTS bandwidth rows were measured by running `perf_ctr_bandwidth`, `perf_ctr_latency` and `perf_xts_bandwidth` one at a time with their cases in `dv/tests/cases/perf.txt` on a plain testbench, on the tracker's branch of this release with its registered picks (`330e53c`), before the other branches were merged. On the tree before this release (`9892ca7`) the counter-mode bandwidth test gave 99.9%, 97.2% and 94.5% on the large build and 98.5%, 100.0% and 100.0% on the small one, and the XTS even mix 96.0% on the large build. The distinct-line, new-page and derivation-busy rows were measured the same way on the tree before this release's RTL changes, with the testbench's new busy-share probe. The profile rows are older. The other latency rows were measured the same way on the tree just before the re-encryption job and the metadata write-back were merged, and not again since. The other bypass and XTS rows come from an earlier `make perf` run. Read latency is absolute, measured on single reads that meet no other traffic. The write lifetime is broken down step by step in `doc/test_plan.rst`. The area per unit and the failing paths are in `doc/synthesis.rst`. The synthesis figures are taken before placement and without wiring. The rows marked integrated come from this tree's RTL, the others from the tree before the GHASH unit, the metadata cache and the metadata engine were instantiated in `cie_top`. The repair step resizes cells for slew and capacitance and inserts no buffers.

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, Verible (`verible-verilog-format`), Python 3 with `venv`, and the OpenSSL headers (Debian package `libssl-dev`). `make synth` and `make pnr` also need OpenSTA, OpenROAD and the OpenROAD flow with its ASAP7 platform (`FLOW_HOME`). ccache is optional. When it is installed, every Verilator build compiles through it, with the cache in `build/ccache`. `.ci/run` installs the Debian packages, ccache among them, and runs the same targets as CI.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds and on each unit with a testbench of its own; every waiver in `rtl/lint/waivers.vlt` or inline states its reason; and a check that every RTL and testbench file matches `verible-verilog-format` with the flags in `rtl/lint/verible_format.flags` |
| `make format` | formats every RTL and testbench file in place |
| `make elab` | Yosys reads each build and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | the reference model self-test and vector cross-check, the AES pipeline, randomness unit, masked derivation unit, GHASH unit, metadata cache, metadata engine, page-key cache, register file and tracker testbenches, and every top-level test on both builds |
| `make perf` | the bandwidth and latency measurements above; it fails while a target is missed |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree (`MUTANTS="M41 M57"` runs some, `MUTANT_JOBS` sets how many run at once); `python3 dv/mutants/run.py --check` only reports where each row's line is |
| `make test-trk` | the tracker's own testbench (27 tests a build, with a behavioural metadata engine and page-key cache, including the re-encryption job), also run by `make test` |
| `make test-one BUILD=large TEST=bypass_incr` | one top-level test |
| `make coverage` | line and branch coverage of each build per unit, and the cover points of `doc/test_plan.rst`, read from the passing top-level runs of the last `make test`; it fails when a build is under 90% for lines or branches or a cover point is missed |
| `make synth` | synthesis and timing of both builds on ASAP7 at 2222 ps, then OpenROAD's repair_design and timing again, with area per unit and the masked-unit ratio (outside CI; on the integrated tree the small build alone takes more than an hour on a shared machine); `make synth-large` and `make synth-small` run one |
| `make test-ram` | the RAM wrappers' macro tiling against their flop model (run by `make synth`) |
| `make synth-unit UNIT=tracker BUILD=small`, `make synth-units BUILD=small` | synthesis and timing of one unit, or of every unit, of `cie_top` on its own with the library, corner, clock and repair step of `make synth`, and port budgets taken from the top level's connections (outside CI; units are listed in `syn/units.txt`, the guide is in `doc/synthesis.rst`) |
| `make formal` | the SymbiYosys proofs of `dv/formal` at reduced sizes, one line per proof and a closing count; an undecided or timed-out proof fails |
| `make formal-prove` | k-induction at depth 8 of the release, order and once properties, 600 s per property (outside CI); an undecided or timed-out proof fails |
| `make leakage` | fixed-vs-random TVLA of the masked derivation unit on a Verilator toggle-count model, 50,000 traces per build, first order on both builds and second order on the large one, and the zero-mask control, over the cycles before the session key leaves the unit (outside CI, 10 to 24 minutes per build) |
| `make pnr`, `make pnr-small`, `make pnr-unit UNIT=rng BUILD=small` | layout of every unit of both builds, of one build, or of one unit, with the OpenROAD flow from one configuration and one SDC, and its checks: every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners (outside CI; the guide and the results are in `doc/layout.rst`) |
| `make synth-aes-stage`, `make synth-ghash` | synthesis and timing of one AES stage or of the GHASH unit with the OpenROAD flow (outside CI) |
| `make model` | the Murphi models (outside CI; needs the Debian package `rumur`) |

The test command is `make test`. It runs the reference model test, the nine unit testbenches and the top-level suite side by side on one set of job slots, as many as the machine has cores (`TEST_JOBS` to change). The Verilator builds inside the suites take their compile jobs from the same slots, so no more compiles and simulations run at once than there are slots. A unit testbench's output is printed when it ends, and each top-level result as soon as it is known. Every suite ends with a line `test-<suite>: N passed, M failed`. `make test` then prints each suite's verdict, counts and wall-clock time, and a last line with the sum of the counts. It fails when any suite fails. A top-level run that fails the way its line in `dv/tests/cases/known_failures.txt` records is reported as a known failure and counted apart. The whole output is also kept in `build/suites/test.log`.

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test`, `make coverage`, `make formal` and `make mutants`, prints the wall-clock and CPU time of each and lists the wall-clock times again at the end. Every phase runs on as many job slots as there are cores (`CI_JOBS` to change), except elaboration and the formal proofs. Elaboration's time is set by one long Yosys run for each build, so it runs on two slots beside lint and test, and its output is printed once the test phase is over. The proofs run on two slots beside `make mutants`, whose last rows leave most cores idle, and their output is printed once the mutants are done. A coverage miss, that is a build under 90% for lines or branches or a missed cover point, is printed as `ci: coverage MISSED` and does not stop CI, and the run ends with `ci: passed with a coverage miss`. Set `CI_COVERAGE_GATE=1` to make a miss fail CI. A coverage report that cannot be made (a passing run without its data file, a data file older than the testbench, an unparsed line or a failed merge) always fails CI.

The top-level testbench is built with Verilator's line coverage and the cover modules of `dv/coverage` by default, so the runs of `make test` collect the coverage and `make coverage` only merges and reports it. A second coverage pass over the suite would cost more than the instrumentation does. In paired runs of three small-build tests (random_traffic, xts_traffic and ctr_random_mixed, each started through `dv/tb/run_test.sh` on both testbenches at once on a shared machine), the coverage build took 1.36 to 1.56 times the CPU time of a plain one. Its build took 453 s against 407 s for the plain one (`make tb-build-small` on two jobs, shared machine). `make mutants` uses the same build, so its copies find their objects in the compiler cache and no plain testbench is built. `TB_COVERAGE=0` builds a plain testbench in `build/tb/<build>/obj-plain`, for example for `make perf`. With coverage, `make test TEST_JOBS=2` took 4,309 s on a shared machine, set by the top-level suite of both builds with their coverage builds, and `make coverage` took 6 s. `.ci/run` as a whole has not been timed with coverage and formal.

Each passing top-level run writes `build/tb/<build>/results/<test>.<seed>.dat`. Failed runs, known failures included, are not counted. `make coverage` merges the files of each build with `verilator_coverage` and prints lines and branches per unit (`rtl/<unit>/`) and per build, then every cover point missed. A line is hit when any block or branch arm that holds it ran, and every arm of an `if`, `case` or conditional operator is a branch. The merged data, annotated sources, the hit count of each cover point and a list of every missed line, branch and point are kept in `build/coverage/<build>/`. Code left out of the figures is listed with its reason in `dv/coverage/exclusions.txt`, from which the build's Verilator `coverage_off` lines are made. An entry can also name a module variant, the name Verilator gives one parameterization of a module, and a branch arm. Verilator cannot switch off such a narrow piece, so the report drops it instead. These entries leave out arms that a parameter fixes, such as the decryption arms of the AES side lane, which is built without decryption.

The top-level test runs are the largest part of `make test`. The Verilator runtime is therefore compiled at -O3 instead of its default -Os (`VERILATOR_RUNTIME_FLAGS` in the `Makefile`), because every multi-cycle assertion of the checkers calls the runtime's assertion control on each evaluation, and the -Os build of that call was the largest single cost of a run. The generated C++ of the top-level testbench keeps Verilator's -Os. At -O0 it compiles in less than half the time but the tests run about twice as long. The page-key cache, masked derivation unit, randomness unit, register file and tracker testbenches run for a few seconds, so their generated C++ is compiled at -O0 (`UNIT_OPT_FLAGS`). That roughly halves their build time and lengthens their runs by less than it saves.

Each line of `dv/tests/cases/known_failures.txt` names a top-level test, one build, a seed name (or `*` for any seed), a cycle cap, a wall-clock limit, the failure text in double quotes and the reason. A run that a line matches is stopped at the line's cap (0 for none), because most of these tests run for hundreds of thousands of cycles until a progress check fires, and it gets the line's limit (`-` for `TB_TIMEOUT`). It is reported as a known failure only when its first error line contains the failure text, for example `known-failure cycle cap` for a run stopped at the cap. If it fails in any other way, it counts as failed. If it passes, it counts as passed and the suite prints a note that the line no longer matches a failure, so you can remove the line. A run that no line matches, such as the other build of a listed test, runs in full like any other test. The wall-clock limit of a run is the longer of `TB_TIMEOUT` and its own limit, which for an unlisted run is the optional fourth column of `tests.txt` or `perf.txt`. Set `KNOWN_FAILURE_CYCLE_CAP=0` to run the listed runs in full, and raise `TB_TIMEOUT` to give them the time they need.

The top-level testbench is written as one C++ file per generated class file (`--output-groups 0`). Before the copies, `make mutants` builds the tree's own top-level testbenches, and runs each unit testbench that a row needs on the tree unless a build of it is already newer than the sources, which also shows that the bench passes without a fault. A mutant's copy then finds almost every object in the compiler cache and recompiles only the files that its fault changes. Rows start longest first, by their wall-clock time in the last whole run, kept in `dv/mutants/row_seconds.tsv`, where an R marks a row whose copy finds almost nothing in the compiler cache and is compiled at -O0. `run.py` writes these times to `build/mutants/row_seconds.tsv` after every run, and you copy that file over the committed one after a whole run. A row that is not listed starts by the length of its kind (eqy proof, tracker testbench, top-level test, other unit testbench). `make mutants` runs one row per core (`MUTANT_JOBS` to change). It prints each verdict as the row ends with its wall-clock time, the CPU time of its build and run (or of its unit testbench, or its proof) and how many objects its copy took from the compiler cache, and keeps the verdicts in table order in `build/mutants/summary.txt`. Its last lines give the CPU time by step and the count of each verdict. A unit testbench run is stopped after 1,800 s (`MUTANT_UNIT_TIMEOUT`) and an eqy proof after 3,600 s (`MUTANT_PROOF_TIMEOUT`, run with two eqy jobs, `MUTANT_PROOF_JOBS`), and neither counts as a kill or a proof. A proved row keeps its eqy script in `dv/mutants/eqy/` under its id, and a second script for the other build (`M20.large.eqy` beside `M20.eqy`) must prove as well. A row that is equivalent only under a protocol of its unit's neighbours keeps a Yosys script in `dv/mutants/seq/` under its id instead, with the protocol as assumptions beside it, and it is proved only when every matched net ends proved (`equiv_status -assert`).

When the RTL changes, a row's line is found again by its text if that text is in the file exactly once. A row whose text is on several lines is reported as MOVED, and one whose text is gone as GONE, and both fail the run. `python3 dv/mutants/run.py --check` lists every row's state without running anything, and `--follow` also writes the new line numbers of the rows found once into the table. You must set the line of a MOVED row by hand, on the line that now does the same job.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file; `cie_large.f` and `cie_small.f` list each build, `cie_checkers.f` the bound checker modules, and `cie_aes.f`, `cie_rng.f`, `cie_mdu.f`, `cie_ghash.f`, `cie_mdc.f`, `cie_mde.f` and `cie_pkc.f` the units that are also linted and tested on their own |
| `dv/` | top-level testbench (`tb`), C reference model (`model`), unit testbenches (`aes`, `rng`, `mdu`, `ghash`, `mdc`, `mde`, `pkc`, `regs`, `trk` for the tracker, and `ram` for the macro tiling), metadata protocol models (`murphi`), mutant table and scripts (`mutants`), test inputs (`tests/cases`) |
| `doc/` | interface specification, design review, metadata protocol, metadata cache, synthesis, layout, test plan |
| `syn/` | elaboration check, whole-design synthesis and timing, AES stage synthesis scripts, macro models |
| `sw/` | C register header |

## Known issues

- CI misses the requirements' aim of half an hour. The `.ci/run` of this tree's tests (`3536eff`, whose later commits change only the README and one paragraph of `doc/metadata_protocol.rst`) on a clean clone, with an empty HOME on this 8-core machine, took about 5,820 s: lint 34 s, elaboration 221 s beside lint and test, `make test` 3,395 s (1,200 passed, 0 failed, top level 244 passed and 40 known-failure runs), `make coverage` 9 s, `make mutants` 2,381 s (88 rows: 78 killed, 8 proved, the two waivers surviving) and `make formal` 721 s beside the mutants. The test phase is set by the long top-level cases, which start first, and it ran beside a unit synthesis on the machine. A `.ci/run` of the tree with the layout flow (`c2a1710`, same RTL and tests) ran beside unit layouts and failed in `make test`: 1,197 passed, and the large build's `pkc_alarm_walk_reads`, `pkc_alarm_timeouts` and `meta_alarm_held_set` reached the 600 s wall-clock limit (8,367 s for the phase). Run again afterwards in that clone, the first and last passed alone in 408 s and 312 s and `pkc_alarm_timeouts` passed in 692 s beside six mutant builds (560,455 cycles), so the three cases now carry a limit of 1,800 s in `dv/tests/cases/tests.txt`. In that clone `make formal` passed (5 bounded proofs, 214 s), and `make coverage` and a whole `make mutants` were not run to their end.
- Each top-level run has a wall-clock limit of 600 s (`TB_TIMEOUT`), and reaching it counts as a failure. On a heavily loaded machine a long test can reach it before its cycle watchdog: with the previous -Os runtime, same_line_races (seed jasper) and xts_traffic (seeds spinel and olivine) on the large build failed this way. Raise `TB_TIMEOUT` on such a machine.
- Parts of the metadata concurrency design are not built yet. A chain fetches and verifies the levels of its path one at a time, outside the pending-fetch table, and asks for a fetched parent's tag key as the parent's first beat lands, so murphi_path_discard_fetch and murphi_path_stale_join, which the chain slot model gave for a discard with a lower level still in flight, do not reach their case (listed in `dv/tests/cases/known_failures.txt`). A tree initialization or a discarded chain does not yet end every affected walk and chain at once. Only one chain probes at a time. A dirty victim is taken before its chain's probe and the path's entries are claimed at once after it, which an elaboration check keeps free of deadlock (`EVB_ENTRIES` at least `CHAIN_SLOTS` - 1 + the levels of a path). A write lookup or increment whose block waits in an open eviction-buffer entry is answered from the entry until the block's chain loads it for the seal. After that an increment is answered `CTR_INCR_RETRY` and the write walks and waits for the entry to retire. An increment taken by an open entry is lost if its chain is then discarded or ended by an initialization, after which the tree has failed or been replaced. A walk goes stale only when a line it will install is one that a chain holds or brings in, and it then waits for those chains to end before it probes again, instead of verifying against the entry. The wait and tree states still reach the walks' parent tags without a register. `cie_mde.sv`, the eviction buffer and the walk were split into `cie_mde_lookup.sv`, `cie_mde_evb_entries.sv`, `cie_mde_walk_levels.sv` and `cie_mde_walk_lines.sv`, but `cie_mde_chain.sv` (679 lines), `cie_mde_evb.sv` and `cie_mde.sv` (about 800 lines each, mostly declarations and port maps), `cie_pkc.sv`, `cie_tracker.sv`, `cie_tracker_entries.sv` and `cie_tracker_reenc.sv` are longer than the house limit of about 600 lines of logic. The walk lines' RAM read and the eviction buffer's increment match across every entry have not been timed.
- murphi_path_discard_fetch and murphi_path_stale_join fail on the small build (seeds pollucite and lepidolite, run in full) because the design fetches a chain's levels one at a time. In discard_fetch M was never fetched under the pressure, and in stale_join N was not fetched before M failed, so no fetch was in flight when the discard came. murphi_path_zero_slot passes on the small build (493,457 cycles). On the large build the three are listed at the 150,000-cycle cap and none was run to its end.
- The top-level tests that drive write-back chains over footprints larger than the metadata cache still do not finish. The masked unit derives one tree key at a time (510 cycles), and every chain and walk level needs one, so such a footprint is bound by derivation. No progress assertion fires in these runs any more, but they run for millions of cycles. In walk_vs_sibling_eviction on the small build (seed scolecite, run in full with `+mde_trace`), the first of its six rounds ended at cycle 5,368,973, up to which 937 chains took 17,809 cycles on average and 66,220 at most, and 784 walks 27,078 on average. Up to that cycle a chain's tag op was refused for want of a free tagger slot in 4,789,369 cycles, because walk ops and other chains' ops held the slots while they waited for their keys, and then waited 629 cycles on average for its own key and 356 for older answers ahead of it. In meta_footprint_random on the small build (seed stibnite), the test stopped at its own 3,000,000-cycle budget with 1,000 of its 4,000 bursts issued and no data error. Two changes were built and tested on their own and are not in this release. A tagger that answers each op as it completes, chain ops first, with a slot kept for each chain slot, halved the chain times of walk_vs_sibling_eviction (7,993 cycles on average, 32,395 at most) and ended its first round at cycle 5,012,612. A victim choice by kind and level (counter blocks before nodes, lower levels first, clean before dirty in a level) doubled the chains ended by cycle 1,600,000 (625 against 304, mean 7,873 cycles). On the merged tree, health_alarm_during_derivation on the small build ran into its 1,500,000-cycle budget with writes after the alarm never answered, and ovf_commit_fetch_error on the large build ran past the runner's 600 s limit, where each passes in seconds on its own branch. The first test ran for minutes where it takes seconds on the victim choice's branch alone, and the second on trees that held the tagger beside either the victim choice or the page-key cache's queue change, and those runs were stopped without a verdict. The causes were not traced, so both changes were left out. With a write-back of node N aimed at the sets of P0's block and of N, the concurrency tests reach their case in the first round, and meta_chain_fetch_error_waiters, meta_write_in_tag_window, murphi_chain_tag_window, murphi_discard_waiters, meta_four_chains_fetch_error, meta_four_chains_dirty_set, murphi_chain_sibling_wait, murphi_walk_chain_entry, murphi_install_dirty_set, murphi_chain_path_reserve, murphi_chain_entry_reuse and murphi_init_old_writeback passed on both builds within the runner's limit on the tree before this release's RTL changes and left the list. In the `.ci/run` of this tree these pass in full: meta_four_chains_tree_init on both builds (181,223 and 139,744 cycles) and meta_four_chains_tree_zeroize on both builds (187,591 and 173,102), meta_tree_init_during_chains on both builds (2,739,383 cycles in 2,300 s on the large build, 640,450 on the small one), and on the small build meta_tree_zeroize_during_chains (638,208), tree_key_load_refused (590,067), murphi_path_zero_slot (484,014), meta_attack_block_flip (2,006,137) and meta_attack_block_replay and meta_attack_node_replay (3,903,732 and 3,892,654, about 1,010 s each). Before walk and chain tag ops took turns at the tagger, meta_four_chains_tree_zeroize failed on the small build on a node write whose version did not rise after a zeroize with a write-back's B held, which looks like an older chain writing after the initialization. That error was not traced and can come back under other timing. On the tree before this release's RTL changes, writeback_stress_scattered and murphi_chain_reservation ran into their 6,000,000-cycle budgets on the small build, and meta_attack_node_flip was stopped after 1,500 s past cycle 4,301,013 without an error. The other runs of the write-back group were not run to their end and stop at the 150,000-cycle cap. Each listed test's entry in `dv/tests/cases/known_failures.txt` says what was run and seen.
- In a counter-mode write stream that enters a new page every 64 lines, the derivation unit is busy in 81.0% of the cycles on the large build and 64.8% on the small build, against targets of 90% and 80% (`make test-one BUILD=large TEST=perf_ctr_new_page TB_COVERAGE=0 KNOWN_FAILURE_CYCLE_CAP=0`, and the same with `BUILD=small`). perf_ctr_new_page fails on that check and is listed in `dv/tests/cases/known_failures.txt`. The page-key cache now picks the next derivation while the previous key is still being installed, forms H^2 to H^5 and L*H in three GHASH round trips instead of five, and sends a key that finds both derivation queues empty straight to the request register. A queued key therefore starts 4 cycles after the previous result instead of 32 and 35 (`make test-pkc`), and the new-page stream went from 80.1% and 63.5% to the figures above. The stream gains little, because a page asks for its key only when its first line takes a tracker entry, and the entries free only as the previous page is written. The idle cycles per page are traced in `doc/test_plan.rst`. Meeting the targets needs the key of a waiting request to be asked for before it takes an entry, which the front end and region lookup do not offer. The change moved the large build's counter-mode mix from 93.8% to 93.7% of bypass (24,064 and 24,076 cycles for 20,000 lines in `perf_ctr_bandwidth`), although that stream derives no key after its warm-up, and the cause was not traced. perf_ctr_distinct was not run again after this change, so its figures are from the tree before it.
- The specification did not bound how long background write-back may continue after the last response. `doc/interface.rst` now states that the memory port is never idle for more than Q cycles while a chain is under way (102,144 cycles on the large build and 39,312 on the small one), derived from the specification's key-queue terms and not checked against the RTL. The concurrency tests end only after Q quiet cycles at the memory port with nothing outstanding, so each adds Q cycles, and a test whose write-back never falls quiet that long runs into its own cycle budget.
- `xts_zeroize_under_load` (large build, seed kyanite) failed because an XTS write could start its encryption ahead of an older write on its line, so a zeroize dropped the older run and kept the younger write. The tracker now holds an XTS write's encryption behind the older writes on its line, the tracker checker asserts the order, `make test-trk` tests it (xts_wrap_line_order), and the test passes on both builds. With the fix its timing changes and the two writes no longer meet before the zeroize, so xts_zeroize_line_pair now makes two writes to one line meet a zeroize of their key ID. The model's expected data for that case matched neither order of the writes, because it dropped the older write first. It now drops the writes of a zeroized key ID youngest first on each line, and `doc/interface.rst` gives the three outcomes (both complete, only the older completes, both are refused). In the tracker testbench, `ctr_random_mix` on the small build failed `a_insert_idx` when xts_wrap_line_order ran before it. The testbench's driver read the offered tracker entry just after a rising edge, where it could still show the offer of the cycle before, and then inserted the request under an entry that the tracker had not reserved. The driver now reads the offer on the falling edge. xts_wrap_line_order runs before ctr_random_mix again, and with the driver fix alone the tree on which the failure was first seen passes `make test-trk` on the small build in that order.
- `murphi_pipe_early_increment` failed on the small build on the tracker's branch of this release, where a lookup waited for a walk that could not start beside a chain waiting through a health alarm for its tree key. With the walk slots, walks start beside chains and the test passes on both builds.
- A request that waits on its counter through a walk takes the walk's key-wait count, which is kept per walk slot and not per request (`doc/interface.rst`, Key-wait limit). A request that joins a walk late can therefore get SLVERR with fewer than KEY_WAIT_LIMIT stopped cycles of its own, and one that joins after the walk gave up starts a new walk from zero. A request counts nothing while it waits for a free walk slot, looks up its counter again after a retry, or waits for a tag line fetch, so a health alarm that keeps every walk slot busy can hold such a request for as long as it lasts. The bound of 256 cycles from the count passing KEY_WAIT_LIMIT to the answer is derived from the pipeline stages and the contention for the engine's wait table, replays and the LLC response port, and only the uncontended case is checked, by health_alarm_walk_key_wait (SLVERR 586 and 587 cycles after acceptance with a limit of 500, small and large build) and the engine bench cases walk_key_wait_alarm and walk_held_key_wait_alarm.
- A walk that waits for the metadata cache's fill port counts no key-wait cycles either. Write-back chains keep the hold on their ancestors while they ask again for tree keys that cannot be derived, so during a health alarm they can hold every way of one set, and a fill into that set used to wait in the cache until the alarm was cleared, with every later fill behind it (meta_alarm_held_set failed on both builds, both of its reads unanswered during 20,000 cycles of the alarm). While derivation is stopped, by an alarm or a wait for a seed, the cache now refuses a fill whose set has every way held. The walk gives back its reservation, counts the stopped cycles until a line of that set is released, and gives up at KEY_WAIT_LIMIT, while the other walks fill (meta_alarm_held_set now passes on both builds, and the bench cases held_set_refusal and walk_blocked_set_alarm check the refusal and the walk's give-up). Outside stopped derivation such a fill still waits in the cache, with every later fill behind it, until a chain releases a way of that set. A refused walk offers its fill again after each release in its set and gets no priority, so another walk's fill or a chain's new hold can take the freed way first and the walk is refused again, which only its key-wait count ends. This was found by reading the RTL and was not run, and it applies only while derivation is stopped. A wait for a seed outside an alarm is not covered by the bound R either. The Murphi chain model follows the refusal, but its single cache set reaches a fully held set only with a walk's hold in it, never with chains alone.
- After a health alarm, the keys whose requests timed out stay in the page-key cache's queues and are derived in turn once derivation resumes, unless a new key takes their entry first, and while 40 or more (large build) or 18 or more (small build) of them wait without a pin, the metadata engine's key prefetches are held back. Requests after the alarm can therefore wait longer for their keys than the specification's bound, which does not cover alarms.
- Of the three top-level tests of key-wait time-outs that fill the page-key cache, only pkc_alarm_timeouts fails on both builds on the tree before the cache's fallback to a waiting key, and there on the cache's checker. With assertions off, its read-back finds lines written under another page's key on both builds. pkc_alarm_walk_reads and pkc_alarm_writeback pass on the small build of that tree with the checker switched off, and pkc_alarm_walk_reads on the large build ran 3,824,473 cycles there without reaching the fault. In pkc_alarm_timeouts every tracker holds a request that waits for a walk slot when the alarm's 40,000 cycles end, so the 3,000 cycles under the raised limit and the 8,000 after the clear issue no new request on either build. pkc_alarm_writeback lost 20 of 2,383 key-wait entries to a full fault log on the large build, and those are checked by count only.
- `ctr_overflow_under_traffic` failed on the large build (seed apatite) on the tracker's branch of this release, with a memory read that the scoreboard found unneeded. The read belonged to an older read of the line, which the overflow job had moved from counter (0, 0) to (1, 0), and the model gave it to a later read still waiting behind a write on the line. The model now gives such a read to the older one, and the RTL's accesses follow the same-line and overflow rules.
- `ctr_page_key_churn` (a test that writes one line on each of 120 counter-mode pages, more than the page-key cache's shared entries) stopped on the large build at the testbench's 5,000-cycle stall limit, which the specification does not state. `doc/interface.rst` now states the longest wait of a counter-mode request under "Longest wait of a counter-mode request" (`CTR_REQUEST_BOUND`), and the tracker checker, the LLC-side progress property and the testbench's stall and response limits for counter-mode traffic use it. The test then passed on the large build in 84,785 cycles and left the known failures. Almost all of that bound is the wait for a walk slot with every tracker entry ahead, so the checkers now catch only true hangs, and a test's own cycle budget usually ends a stuck run first. The bound's derivation relies on chain slots being granted in the order that fills ask for them, which is stated in `doc/interface.rst` and not checked.
- `duplicates` shows small first-set and round-robin functions written again in the walk slots, the eviction buffer and the page-key cache's queues, and the walk slots' port list repeating the walk's. They were left as they are in this release. In this release it also shows the chain-slot Murphi model repeating runs of the older message model's rules, the chain module repeating about 20 lines each of the eviction buffer's and the walk's tag and verify logic, the tracker checker's new read profile repeating its write profile, and repeated setup blocks in the metadata engine and cache testbenches. They were left as they are. This release adds the page-key cache's lowest-entry search tree written twice, for the entries in `cie_pkc.sv` and for the waiters in `cie_pkc_waiters.sv`, at two index widths, and a few short register blocks of the same shape as other units'. This release's split of the metadata engine repeats port lists and declarations between the new modules and their parents, the walks' line store repeats the chain's tag-sum loop, the lookup path writes a wait-table entry the same way in two branches, and the engine testbench's open-entry case repeats the set-up of walk_waits_for_chain. They were left as they are. The walk's key-wait give-up sets the same five registers in each of the walk states it can leave from, and the engine testbench's two alarm cases repeat their chain set-up. They were left as they are.
- The re-encryption job takes the AES lanes, the GHASH data port, the page-key read port and the memory request port in cycles the tracker entries leave free, and after waiting 16 cycles for one of them it takes the next cycle in which that port can accept it. Memory read beats that are decrypted or hashed as they arrive still come first, so an unbroken stream of XTS or counter-mode read beats can keep the lanes, the GHASH port or the page-key read port from the job for as long as it lasts. The key lookup, pin release, tag write and fault ports are still taken only when no entry uses them. In `make test-trk` (test ctr_overflow_fairness), with whole-line writes to other pages sent at full rate, the longest wait for a port is at most 16 cycles and the job takes 2,198 cycles on the large build and 4,988 on the small one. Each job slot is held until the B of its line's write, so the job time is mostly memory latency (855 cycles a page on the large build and 1,880 on the small one in `make test-trk`, with 40-cycle memory and no other traffic). A tag-line read that fails logs a type 4 entry and leaves the lines it would have verified as they are (ovf_tag_line_error). The job's abandonment through the key-wait limit during a health alarm and through a zeroize of the page's key ID, and a health alarm after the commit with requests held behind the job, are tested at the top level on both builds (ovf_abandon_key_wait_held, ovf_abandon_zeroize_held, ovf_alarm_after_commit_held). A failed commit is tested on both builds: ovf_commit_fetch_error pushes the counter block out of the cache under a health alarm and fails its next fetch, and ovf_commit_tree_failed fails the tree before the commit. Both read the fault entry over APB. The slots' line buffers are kept in two banks behind the RAM wrapper, each 8 x 128 or 4 x 512 bits, which the wrapper maps to flops at that size, and the job's GHASH sums, the page's minors and its old and new page keys with their H powers stay in flops, for the reasons given in `doc/synthesis.rst`. With the banks, the job of `ctr_overflow_page` in `make test-trk` takes 1,933 cycles on the small build (1,882 before) and 862 on the large one (853 before), and the small build's tracker lost 578.9 µm² of standard cells (`make synth-unit UNIT=tracker BUILD=small`). The large build's tracker was not synthesized with the banks.
- The re-encryption job's tag-line read returns the stored tags of a line that was never written (whatever DRAM or the tag array holds, not zero), because the metadata engine cannot tell such a line once the commit has cleared the minors. The job ignores the tags of lines whose counter was (0, 0).
- A counter-mode write looks up its counter like a read, which returns the line's stored tag and may fetch its tag line, unless its write data is already complete and covers the whole line when the lookup is sent. A whole-line write to a page whose major the tracker has seen sends no lookup, and its increment finds the counter block through a table of 32 recent pages in the metadata engine. An increment whose block has left the cache, or whose page has left that table, answers RETRY and the write then looks up its counter, which waits on the walk. The increment itself never waits on a walk. The engine selects the increment's line from that table ahead of the cache's update check, a path that has not been timed. Such an increment also clears the keep mark that another write's lookup set on the block, so that write's block can then be chosen as a victim and its increment answered RETRY.
- The large build's `perf_ctr_distinct` runs longer than the default wall-clock limit, so its case in `dv/tests/cases/perf.txt` gives it 2,400 s. It passed in 929,477 cycles (826 s) on the tree before this release's RTL changes, with distinct-line reads at 3.1% and writes at 2.6% of bypass.
- The large build's `perf_ctr_bandwidth` runs about 156,000 cycles, which took about 11 minutes on a loaded machine, past the runner's 600 s limit (`TB_TIMEOUT`). Set a longer `TB_TIMEOUT` when you run it beside other jobs.
- `make synth` misses 2222 ps on both builds, after the two attempts that the timing rules allow for these groups. The synchronized reset's data fan-out is now timed, and only the clear and preset pins of the flops are excepted (`doc/synthesis.rst`, Reset timing). Before placement the reset net has no buffers, and repair_design inserts none, so that group fails by tens of nanoseconds (−46,489.0 ps on the large build and −20,561.1 ps on the small one after repair, with `ime_mem_rready_o`, `ime_mem_bready_o` and `ime_llc_awready_o` among its worst endpoints) until a reset tree is built at placement, which no script here does yet. The other paths of the RTL of `8a3c7e1` miss by 2,298.0 ps (large) and 1,182.8 ps (small) after repair. In `make synth-unit` the reset port's fan-out is timed too, and it is the unit's worst group in the small build's memory port (−608.8 ps to `mem_mde_wbeat_ready_o`) and tracker (−5,969.5 ps to `trk_fe_alloc_ready_o`), and it fails in the AXI front end on both builds (−223.1 ps small and −306.2 ps large, into its request valid and beat ready). The figures below were taken before the reset was timed. On `9892ca7`, an older tree, the small build misses by 1,015.5 ps after repair on 1,580 failing endpoints. Its worst group runs from the chain slots' state into the walks' parent tags (838 endpoints), and the same state reaches the cache's fill state (−665.7 ps), the tracker's write queue (−656.8 ps) and the memory port (−217.5 ps). The tracker's own worst path runs from its entries' fields into their control (−375.1 ps), and the key store's zeroize slot reaches the page-key cache's issue-bank read address (−319.7 ps) and the tracker's side-lane counter (−163.9 ps). The large build of the same tree misses by 1,993.0 ps after repair with more than 5,000 failing endpoints. Its worst group runs inside the tracker, from an entry's fields into entry control (1,389 endpoints), then from the metadata engine's wait state into the walks' parent tags (−1,677.6 ps) and the cache's victim way (−1,289.2 ps), from the key store's zeroize into the page-key cache's issue-bank read address (−1,319.3 ps) and the tracker's side-lane counter (−1,157.0 ps), and inside the page-key cache from its clock hand into the victim search (−693.6 ps). Its first run was stopped by the machine's memory limit after about 90 minutes in Yosys beside eight other jobs, and the second took 109.5 minutes. This release's small build was synthesized as a whole on `263b12f` (`make synth-small`): −2,036.9 ps after synthesis and −1,236.0 ps after repair outside the reset fan-out, with the worst path from a chain slot's state into a walk's parent tag in the metadata engine. Its large build was not synthesized as a whole. Its units were timed alone with `make synth-unit` (slack after repair, all paths and between registers):
  - Tracker: the memory request, unpin, fault and write response picks are registered, an XTS entry reads its K2 in the cycle of its key answer and the write response pick sees the memory B as it arrives, so XTS writes stay at 91.1% of bypass on the large build. The large build went from −2,445.4 and −2,173.6 ps to −1,559.3 and −392.3 ps, and the small build is at −1,214.4 and +28.0 ps (`330e53c`). The worst groups are now port paths: a memory read beat into the data-key read (−1,559.3 ps), the page-key answer into the issue-bank read entry through the early K2 read (−1,390.9 ps), and the increment answer into the read response valid (−1,194.5 ps) and the entries' control (−945.2 ps). Between registers the entries' fields reach the job's state (−392.3 ps), the XTS key bypass and the counter lookup register. The lookup, counter lookup, increment, tag, encryption, keystream and read response picks and the stream starts are still combinational, and the job's hold of a page reaches the entries without a register.
  - Page-key cache: every lowest-entry search is a tree of two-way picks instead of a chain through every entry. The large build went from −549.1 ps to −131.5 ps, with +325.0 ps between registers, and fails only on port paths (the key store's zeroize slot into the answer status, the GHASH unit's valid into the waiters' counters). The small build was at +66.6 ps. With the fallback to a waiting key in the victim search (`59c1db8`), the large build is at −225.3 ps and +168.9 ps between registers, against −170.6 ps and +226.4 ps for the tree before it in runs of the same day, and the small build at +132.0 ps and +632.7 ps against +103.8 ps and +645.6 ps. On both trees the worst paths end at the waiters' key-wait counters, from the install's results on the side lane and the GHASH port and from the registered tree initialization, which the change does not touch.
  - Key store: the dirty mark of an activation result and the answer to the cache are registered. Both builds fail only on the randomness take (−156.3 ps large, −147.9 ps small, port to port), which must be high only in a cycle with the valid, so no register fits there.
  - Metadata engine: with the registered victim choice, which is not in this release, −919.0 ps and −108.8 ps on the small build (see the metadata cache item). Its wait and tree states still reach the walks' parent tags and the cache's victim pointer without a register. With the refusal of a fill into a fully held set (`37d7a16`), `make synth-unit UNIT=mde BUILD=small` gives −1,047.2 ps between registers and −1,246.7 ps on the other paths outside the reset fan-out, against −1,146.1 ps and −1,355.4 ps for the tree before it (`f3059a1`). The large build was run only on the first version of the change (`449cc82`, an unconditional refusal without the set compare): −1,597.8 ps and −1,720.2 ps against −1,488.0 ps and −1,708.1 ps. On both builds of `449cc82` the worst path between registers runs from the engine's lookup through the cache's victim search and refusal output into a walk's parent tag, and timing queries on those two netlists found no worst path through the new refusal term or the walk's blocked flag. The netlist of `37d7a16` was not queried that way.
  Paths that go straight from a unit's input to its output get no time under the unit budgets, so a unit's worst figure is often such a path. Yosys's run time on the large build comes mostly from ABC's `&dch` step on the flattened units. `syn/constraint.sdc` gives separate minimum (0 ps, no hold budget agreed with the neighbours) and maximum (a third of the cycle) delays on every port, and no hold analysis has been run with them.
- The metadata cache's victim choice from registered state, checked one cycle later, is not in this release, after a second attempt, so the victim pointer is still fed by the engine's wait state. The victim order by kind and level is not in this release either (see the write-back item). On its branch it ranked each way from flops (a 3-bit level per line, written at install), and the small build's engine unit went from −546.7 to −365.4 ps at the cache's victim pointer and from −531.9 to −360.4 ps at its victim way, with the unit's worst path (the engine's memory request) from −1,071.7 to −1,110.6 ps (`make synth-unit UNIT=mde BUILD=small`, one run each). Under that order the large build keeps at most one node of each of its two top levels in a set and those nodes rarely leave.
- `make leakage` tests the derivation unit up to the cycle before the one that presents the session key. That key is the unit's specified output and leaves it recombined, as the architecture allows for a finished session key only, so the fixed-versus-random test at that cycle always tells the fixed key from a random one (first order |t| 14.22 on the large build and 15.55 on the small one, second order 9.85 on the large one) whatever the masks. That cycle is reported beside the verdict and not counted, so a leak that showed only in the result cycle, in the key's own toggles or in any other variable's, would not fail the check. A run by hand that left out the output port and the unit's recombination net stayed below 4.5 on every cycle, result cycle included. The model counts bit transitions from one clock edge to the next with zero delay. It is a transition model and not a glitch model, and the unit has no formal masking check. Its DOM-dep multipliers open the blinded operand (a fresh random value) inside the S-box, as that gadget does. The leakage harness found that a one-block derivation returns a block that differs from AES-256, while every two-block job matches OpenSSL. Only two- and four-block jobs are used, and `make test-mdu` does not test one block.
- The mutant table has 88 rows and no open survivor, but one of its proofs rests on the key store's protocol. M03 and M33 are waived with their reasons in the table. M57, a zeroize that withdraws counter-mode lookups only when the generation also moved, is proved equivalent on the large build by `dv/mutants/seq/M57.ys`, an induction in Yosys over the page-key cache and its faulty copy. It assumes that generations are zero in reset, that a zeroize names an existing slot, and that a slot's generation moves exactly in the cycle of its zeroize and in the cycle after a tree initialization. `cie_keystore_checker` asserts all three in every top-level test (`doc/test_plan.rst`). That both sides agree in a reset cycle is argued and not proved, and the checker does not check the first reset cycle. An earlier eqy script had failed because its combinational partitions lost the relation between the registered and the current generation. New rows were drawn for the walk slots (M87, M89, M99), the chain slots (M90 to M92), the pending-fetch table (M93 to M95) and the tree generation checks (M96 to M98), and M88 left the table because it does not build. After the engine was split, M87, M89, M97 and M99 were followed by hand to the lines that now hold their text (M99 with the line's new text, `level_tag` for `tag_q[level_q]`). On a merged tree that also held the tagger and victim-order changes left out of this release, `make mutants` with the 27 rows in the engine, the cache and the page-key cache (M50 to M57, M67, M71, M80 to M82, M85 to M87, M89 to M99) gave 25 killed and M52 and M57 proved (M57 in 205 s). In this tree's `.ci/run` the whole table gave 78 killed, 8 proved and the two waived rows surviving. In this release M26, M42 and M74 are proved equivalent by eqy on the small build, the build their rows name. M26 is proved over `cie_tracker_entries` with the bits of each net joined into one partition (117 partitions), tried with SAT, then k-induction with Yices, then ABC's PDR. M42 is proved over `cie_pkc` with its submodules as black boxes and the registers that have no reset or enable cut into matched inputs and outputs on both sides. M74 is proved by two scripts, over `cie_tracker_xts` and over `cie_tracker_reenc`, each reading the returned lane tags through a fold that sets the keystream bit wherever the re-encryption bit is set, under the assumption, asserted by `cie_aes_checker`, that the AES pipeline returns every tag unchanged. That the tracker sends both issue tags through one multiplexer and reads returned tags only in those two modules was read from `cie_tracker.sv` and is not proved. A control run with a fold that always sets the keystream bit found the consumers of that bit unequal. On this tree `make mutants MUTANTS="M26 M42 M74"` proved the three in 214 s, 111 s and 91 s. M20 left the table (see below). M08, M26, M46, M47, M67 and M75 were followed by hand to the lines that now do the same job, M08 and M67 with the line's new text (the memory request's take signal, and a change of spacing), and M38, M40 and M42 by hand on the page-key cache's rewritten searches, and the other moved rows with `python3 dv/mutants/run.py --follow`. The whole table runs in `.ci/run`. After the page-key cache's fallback to a waiting key, M42 was followed by hand to line 805 of `cie_pkc.sv` (the loop over the entry flags) and M81 to line 110 of `cie_pkc_queue.sv` (the chain push), eight other rows of the cache with `--follow`, and `make mutants` over the eleven rows in the cache's files gave nine killed and M42 and M57 proved. After the refusal of a fill into a fully held set, M52 and M53 were followed by hand to lines 484 and 262 of `cie_mdc_lines.sv` and M87 to line 554 of `cie_mde_walks.sv`, because their text is on several lines, and seven rows of the same files with `--follow`.
- Five rows that had left the mutant table are back at its end with their first id and fault: M20, M26, M30, M50 and M52. Earlier versions of this list said that their lines had been removed. Each line was still in the design, but its text had come to appear on more than one line of its file, which the runner reported as gone. M20 had been waived and M26 proved by eqy before they were dropped that way. M20 left the table again in this release, because the registered write response pick replaced its loop with a read through the held entry index. M30 is now killed by the register file testbench's new partial-strobe test and M50 by the metadata cache testbench, and M52 is proved by eqy in 534 s. M01, M02, M10, M13 and M39 left the table because later work removed or rewrote their lines, and M22 because it did not build. No recorded run shows any of these six surviving, so they were not put back. No fault was rewritten and no row was redrawn. 27 rows were followed to their moved lines with `python3 dv/mutants/run.py --follow`, and M42 by hand, because its text is on six lines of its file. M43 was caught by the page-key cache testbench in 15 s, where its top-level test took 59 s. It then left the table, because this release loads the page-key cache's derivation from registered state and its line, the kill check of the derivation pick, was rewritten. The tracker testbench also kills M08, M09 and M45, but it runs all of its tests in every row, at 78 to 421 CPU seconds, so they keep their top-level tests, and seven of its own rows (M62 to M65, M72, M73, M75) moved to top-level tests that kill them in 37 to 88 CPU seconds and pass without the fault (`doc/test_plan.rst`). The tracker testbench does not catch M44, M46 and M47, the page-key cache testbench does not catch M41 and the register file testbench does not catch M16. These row times come from `make mutants MUTANTS=...` runs of one row at a time beside other jobs on the shared machine. Every row's verdict above comes from such runs on this tree, in groups of rows one at a time (the 26 rows caught by a top-level test took 20 s to 328 s each once the tree's two testbenches were built). A whole `make mutants` in the `.ci/run` of this tree took 1,304 s and gave 60 killed, four proved, two waived and the six open survivors, with M43 then still in the table on the derivation issue's kill check, where it survived.
- The metadata cache's slice-read ready depends combinationally on an update request in the same cycle, and a tag fill that finds every way of its set blocked is dropped and its waiters must look up again. Inside the engine unit the read-ready path meets 2222 ps by +213.4 ps and the update merge by +745.4 ps (`make synth-unit UNIT=mde BUILD=small`), and neither has been timed in a whole build with its neighbours.
- With one burst already in the front end's address queue, only one address channel is open, chosen from the previous cycle's valids, so a request on the other channel can wait one cycle.
- `make pnr` fails on both builds. It lays out every unit of `syn/units.txt` on its own, and no unit has a reduced size or a split, so units above 75,000 cells after synthesis (the AES pipeline, the tracker, the metadata engine and the page-key cache of both builds, and the large build's GHASH unit at 164,246 cells) fail before placement. Of the units that were laid out, only the small build's region lookup passes. The AES side-lane arbiter (−233.8 ps at WC), the randomness unit (−220.7 ps small, −118.8 ps large), the small register file (−120.3 ps), the small memory port (−158.2 ps) and the small AXI front end (−93.5 ps) fail on paths that run straight from an input to an output between two combinational neighbours, which the port budgets leave no time, and the large region lookup misses by 68.6 ps into its first-stage register. The large memory port stops at the hold repair after the clock tree, whose cap of one buffer per cell it reaches, because every input bit with its minimum delay of 0 needs a chain of hold buffers. The large key store's detailed placement fails after 17,401 hold buffers, and the detailed routing of the large register file and of the small key store and masked unit was stopped unfinished (after global routing the small key store was at −177.1 ps). No RTL was changed for these paths. The figures, and the units whose runs had not ended or were not run, are in `doc/layout.rst`.
- Not built: the gate-level checks that a release's `make pnr` also asks for, a top-level test on the synthesized netlist and a run from X in Icarus through reset with every control output known.
- The interface specification now settles the questions that the tests used to answer on their own: a traffic counter shows a run to a read whose APB setup phase comes two or more cycles after the run's last R beat or B, a request's fault entry shows no later than 40 ns after its response, a counter-mode request accepted after the cycle in which the TREE_CMD write completes is refused, any later derivation can replace a cached page key, a tag flipped in DRAM is caught only once its tag line has been fetched again, metadata fault entries of types 2, 3, 4 and 7 carry the address of the failed line, every entry of the metadata engine carries the tree key slot number, and a re-encryption job's line entries carry the page's key ID, and a request held behind a re-encryption job counts no key-wait cycles while it is held. The key-slot reading is checked only by the metadata attack and chain-discard tests, which stop at the write-back hang. The metadata entries seen so far, type 7 entries for tree nodes, carried slot 16 as specified. ovf_alarm_after_commit_held holds requests behind a job through an alarm.
- Verible's parameter-name rule asks for CamelCase, which the house style does not use, so Verible lint is not part of `make lint` (its formatter is).
- `make formal` proves its properties only to a bounded depth: release ordering, per-ID order and one response per request to 16 steps with up to two bursts open, the one-burst order proof to 20 steps and the tracker step bound to 36 steps, over the front end and tracker with every other unit replaced by a stand-in that returns zero for every cipher and hash result. No proof is unbounded. `make formal-prove` fails: k-induction at depth 8 of release, order and once did not close within 600 s each, release and order by time-out and once with a counterexample to induction that starts from a free state, and abc pdr had not converged on release after 30 minutes (frame 5, run by hand). With two bursts open no OKAY bypass R beat reaches the LLC port within 16 steps, so per-ID order between bursts is proved only at the tracker's response ports, and mutants M12 and M06 pass the two-burst order proof. Progress is proved as a step bound with prompt neighbours, one single-beat burst at a time and no increment RETRY, not as a bound on a request's lifetime. In simulation both checkers run in every top-level test, with the specification's longest counter-mode request wait as their progress bound. The tracker-level checker follows every line in a slot of its own until its last R beat or write completion is taken, because the tracker may free an entry before then. Nothing is checked about when an entry takes its next line, so exclusive ownership of a tracker entry is not a checked property.
- The metadata engine has the lowest branch coverage of the units. In the `.ci/run` of this tree, lines reach 98.4% (large) and 98.7% (small), branches 94.9% and 96.5%, and every cover point is hit on both builds, while the engine has 96.3% of its lines and 91.5% of its branches on the large build (93.4% on the small one), because the write-back traffic that reaches its chain branches is mostly in the known failures, whose runs are not counted. On the tree before, without the page-key cache's time-out tests, its large build stood at 89.6% of its branches. Its walk module is a parameter variant per walk slot, so each walk branch is counted once for every slot (8 on the large build, 4 on the small one). The cover points cp_meta_chain_fetch_error_waiters, cp_meta_four_chains_one_node, cp_meta_init_held_writeback and cp_meta_write_in_tag_window are set by flags of the tests rather than by design signals. The AES pipeline's branch arms fixed by a parameter (the side lane's decryption arms and the last-stage arms of the other stages) are left out with their reasons in `dv/coverage/exclusions.txt`, and the large build has no memory R interleave point, because its line is one memory beat.