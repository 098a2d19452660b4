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

This release carries bypass, XTS and counter-mode lines through the real top level. Software loads a key into a key ID as two shares, the key store activates its XTS and counter-mode working keys through the masked derivation unit, and the page-key cache derives the XTS key pair once per key ID and a counter-mode page key per page and major, with its H powers. Counter-mode lines are encrypted with a keystream computed during the memory fetch, tagged with GHASH and checked before release. The metadata engine answers counter lookups and increments from the metadata cache, creates pristine counter blocks and tree nodes on chip, fetches and verifies missing levels against the on-chip root in up to 8 or 4 walks at once beside the write-back chain, joins a second fetch of a metadata line to the first, writes dirty counter blocks and tree nodes back through an eviction buffer with one write-back chain at a time, carries a tree generation through its chains so that a chain from before a tree initialization changes nothing, keeps a sticky tree-failed state, fetches and writes back tag lines, and initializes the tree. A counter-mode write that finds its minor at 127 starts the page's re-encryption job, which commits the next major and re-encrypts the page on its own slots. What the first release still lacks is listed under known issues. The top-level tests that drive write-back chains over footprints larger than the metadata cache still fail. Walks now run in parallel, but the one write-back chain, whose every level waits for its own tag-key derivation, holds up the fills that must evict a dirty line, and a chain takes about 4,000 to 5,000 cycles on the small build.

Built and tested:

- AXI front end: INCR and WRAP bursts of every length, narrow sizes, partial strobes, FIXED and other error bursts answered SLVERR on every beat, exclusive accesses answered OKAY, write data gathered per line, R and B in per-ID order. AWREADY and ARREADY come from registered state only: both are open while the address queue is empty, and an AR and AW taken in one cycle are ordered AW first.
- Transaction tracker: 64 or 24 entries, per-ID order links with no head-of-line blocking across IDs, the same-line hazard rules, line and tweak buffers behind RAM wrappers, the bypass path, the XTS path (tweak on the side lane, decryption on arrival, partial writes by read-modify-write, zeroize outcomes) and the counter-mode path (counter lookup, keystream and E(J0) during the fetch, GHASH over the ciphertext on arrival, tag compare before release, the zero-counter fast path, writes that take their minor only once the key is pinned, whole-line writes to a page of known major that increment without a counter lookup, and partial writes that read, verify, merge and re-encrypt). The tracker raises fault events and counts answered runs. Plain read beats land in the output buffer in the cycle they arrive, beside the AES results through a short skid, and XTS responses stream as their blocks land. An XTS write starts its tweak on the key answer, requests memory as its encryption is picked and sends each W beat as its ciphertext lands. An XTS write starts its encryption only once every older write on its line has started its own, or an older read on the line has started its fetch, so a zeroize never keeps a younger write and drops an older one.
- Region lookup (64 or 16 regions, default policy, metadata areas, protected window, counter-mode lines admitted only while the tree is open) and the APB register file with the region refusal rule, the capability, key, health and interrupt registers, the 16-entry fault log with its lost count, the traffic and miss counters, per-key-ID lockdown and the tree command.
- Memory port: full-line AXI4 accesses with tracker-indexed IDs and a second client for tag-line and metadata traffic in its own ID classes, W beats in AW order across both, RREADY and BREADY held high, read data interleaved across IDs, memory errors returned as SLVERR.
- AES pipeline: AES-256 encryption and decryption on 4 or 1 data lanes plus a side lane, on-the-fly key expansion in both directions, 8 cycles from issue to result, with its own testbench.
- Randomness unit: the raw bit through a synchronizer, the SP 800-90B repetition count and adaptive proportion tests with register cutoffs, the 1,024-sample startup test, a seed pool, one or two Trivium instances (64 or 128 bits per cycle), reseeding and the sticky alarm, with its own testbench.
- Masked derivation unit: byte-serial AES-256 with 3 shares (large build) or 2 (small build) under domain-oriented masking, a four-stage tower-field S-box with DOM-dep multipliers, a masked key schedule, activation results kept as shares and derivation results recombined in one place, with its own testbench.
- Key store: two-share loading, activation of the XTS working key and of the counter-mode working key with the tree epoch, a LOAD into the tree key slot refused with PSLVERR while the slot holds a key, key ID locks, working keys kept as d + 1 shares in one RAM per share, background share refresh, zeroize with generations under traffic, during an activation and during an XTS pair derivation.
- Page-key cache: 128 or 56 entries tagged by slot, domain, object, epoch and generation, pins, replacement among unpinned entries, the XTS pair install through the side lane, counter-mode page keys with H = E_K(0) on the side lane and H^2 to H^5 and L*H on the GHASH unit, a tagger for counter-block and tree-node tags under tree-derived keys, and the key-wait limit, with its own testbench against the reference model. Keys that are not cached wait in two queues in arrival order: the keys that write-back chains ask for go first, and after three chain keys in a row the oldest other key takes a turn. The metadata engine can ask for a tree-derived key ahead of its tag op, without a pin, and keys of tree levels 2 and up keep a reserved share of 16 or 8 entries. `doc/interface.rst` gives the longest wait for a key (322,628 cycles on the large build, 135,770 on the small one), which the tracker checker uses as its progress bound. XTS pairs stay through a tree initialization.
- GHASH unit: four 128 x 128 multipliers (large build) or one (small build), partial products summed before one reduction, two pipeline stages, a data port that is never refused and a side port for metadata tags and the H-power precompute, with its own testbench against OpenSSL GCM and a bitwise reference.
- Metadata engine: counter lookups answered in 5 cycles on a hit with the line's stored tag, minor increments answered in 2 cycles through the block handle of the page's last answer, with the block's major when it holds another, walks that create pristine blocks and nodes on chip or fetch every missing level at once and verify them top-down against the root, in up to 8 or 4 walk slots at once with a miss waiting only for the walk of its own counter block and the shared ports given out round-robin after the chain's, a pending-fetch table of four entries per walk slot whose index is the fetch's memory ID, where a second fetch of a line joins the first and a chain's write-back of a line waits while a walk fetches it, an eviction buffer of 16 or 12 entries whose write-back chain climbs to the first cached ancestor or the root, seals each line in the cycle its tag op takes the content and updates the parent slot (one chain at a time, beside the walks), a 2-bit tree generation carried by chains, eviction-buffer entries and their tag ops, with which a chain's stale tag answer, slot update, root write or write-back error is dropped, a chain that waits and asks again after a no_key answer, tree nodes whose dirty victim leaves through the eviction buffer, a counter block kept from eviction between a write's lookup and its increment, tree-key requests sent as a chain's line enters the buffer and as a walk's line arrives, the tree-failed state after a discarded chain or a failed write-back, the re-encryption job's counter-block commit and tag-line reads, tag-line fetches and strobed write-backs that stay visible until their B, tree initialization with a new epoch, fault events and miss counters, with its own testbench.
- Re-encryption job (in the tracker): a write whose increment finds its minor at 127 starts its page's job, which waits for the requests on the page that hold a counter value, holds every other request on the page, derives and pins the page key of the next major, commits the counter block, then reads, verifies and re-encrypts every other line of the page at minor 0 on 8 or 4 slots of its own, with never-written lines written as encrypted zeros and the triggering write taking minor 0 of the new major. It takes the AES lanes, the GHASH data port, the page-key read port and the memory port in cycles the tracker entries leave free, and takes a port for itself after waiting 16 cycles for it. CNT_OVERFLOWS counts committed jobs and IRQ_STATUS bit 6 marks the end of a job.
- Metadata cache arrays: the counter-and-node array and the tag-line array, 4-way, each sliced into eight 64-bit RAMs, with slice forwarding, eviction stall, fill bypass, per-tag valid and dirty bits, and the tag write-back hold, with their own testbench (`doc/metadata_cache.rst`).
- Reference model: counter-mode lines, tags, the tree layout and tags, overflow, tree state, the fault log, the counters and the error table at the ports, a DRAM metadata image verifier, and a nonce set, cross-checked against Python's `cryptography` package.
- Release checks: `make formal` proves release ordering, per-ID order, one response per request and a tracker step bound over the front end and tracker with SymbiYosys at reduced sizes, to a stated depth, and both its LLC-level and its tracker-level properties also run as concurrent SVA in every top-level test. `make formal-prove` tries the same release, order and once properties without a bound by k-induction, outside CI. `make coverage` reports line and branch coverage per unit and the cover points of `doc/test_plan.rst` from the top-level runs of `make test`. `make leakage` runs fixed-vs-random TVLA on a Verilator toggle-count model of the masked derivation unit, with a zero-mask control. `make synth-unit` synthesizes and times one unit of `cie_top` on its own.
- Murphi models of the metadata protocol and the counter pipeline (`dv/murphi`, `make model`), described in `doc/metadata_protocol.rst`. Their sixteen counterexamples are kept as directed test cases for counter mode.

## Measured results

| Figure | Large build | Small build | Measured by |
|---|---|---|---|
| Bypass streaming reads, 20,000 lines | 25.53 GB/s, 99.7% of the channel | 6.40 GB/s, 99.9% | `make perf` |
| Bypass streaming writes, 20,000 lines | 25.54 GB/s, 99.7% | 6.40 GB/s, 99.9% | `make perf` |
| Bypass even mix, 20,000 lines | 25.52 GB/s, 99.7% | 6.40 GB/s, 99.9% | `make perf` |
| XTS streaming reads, 20,000 distinct lines, % of bypass (target 90%) | 95.8% | 98.9% | `make perf` (`perf_xts_bandwidth`) |
| XTS streaming writes, 20,000 distinct lines, % of bypass (target 90%) | 91.1% | 100.0% | `make perf` (`perf_xts_bandwidth`) |
| XTS even mix, 20,000 distinct lines, % of bypass (target 90%) | 96.0% | 100.0% | `make perf` (`perf_xts_bandwidth`) |
| Bypass read latency, last memory beat to last response beat | 6 cycles | 9 cycles | `make perf` |
| XTS read latency, last memory beat to last response beat (target at most 16) | 12 cycles | 12 cycles | `make perf` |
| XTS write entry lifetime, reservation to free, mean in the write stream | 76.5 cycles | 118.7 cycles, channel-bound | `make perf` |
| Counter-mode read latency with a metadata hit, last memory beat to last response beat (target at most 8) | 6 cycles | 8 cycles | `make test-one BUILD=large TEST=perf_ctr_latency TB_COVERAGE=0`, and the same with `BUILD=small` |
| Counter-mode streaming reads, writes and even mix over the resident footprint, 20,000 lines each, % of bypass (target 90%) | 99.9%, 97.2% and 94.5% | 98.5%, 100.0% and 100.0% | `make test-one BUILD=large TEST=perf_ctr_bandwidth TB_COVERAGE=0 TB_TIMEOUT=3600`, and the same with `BUILD=small` |
| Counter-mode streaming reads and writes over distinct lines whose metadata is not resident, % of bypass (known limit, no target) | 3.9% for reads, writes not measured (the run did not finish, see known issues) | 15.7% and 8.5% | `make perf` |
| Counter-mode streaming reads and writes into pages never touched, with a page-key derivation per page, % of bypass (known limit, no target) | 96.2% and 11.3% | 112.6% and 28.7% | `make perf` |
| Standard-cell area after synthesis, ASAP7 slow corner, tree at `9e8868c` | 291,755 µm², 185 macros (27,879 µm²); AES pipeline 30.1%, metadata engine 19.8%, tracker 18.3%, page-key cache 11.6%, metadata cache 7.0%, GHASH unit 6.9% | 133,915 µm², 71 macros (11,701 µm²); AES pipeline 30.0%, metadata engine 21.9%, tracker 21.2%, page-key cache 9.3%, metadata cache 6.1%, GHASH unit 3.8% | `make synth` |
| Worst setup slack at 2222 ps after synthesis, and after OpenROAD's repair_design, same tree (target 0) | −6,522.1 ps and −2,329.7 ps, more than 5,000 failing endpoints, target missed | −2,459.9 ps and −721.1 ps, 945 failing endpoints, target missed | `make synth` |
| Masked derivation unit and its DRBG, share of the standard-cell area, same tree (target below 15% of the small build) | 1.5% (4,484 µm²) | 2.1% (2,859 µm²) | `make synth` |
| Run time of synthesis, timing and repair, same tree, both builds at once on an 8-core machine | 85.6 min | 22.6 min | `make synth` |
| GHASH unit alone after synthesis, 2222 ps | +1,279 ps, 19,388 µm² | +1,475 ps, 4,900 µm² | `make synth-ghash` |
| AES stage (two rounds and key path, both directions), ASAP7 slow corner, 2222 ps clock, after synthesis | +605 ps worst slack, 3,798 µm² | same stage | `make synth-aes-stage` |
| Masked derivation, 2-block and 4-block job | 510 and 958 cycles | 510 and 958 cycles | `make test-mdu` |
| Masked derivation unit, Yosys generic cells (not a standard-cell area) | 29,207 | 19,076 | `make cells-mdu` |
| Counter-mode write, mean cycle after reservation at which memory's B arrives and the entry is freed, write stream and even mix | 71.0 and 73.0, 73.7 and 75.7 | channel-bound | `make test-one BUILD=large TEST=perf_ctr_bandwidth TB_COVERAGE=0` (the tracker checker's write profile) |
| Counter-mode read of the even mix, mean cycle after reservation of its counter answer and of its entry's free | 10.8 and 73.6 | 9.2 and 80.1 | `make test-one BUILD=large TEST=perf_ctr_bandwidth TB_COVERAGE=0`, and the same with `BUILD=small` (the tracker checker's read profile) |
| Worst setup slack of each unit timed alone at 2222 ps after repair, all paths and paths between registers only (target 0) | tracker −2,529.0 and −1,877.1 ps, page-key cache −618.5 and −618.5 ps (`b73f2c8`, was −677.2 ps at `3a93de0`), metadata engine −1,188.1 and −1,188.1 ps, key store −170.6 and −36.4 ps (`d13cd2f`), register file −109.1 ps and no failing path between registers (`d13cd2f`), AES pipeline +347.9 ps, masked unit +609.6 ps | tracker −1,474.7 and −98.8 ps, page-key cache −1,030.0 and +498.0 ps, metadata engine −483.8 and −483.8 ps, key store −293.6 and +1,218.9 ps, AES pipeline +374.8 ps, masked unit +642.9 ps | `make synth-unit` (the commits named, others on the tree before this release's tracker, page-key cache and metadata engine changes) |
| Metadata cache of the small build, standard cells and register-file macros | | 8,111 µm² and 16 `fakeregfile_64x64` macros (3,669 µm²), from about 56,900 µm² of standard cells | `make synth-unit UNIT=mde BUILD=small` |
| Leakage of the masked derivation unit, 50,000 fixed-vs-random-key traces, max \|t\| first order in the test window, cycles 0 to 508 of the job (threshold 4.5) | 3.18 | 3.57 | `make leakage` |
| Leakage, second order with centred products of sample pairs up to 8 cycles apart, max \|t\| in the test window | 3.45 | not run (d = 1) | `make leakage` |
| Leakage at the result cycle 509, which presents the recombined session key and lies outside the window, \|t\| first order and second order (a stated limit, not a verdict) | 14.22 and 9.85 | 15.55, second order not run | `make leakage` |
| Leakage, zero-mask control, max \|t\| in the test window (must exceed 4.5) | 596.86 | 596.86 | `make leakage` |
| Line and branch coverage of the RTL from the passing top-level runs, and cover points hit (target 90% and every point) | 96.5% and 86.7%, branches below target; 195 of 195 | 97.0% and 93.3%, 192 of 192 | `make coverage` (in `.ci/run`) |
| Formal proofs at reduced sizes (8 trackers, 2 AXI IDs, 128-bit data path) | release ordering, per-ID order and one response per request bounded to depth 16, one-burst order to 20, tracker step bound to 36, no unbounded proof | same proofs | `make formal` |
| Unbounded proofs of release, order and once by k-induction at depth 8, 600 s each | none proved: release and order timed out, once has a counterexample to induction from a free state | same proofs | `make formal-prove` |
| Randomness startup and first seed at the reset settings | 2,048 samples | 1,536 samples | `make test-rng` |

The bandwidth and latency figures are taken against the testbench's DRAM model with 100 ns latency and the channel bandwidth of the build. The counter-mode bandwidth, latency and profile rows were measured by running `perf_ctr_bandwidth` and `perf_ctr_latency` one at a time with their cases in `dv/tests/cases/perf.txt` on a plain testbench, after whole-line writes stopped looking up their counters. Before that change the bandwidth test gave 99.9%, 93.5% and 85.5% on the large build and 98.3%, 100.0% and 100.0% on the small one, and before the tracker's page-key buffer, keystream sequencer and write hash queue were added it gave 56.4%, 56.2% and 56.3% on the large build and 95.7%, 56.2% and 59.2% on the small build. The distinct-line and new-page rows were measured the same way on the tree before this release's changes to the tracker, the page-key cache and the metadata engine. The other latency rows were measured the same way on the tree just before the re-encryption job and the metadata write-back were merged, and not again since. The XTS bandwidth rows were measured the same way with `perf_xts_bandwidth` on this tree. The other bypass and XTS rows come from an earlier `make perf` run. Read latency is absolute, measured on single reads that meet no other traffic. The write lifetime is broken down step by step in `doc/test_plan.rst`. The area per unit and the failing paths are in `doc/synthesis.rst`. The synthesis figures are taken before placement and without wiring. The rows marked integrated come from this tree's RTL, the others from the tree before the GHASH unit, the metadata cache and the metadata engine were instantiated in `cie_top`. The repair step resizes cells for slew and capacitance and inserts no buffers.

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, Verible (`verible-verilog-format`), Python 3 with `venv`, and the OpenSSL headers (Debian package `libssl-dev`). `make synth` also needs OpenSTA and the OpenROAD flow's ASAP7 platform (`FLOW_HOME`). ccache is optional. When it is installed, every Verilator build compiles through it, with the cache in `build/ccache`. `.ci/run` installs the Debian packages, ccache among them, and runs the same targets as CI.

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
| `make synth-aes-stage`, `make synth-ghash` | synthesis and timing of one AES stage or of the GHASH unit with the OpenROAD flow (outside CI) |
| `make model` | the Murphi models (outside CI; needs the Debian package `rumur`) |

The test command is `make test`. It runs the reference model test, the nine unit testbenches and the top-level suite side by side on one set of job slots, as many as the machine has cores (`TEST_JOBS` to change). The Verilator builds inside the suites take their compile jobs from the same slots, so no more compiles and simulations run at once than there are slots. A unit testbench's output is printed when it ends, and each top-level result as soon as it is known. Every suite ends with a line `test-<suite>: N passed, M failed`. `make test` then prints each suite's verdict, counts and wall-clock time, and a last line with the sum of the counts. It fails when any suite fails. A top-level test listed in `dv/tests/cases/known_failures.txt` is reported as a known failure and counted apart. The whole output is also kept in `build/suites/test.log`.

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test`, `make coverage`, `make formal` and `make mutants`, prints the wall-clock and CPU time of each and lists the wall-clock times again at the end. Every phase runs on as many job slots as there are cores (`CI_JOBS` to change), except elaboration and the formal proofs. Elaboration's time is set by one long Yosys run for each build, so it runs on two slots beside lint and test, and its output is printed once the test phase is over. The proofs run on two slots beside `make mutants`, whose last rows leave most cores idle, and their output is printed once the mutants are done. A coverage miss, that is a build under 90% for lines or branches or a missed cover point, is printed as `ci: coverage MISSED` and does not stop CI, and the run ends with `ci: passed with a coverage miss`. Set `CI_COVERAGE_GATE=1` to make a miss fail CI. A coverage report that cannot be made (a passing run without its data file, a data file older than the testbench, an unparsed line or a failed merge) always fails CI.

The top-level testbench is built with Verilator's line coverage and the cover modules of `dv/coverage` by default, so the runs of `make test` collect the coverage and `make coverage` only merges and reports it. A second coverage pass over the suite would cost more than the instrumentation does. In paired runs of three small-build tests (random_traffic, xts_traffic and ctr_random_mixed, each started through `dv/tb/run_test.sh` on both testbenches at once on a shared machine), the coverage build took 1.36 to 1.56 times the CPU time of a plain one. Its build took 453 s against 407 s for the plain one (`make tb-build-small` on two jobs, shared machine). `make mutants` uses the same build, so its copies find their objects in the compiler cache and no plain testbench is built. `TB_COVERAGE=0` builds a plain testbench in `build/tb/<build>/obj-plain`, for example for `make perf`. With coverage, `make test TEST_JOBS=2` took 4,309 s on a shared machine, set by the top-level suite of both builds with their coverage builds, and `make coverage` took 6 s. `.ci/run` as a whole has not been timed with coverage and formal.

Each passing top-level run writes `build/tb/<build>/results/<test>.<seed>.dat`. Failed runs, known failures included, are not counted. `make coverage` merges the files of each build with `verilator_coverage` and prints lines and branches per unit (`rtl/<unit>/`) and per build, then every cover point missed. A line is hit when any block or branch arm that holds it ran, and every arm of an `if`, `case` or conditional operator is a branch. The merged data, annotated sources, the hit count of each cover point and a list of every missed line, branch and point are kept in `build/coverage/<build>/`. Code left out of the figures is listed with its reason in `dv/coverage/exclusions.txt`, from which the build's Verilator `coverage_off` lines are made. An entry can also name a module variant, the name Verilator gives one parameterization of a module, and a branch arm. Verilator cannot switch off such a narrow piece, so the report drops it instead. These entries leave out arms that a parameter fixes, such as the decryption arms of the AES side lane, which is built without decryption.

The top-level test runs are the largest part of `make test`. The Verilator runtime is therefore compiled at -O3 instead of its default -Os (`VERILATOR_RUNTIME_FLAGS` in the `Makefile`), because every multi-cycle assertion of the checkers calls the runtime's assertion control on each evaluation, and the -Os build of that call was the largest single cost of a run. The generated C++ of the top-level testbench keeps Verilator's -Os. At -O0 it compiles in less than half the time but the tests run about twice as long. The page-key cache, masked derivation unit, randomness unit, register file and tracker testbenches run for a few seconds, so their generated C++ is compiled at -O0 (`UNIT_OPT_FLAGS`). That roughly halves their build time and lengthens their runs by less than it saves.

A test listed in `dv/tests/cases/known_failures.txt` is stopped at 150,000 cycles and reported as a known failure, because most of the listed tests run until a progress check fires, which can take several hundred thousand cycles. Set `KNOWN_FAILURE_CYCLE_CAP=0` to run them to their own cycle budget. A listed test that passes within the cap is counted as passed.

The top-level testbench is written as one C++ file per generated class file (`--output-groups 0`). Before the copies, `make mutants` builds the tree's own top-level testbenches, and runs each unit testbench that a row needs on the tree unless a build of it is already newer than the sources, which also shows that the bench passes without a fault. A mutant's copy then finds almost every object in the compiler cache and recompiles only the files that its fault changes. Rows start longest first, by their wall-clock time in the last whole run, kept in `dv/mutants/row_seconds.tsv`, where an R marks a row whose copy finds almost nothing in the compiler cache and is compiled at -O0. `run.py` writes these times to `build/mutants/row_seconds.tsv` after every run, and you copy that file over the committed one after a whole run. A row that is not listed starts by the length of its kind (eqy proof, tracker testbench, top-level test, other unit testbench). `make mutants` runs one row per core (`MUTANT_JOBS` to change). It prints each verdict as the row ends with its wall-clock time, the CPU time of its build and run (or of its unit testbench, or its proof) and how many objects its copy took from the compiler cache, and keeps the verdicts in table order in `build/mutants/summary.txt`. Its last lines give the CPU time by step and the count of each verdict. A unit testbench run is stopped after 1,800 s (`MUTANT_UNIT_TIMEOUT`) and an eqy proof after 3,600 s (`MUTANT_PROOF_TIMEOUT`, run with two eqy jobs, `MUTANT_PROOF_JOBS`), and neither counts as a kill or a proof. A proved row keeps its eqy script in `dv/mutants/eqy/` under its id, and a second script for the other build (`M20.large.eqy` beside `M20.eqy`) must prove as well.

When the RTL changes, a row's line is found again by its text if that text is in the file exactly once. A row whose text is on several lines is reported as MOVED, and one whose text is gone as GONE, and both fail the run. `python3 dv/mutants/run.py --check` lists every row's state without running anything, and `--follow` also writes the new line numbers of the rows found once into the table. You must set the line of a MOVED row by hand, on the line that now does the same job.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file; `cie_large.f` and `cie_small.f` list each build, `cie_checkers.f` the bound checker modules, and `cie_aes.f`, `cie_rng.f`, `cie_mdu.f`, `cie_ghash.f`, `cie_mdc.f`, `cie_mde.f` and `cie_pkc.f` the units that are also linted and tested on their own |
| `dv/` | top-level testbench (`tb`), C reference model (`model`), unit testbenches (`aes`, `rng`, `mdu`, `ghash`, `mdc`, `mde`, `pkc`, `regs`, `trk` for the tracker, and `ram` for the macro tiling), metadata protocol models (`murphi`), mutant table and scripts (`mutants`), test inputs (`tests/cases`) |
| `doc/` | interface specification, design review, metadata protocol, metadata cache, synthesis, test plan |
| `syn/` | elaboration check, whole-design synthesis and timing, AES stage synthesis scripts, macro models |
| `sw/` | C register header |

## Known issues

- CI misses the requirements' aim of half an hour. The `.ci/run` of this tree on a clean clone, with an empty HOME on this 8-core machine with nothing else running, took 2,385 s (39.8 minutes): lint 31 s, elaboration 163 s beside lint and test, `make test` 941 s (6,691 CPU seconds, 819 passed, 0 failed, 49 known-failure runs), `make coverage` 4 s, `make mutants` 1,406 s (10,176 CPU seconds, 79 rows) and `make formal` 594 s beside the mutants. The previous landing's run took 1,858 s with 72 rows. The mutant phase spends 7,711 CPU seconds building the copies' testbenches, 2,293 in unit testbench rows, 443 in eqy proofs and 124 running top-level tests. Seven rows moved from the tracker testbench, which runs all of its tests for every row, to single top-level tests, and the copies of the rows that find few objects in the compiler cache compile at -O0 (M05, M21, M42, M46, M47, marked R in `dv/mutants/row_seconds.tsv`), but the larger metadata engine and the seven new rows took more than that saved. The test phase grew with the walk slots, the tracker-level checker bound into every top-level run and four new tests.
- Each top-level run has a wall-clock limit of 600 s (`TB_TIMEOUT`), and reaching it counts as a failure. On a heavily loaded machine a long test can reach it before its cycle watchdog: with the previous -Os runtime, same_line_races (seed jasper) and xts_traffic (seeds spinel and olivine) on the large build failed this way. Raise `TB_TIMEOUT` on such a machine.
- Parts of the metadata concurrency design are not built yet. A counter block or node held in the eviction buffer is not served from there: its lookup waits for the entry to retire and walks again. Chain fetches and the creation of pristine lines take no pending-fetch entry. A walk whose path meets the running chain's lines, or a line that another walk installed first, ends without a fault and its lookups walk again, instead of verifying against the eviction-buffer entry. While a chain runs, many walks start and end this way within about 13 cycles, which takes lookup-port cycles. A walk asks for a level's tag key when that line's first beat arrives, not when the walk starts. Walks check the tree generation on their tag answers but not on a cache install, which relies on the initialization aborting every walk, and no test drives a stale install. The walks' fetched lines are held in flops, eight 512-bit levels per slot (32 Kbit on the large build), not in a RAM. Only one write-back chain runs at a time. `cie_mde.sv` (1,168 lines), `cie_mde_evb.sv` (796 lines) and `cie_pkc.sv` (1,031 lines, about 650 of logic) are still longer than the house limit of about 600 lines of logic. No mutant rows have been drawn for the walk slots, the pending-fetch table or the tree generation.
- The top-level tests that drive write-back chains over footprints larger than the metadata cache still fail on both builds, at the LLC-level progress assertion (the specification's longest key wait), at the testbench's response limit or at the 150,000-cycle known-failure cap. Walks now run in parallel beside the chain, and the limit has moved to the one write-back chain. From about cycle 20,000 of walk_vs_sibling_eviction on the small build a chain is always running, every fill that must evict a dirty line waits for eviction-buffer room, and each chain level waits for its own tag-key derivation, so 22 chains took 5,041.8 cycles on average up to the progress assertion near cycle 133,500 (counted from `+mde_trace` with `make test-one BUILD=small`). On the small build perf_ctr_distinct passes with walks of 433.4 cycles and chains of 1,747.3 cycles on average and distinct-line reads and writes at 11.2% and 10.3% of bypass (`make test-one`, not `make perf`). The large build's run was not repeated. A write's lookup keeps its counter block from eviction until its increment, which ended the RETRY loop that stalled walk_vs_sibling_eviction and murphi_tree_failed before. The affected tests are listed in `dv/tests/cases/known_failures.txt`: meta_footprint_random, the four meta_attack tests, walk_vs_sibling_eviction, writeback_stress_scattered, tree_flip_under_writeback, ctr_write_during_writeback, tree_chain_discard_replay, eight of the Murphi counterexample tests, and the six directed tests of the metadata concurrency rules (meta_walk_chain_pristine_node, meta_write_in_tag_window, meta_chain_fetch_error_waiters, meta_tree_init_during_chains, meta_tree_zeroize_during_chains, tree_key_load_refused). After a tree-slot zeroize under chains the engine no longer logs a type 7 entry, because the chain from before the initialization is dropped. meta_tree_init_during_chains and meta_tree_zeroize_during_chains then stop at the 20,000-cycle response limit under write-back pressure, and tree_key_load_refused passes on the small build when run to its end (654,315 cycles) but not within the cap.
- `xts_zeroize_under_load` (large build, seed kyanite) failed because an XTS write could start its encryption ahead of an older write on its line, so a zeroize dropped the older run and kept the younger write. The tracker now holds an XTS write's encryption behind the older writes on its line, the tracker checker asserts the order, `make test-trk` tests it (xts_wrap_line_order), and the test passes on both builds. With the fix its timing changes and the two writes no longer meet before the zeroize, so the model's expected data for that case, which matched neither order of the two writes, is not exercised and has not been fixed. In the tracker testbench, `ctr_random_mix` on the small build failed `a_insert_idx` when xts_wrap_line_order ran before it. The testbench's driver read the offered tracker entry just after a rising edge, where it could still show the offer of the cycle before, and then inserted the request under an entry that the tracker had not reserved. The driver now reads the offer on the falling edge. xts_wrap_line_order runs before ctr_random_mix again, and with the driver fix alone the tree on which the failure was first seen passes `make test-trk` on the small build in that order.
- `murphi_pipe_early_increment` failed on the small build on the tracker's branch of this release, where a lookup waited for a walk that could not start beside a chain waiting through a health alarm for its tree key. With the walk slots, walks start beside chains and the test passes on both builds. A lookup that waits for a walk still counts no key-wait cycles of its own.
- `ctr_overflow_under_traffic` failed on the large build (seed apatite) on the tracker's branch of this release, with a memory read that the scoreboard found unneeded. The read belonged to an older read of the line, which the overflow job had moved from counter (0, 0) to (1, 0), and the model gave it to a later read still waiting behind a write on the line. The model now gives such a read to the older one, and the RTL's accesses follow the same-line and overflow rules.
- `ctr_page_key_churn` (a new test of this release that writes one line on each of 120 counter-mode pages, more than the page-key cache's shared entries) fails on the large build (seed kunzite): it stops at the testbench's 5,000-cycle stall limit with 67 writes outstanding near cycle 19,400. It passes on the small build, and on the large build on the trees of this release without the walk slots (140,249 cycles). In a scratch copy with the limit raised to 400,000 cycles it passed on the merged tree in 84,785 cycles, so no request is lost, but with the walk slots the gap between two responses passes 5,000 cycles. That is within the specification's longest key wait (322,628 cycles), and which of the two the test should hold to is not decided. The test stays listed in `dv/tests/cases/known_failures.txt`.
- `duplicates` shows small first-set and round-robin functions written again in the walk slots, the eviction buffer and the page-key cache's queues, and the walk slots' port list repeating the walk's. They were left as they are in this release.
- The re-encryption job takes the AES lanes, the GHASH data port, the page-key read port and the memory request port in cycles the tracker entries leave free, and after waiting 16 cycles for one of them it takes the next cycle in which that port can accept it. Memory read beats that are decrypted or hashed as they arrive still come first, so an unbroken stream of XTS or counter-mode read beats can keep the lanes, the GHASH port or the page-key read port from the job for as long as it lasts. The key lookup, pin release, tag write and fault ports are still taken only when no entry uses them. In `make test-trk` (test ctr_overflow_fairness), with whole-line writes to other pages sent at full rate, the longest wait for a port is at most 16 cycles and the job takes 2,198 cycles on the large build and 4,988 on the small one. Each job slot is held until the B of its line's write, so the job time is mostly memory latency (855 cycles a page on the large build and 1,880 on the small one in `make test-trk`, with 40-cycle memory and no other traffic). A tag-line read that fails skips its eight lines without a fault entry, and a failed commit answers the triggering write SLVERR without a fault entry. The slots' line buffers and the job's old and new page keys with their H powers are kept in flops. Abandonment through the key-wait limit and a health alarm after the commit are not tested.
- The re-encryption job's tag-line read returns the stored tags of a line that was never written (whatever DRAM or the tag array holds, not zero), because the metadata engine cannot tell such a line once the commit has cleared the minors. The job ignores the tags of lines whose counter was (0, 0).
- The page-key cache's data bank still holds K beside the H powers for a counter-mode entry (896 bits per entry instead of 640), because the re-encryption job reads its page keys from the data bank. The tracker entries no longer read K there. Each counter-mode entry keeps the K of its issue-bank read for E(J0) in the tracker's own key buffer (256 bits per entry) for its keystream and write ops. Like the tweak buffers, this buffer is not cleared by a zeroize, so an old page key stays in it until the entry takes another counter-mode line.
- A counter-mode write looks up its counter like a read, which returns the line's stored tag and may fetch its tag line, unless its write data is already complete and covers the whole line when the lookup is sent. A whole-line write to a page whose major the tracker has seen sends no lookup, and its increment finds the counter block through a table of 32 recent pages in the metadata engine. An increment whose block has left the cache, or whose page has left that table, answers RETRY and the write then looks up its counter, which waits on the walk. The increment itself never waits on a walk. The engine selects the increment's line from that table ahead of the cache's update check, a path that has not been timed. Such an increment also clears the keep mark that another write's lookup set on the block, so that write's block can then be chosen as a victim and its increment answered RETRY.
- The large build's `perf_ctr_distinct` does not finish within the runner's wall-clock limit on the shared machine. One run with a 2,400 s limit stopped while filling its 128 written pages spaced 512 pages apart. A second run, taken by hand with progress output, filled them in 296,000 cycles (about 2,300 cycles a page against 72 for bypass) and measured the distinct-line reads at 3.9% of bypass (8,192 lines in 235,347 cycles), and it was stopped during the write stream, so the large build's distinct-line write figure is not measured. On the small build the same test passes, and its fill takes about 2,100 cycles a page against 290 for bypass. Both builds are slow here because the dirty counter blocks and nodes leave the metadata cache one write-back chain at a time. The test is listed in `dv/tests/cases/known_failures.txt`.
- The large build's `perf_ctr_bandwidth` runs about 156,000 cycles, which took about 11 minutes on a loaded machine, past the runner's 600 s limit (`TB_TIMEOUT`). Set a longer `TB_TIMEOUT` when you run it beside other jobs.
- `make synth` misses 2222 ps on both builds. On `9e8868c`, this release's tree, the small build misses by 721.1 ps after repair on 945 failing endpoints and the large build by 2,329.7 ps with more than 5,000. On the large build the worst group runs inside the tracker, from an entry's request fields into entry control, and the next start in the metadata engine's tree state (into the page-key cache's issue-bank read address, −1,635.8 ps, and the tracker's side-lane counter, −1,477.1 ps) and in its wait state (into the walks' parent tags, −1,627.4 ps, and the metadata cache's victim pointer, −1,300.1 ps). On the small build the worst group is the wait state into the walks' parent tags (−721.1 ps), then the walks' chain state into the tracker's write queue (−432.9 ps) and the cache's victim pointer (−417.5 ps). Before repair the worst path of both builds is the tracker's write queue count into its slots (−6,522.1 ps large, −2,459.9 ps small), which repair_design brings within the figures above. `make synth` of this tree took 85.6 min (large) and 22.6 min (small) with both builds at once. The second attempts were timed per unit with `make synth-unit`. On the large build the page-key cache went from −677.2 ps to −618.5 ps between registers with its own registered pin state for the victim search, and is now limited by the path from the shared entries' clock hand through the search for the next cold entry into the derivation queue's push and every entry tag. Its waiters' pick is at −480.4 ps. The key store's wipe went from −643.2 ps to −36.4 ps on 66 endpoints, and the register file's counters take their events from a register, so no counter path fails. With its side-lane, memory B and job-hold inputs registered, the tracker is at −1,464.0 ps on the small build (was −1,572.2 ps) and at −341.5 ps between registers (was −205.1 ps), from an entry's request fields into entry control. It was not timed on the large build, so the side lane's tag path (−1,945.6 ps on an earlier large build) has not been timed again. The metadata engine alone is at −370.2 ps on the small build, from its tree state into the cache's victim way. A registered victim choice brought it to +18.3 ps between registers but is not in this release (see below). After two attempts these groups stay listed here with their best figures. Paths that go straight from a unit's input to its output get no time under the unit budgets, so a unit's worst figure is often such a path. Yosys's run time on the large build comes mostly from ABC's `&dch` step on the flattened units. Dropping it halves ABC's time but costs 3.2% area and 37 ps, and keeping the tracker's sub-blocks apart costs 241 ps between registers, so the script is unchanged.
- The metadata cache's victim choice from registered state, checked one cycle later (a fill one cycle longer, with the victim line answering lookups BUSY from the check), is not in this release. It brought the metadata engine's register-to-register paths on the small build from −370.2 ps to +18.3 ps (`make synth-unit UNIT=mde BUILD=small`) and passed `make test-mde` beside one walk at a time, but merged with the walk slots `make test-mde` failed in random_evicting_footprint on both builds, where a chain was discarded (type 7) and the tree failed. The cause was not found, so the change was left out.
- `make leakage` tests the derivation unit up to the cycle before the one that presents the session key. That key is the unit's specified output and leaves it recombined, as the architecture allows for a finished session key only, so the fixed-versus-random test at that cycle always tells the fixed key from a random one (first order |t| 14.22 on the large build and 15.55 on the small one, second order 9.85 on the large one) whatever the masks. That cycle is reported beside the verdict and not counted, so a leak that showed only in the result cycle, in the key's own toggles or in any other variable's, would not fail the check. A run by hand that left out the output port and the unit's recombination net stayed below 4.5 on every cycle, result cycle included. The model counts bit transitions from one clock edge to the next with zero delay. It is a transition model and not a glitch model, and the unit has no formal masking check. Its DOM-dep multipliers open the blinded operand (a fresh random value) inside the S-box, as that gadget does. The leakage harness found that a one-block derivation returns a block that differs from AES-256, while every two-block job matches OpenSSL. Only two- and four-block jobs are used, and `make test-mdu` does not test one block.
- The mutant table misses its requirement, because more rows survive than the two that may be waived. Of its 79 rows, 64 are killed, four are proved equivalent by eqy (M07, M23, M48, M52), two are waived with their reasons in the table (M03, M33) and nine are open survivors (M20, M26, M42, M57, M70, M74, M81, M84, M85). The open ones are listed with their reasons in `dv/mutants/known_survivors.txt`. `make mutants` reports them and prints that the requirement is not met, but does not fail on them. M20, M26 and M42 run a loop one index past its last entry, so the extra pass writes nothing (M20 in the tracker's write response gather, M26 in the tracker entries' response candidates, M42 in the page-key cache's pin and flag loop). eqy finished none of these proofs. Over the tracker, with its submodules as black boxes, it was still partitioning after 32 minutes. Over the tracker entries it proved 8,307 of 10,256 partitions, none failing, and then spent more than 15 minutes on the partition of `pass_b_idx` before a one-hour limit. Over the page-key cache it wrote more than 10,000 partitions in 4 minutes and was stopped, and with every net in one group it left one sequential partition of 1,038 flops per side that did not finish in 10 minutes. A plain Yosys equiv_struct and equiv_simple run proves M42 in 8 minutes, which is not counted as an eqy proof. M57 lets a zeroize withdraw the page-key cache's counter-mode lookups and waiters only when the slot's generation moves in the same cycle. The key store moves a generation with every zeroize broadcast, and otherwise only in the cycle after a tree initialization, whose own kill has already withdrawn every counter-mode entry and waiter, but no eqy proof with that assumption has been written. M70 makes the metadata cache offer the write-back of an evicted tag line one cycle early or one cycle late, with the same key, strobes and data, which no test can see while the specification leaves that timing open, and which eqy cannot match. M74 sets the keystream bit in the lane tag of every re-encryption op, a bit that the tracker ignores whenever the re-encryption bit is set. It needs a proof over the tracker and the AES pipeline together, and an eqy run over both on the small build was stopped after 14 minutes, still partitioning. M66 was caught only once `make test-mde` began to compare the engine's fetch, tag fetch and write counts with the requests taken by its memory model. The memory port (`rtl/mem`), the library cells (`rtl/lib`) and the top level have no mutant rows. After this release's tracker, page-key cache and metadata engine changes were merged, 18 rows were followed to their moved lines by `run.py --follow` and nine by hand to the line that now does the same job (M20, M26, M38, M42, M46, M47, M52, M53, M75). M69's line was rewritten, so it keeps its operator on the chain's parent-tag compare, the line that now holds the same check, and is killed there. M43's line is gone (see the next item). Seven rows were drawn for the page-key cache's derivation queues, chain turn, reserved tree-key share and prefetch port (M80 to M86, listed with their draws in `doc/test_plan.rst`), after the cache's queues and derivation job were split into modules of their own. Four are killed by the page-key cache testbench and three survive it (M81, M84 and M85), which are listed in `dv/mutants/known_survivors.txt` and have no test or proof yet. That split moved M41, M55, M56 and M57, which `run.py --follow` found, and M42, which was set by hand on its pin and flag loop.
- Five rows that had left the mutant table are back at its end with their first id and fault: M20, M26, M30, M50 and M52. Earlier versions of this list said that their lines had been removed. Each line was still in the design, but its text had come to appear on more than one line of its file, which the runner reported as gone. M20 had been waived and M26 proved by eqy before they were dropped that way. M30 is now killed by the register file testbench's new partial-strobe test and M50 by the metadata cache testbench, and M52 is proved by eqy in 534 s. M01, M02, M10, M13 and M39 left the table because later work removed or rewrote their lines, and M22 because it did not build. No recorded run shows any of these six surviving, so they were not put back. No fault was rewritten and no row was redrawn. 27 rows were followed to their moved lines with `python3 dv/mutants/run.py --follow`, and M42 by hand, because its text is on six lines of its file. M43 was caught by the page-key cache testbench in 15 s, where its top-level test took 59 s. It then left the table, because this release loads the page-key cache's derivation from registered state and its line, the kill check of the derivation pick, was rewritten. The tracker testbench also kills M08, M09 and M45, but it runs all of its tests in every row, at 78 to 421 CPU seconds, so they keep their top-level tests, and seven of its own rows (M62 to M65, M72, M73, M75) moved to top-level tests that kill them in 37 to 88 CPU seconds and pass without the fault (`doc/test_plan.rst`). The tracker testbench does not catch M44, M46 and M47, the page-key cache testbench does not catch M41 and the register file testbench does not catch M16. These row times come from `make mutants MUTANTS=...` runs of one row at a time beside other jobs on the shared machine. Every row's verdict above comes from such runs on this tree, in groups of rows one at a time (the 26 rows caught by a top-level test took 20 s to 328 s each once the tree's two testbenches were built). A whole `make mutants` in the `.ci/run` of this tree took 1,304 s and gave 60 killed, four proved, two waived and the six open survivors, with M43 then still in the table on the derivation issue's kill check, where it survived.
- The metadata cache's slice-read ready depends combinationally on an update request in the same cycle, a tag fill that finds every way of its set blocked is dropped and its waiters must look up again, and its update merge (about 55 gate levels in a generic mapping) has not been timed at the top.
- With one burst already in the front end's address queue, only one address channel is open, chosen from the previous cycle's valids, so a request on the other channel can wait one cycle.
- Not run yet: `make pnr` and the gate-level run from X.
- The interface specification now settles the questions that the tests used to answer on their own: a traffic counter shows a run to a read whose APB setup phase comes two or more cycles after the run's last R beat or B, a request's fault entry shows no later than 40 ns after its response, a counter-mode request accepted after the cycle in which the TREE_CMD write completes is refused, any later derivation can replace a cached page key, a tag flipped in DRAM is caught only once its tag line has been fetched again, metadata fault entries (types 2, 3, 4 and 7) carry the address of the failed line and the tree key slot number, and a request held behind a re-encryption job counts no key-wait cycles while it is held. The key-slot reading is checked only by the metadata attack and chain-discard tests, which stop at the write-back hang. The metadata entries seen so far, type 7 entries for tree nodes, carried slot 16 as specified. No test holds a request behind a job through an alarm yet.
- Verible's parameter-name rule asks for CamelCase, which the house style does not use, so Verible lint is not part of `make lint` (its formatter is).
- `make formal` proves its properties only to a bounded depth: release ordering, per-ID order and one response per request to 16 steps with up to two bursts open, the one-burst order proof to 20 steps and the tracker step bound to 36 steps, over the front end and tracker with every other unit replaced by a stand-in that returns zero for every cipher and hash result. No proof is unbounded. `make formal-prove` fails: k-induction at depth 8 of release, order and once did not close within 600 s each, release and order by time-out and once with a counterexample to induction that starts from a free state, and abc pdr had not converged on release after 30 minutes (frame 5, run by hand). With two bursts open no OKAY bypass R beat reaches the LLC port within 16 steps, so per-ID order between bursts is proved only at the tracker's response ports, and mutants M12 and M06 pass the two-burst order proof. Progress is proved as a step bound with prompt neighbours, one single-beat burst at a time and no increment RETRY, not as a bound on a request's lifetime. In simulation both checkers run in every top-level test, with the specification's longest key wait as their progress bound. The tracker-level checker follows every line in a slot of its own until its last R beat or write completion is taken, because the tracker may free an entry before then. Nothing is checked about when an entry takes its next line, so exclusive ownership of a tracker entry is not a checked property.
- `make coverage` misses its branch threshold on the large build. In the `.ci/run` of this tree, lines reach 96.5% (large) and 97.0% (small), branches 86.7% (large, against 90%) and 93.3% (small), and every cover point is hit (195 of 195 and 192 of 192). The metadata engine is the unit under 90%: 89.9% of lines and 71.9% of branches on the large build, 90.9% and 83.2% on the small one. Its walk slots added branches that only the write-back traffic reaches, and the runs of the known failures, which hold most of that traffic, are not counted. reg_read_every_register, which makes the register reads of the cover points, failed on the large build on the coverage branch of this release, because the C reference model kept TAG_BASE_HI bit 0 and PROT_BASE_HI bits 3:0, which lie below the alignment of their areas and read as zero by the interface specification. The model now reads them as zero and the test passes on both builds. The AES pipeline's branch arms fixed by a parameter (the side lane's decryption arms and the last-stage arms of the other stages) are left out with their reasons in `dv/coverage/exclusions.txt`, and the large build has no memory R interleave point, because its line is one memory beat.
