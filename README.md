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

This release carries bypass, XTS and counter-mode lines through the real top level. Software loads a key into a key ID as two shares, the key store activates its XTS and counter-mode working keys through the masked derivation unit, and the page-key cache derives the XTS key pair once per key ID and a counter-mode page key per page and major, with its H powers. Counter-mode lines are encrypted with a keystream computed during the memory fetch, tagged with GHASH and checked before release. The metadata engine answers counter lookups and increments from the metadata cache, creates pristine counter blocks and tree nodes on chip, fetches and verifies missing levels against the on-chip root, fetches and writes back tag lines, and initializes the tree. What the first release still lacks is listed under known issues: the write-back of dirty counter blocks and tree nodes (eviction buffer and write-back chains), parallel walk slots with the pending-fetch table, the tree-failed state, and overflow re-encryption. Counter mode therefore runs over footprints whose counter blocks and tree nodes fit the metadata cache.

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
- Metadata engine: counter lookups answered in 5 cycles on a hit with the line's stored tag, minor increments answered in 2 cycles, walks that create pristine blocks and nodes on chip or fetch every missing level at once and verify them top-down against the root (one walk at a time), tag-line fetches and strobed write-backs that stay visible until their B, tree initialization with a new epoch, fault events and miss counters, with its own testbench.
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
| Bypass read latency, last memory beat to last response beat | 7 cycles | 10 cycles | `make perf` |
| XTS read latency, last memory beat to last response beat (target at most 16) | 13 cycles | 13 cycles | `make perf` |
| XTS write entry lifetime, reservation to free, mean in the write stream | 76.5 cycles | 118.7 cycles, channel-bound | `make perf` |
| Counter-mode read latency with a metadata hit, last memory beat to last response beat (target at most 8) | 7 cycles | 10 cycles, target missed | `make perf` |
| Counter-mode streaming reads, writes and even mix over the resident footprint, 20,000 lines each, % of bypass (target 90%) | not measured: the run passed the runner's 600 s wall-clock limit on a loaded machine | 56.3%, 37.5% and 47.2%, target missed | `make perf` |
| Standard-cell area after synthesis, ASAP7 slow corner, before the GHASH unit and the metadata engine joined the top | 143,457 µm² including macros (Yosys total; the per-unit report was not read) | 59,725 µm², 41 macros (5,611 µm²) | `make synth` |
| Worst setup slack at 2222 ps after synthesis, and after OpenROAD's repair_design, same tree (target 0) | −2,241.2 ps and −1,920.6 ps, target missed | −83.5 ps and +340.6 ps | `make synth` |
| Masked derivation unit and its DRBG, share of the standard-cell area (target below 15% of the small build) | not read | 4.8% | `make synth` |
| GHASH unit alone after synthesis, 2222 ps | +1,279 ps, 19,388 µm² | +1,475 ps, 4,900 µm² | `make synth-ghash` |
| AES stage (two rounds and key path, both directions), ASAP7 slow corner, 2222 ps clock, after synthesis | +605 ps worst slack, 3,798 µm² | same stage | `make synth-aes-stage` |
| Masked derivation, 2-block and 4-block job | 510 and 958 cycles | 510 and 958 cycles | `make test-mdu` |
| Masked derivation unit, Yosys generic cells (not a standard-cell area) | 29,207 | 19,076 | `make cells-mdu` |
| Randomness startup and first seed at the reset settings | 2,048 samples | 1,536 samples | `make test-rng` |

The bandwidth and latency figures are taken against the testbench's DRAM model with 100 ns latency and the channel bandwidth of the build. The bypass, XTS and counter-mode rows come from one `make perf` run on the merged tree. Read latency is absolute, measured on single reads that meet no other traffic. The write lifetime is broken down step by step in `doc/test_plan.rst`. The area per unit and the failing paths are in `doc/synthesis.rst`. The synthesis figures are taken before placement and without wiring, on the tree before the GHASH unit, the metadata cache and the metadata engine were instantiated in `cie_top`, so they do not include those units. The repair step resizes cells for slew and capacitance and inserts no buffers.

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, Verible (`verible-verilog-format`), Python 3 with `venv`, and the OpenSSL headers (Debian package `libssl-dev`). `make synth` also needs OpenSTA and the OpenROAD flow's ASAP7 platform (`FLOW_HOME`). `.ci/run` installs the Debian packages and runs the same targets as CI.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds and on each unit with a testbench of its own; every waiver in `rtl/lint/waivers.vlt` or inline states its reason; and a check that every RTL and testbench file matches `verible-verilog-format` with the flags in `rtl/lint/verible_format.flags` |
| `make format` | formats every RTL and testbench file in place |
| `make elab` | Yosys reads each build and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | the reference model self-test and vector cross-check, the AES pipeline, randomness unit, masked derivation unit, GHASH unit, metadata cache, metadata engine, page-key cache and register file testbenches, and every top-level test on both builds |
| `make perf` | the bandwidth and latency measurements above; it fails while a target is missed |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `make test-one BUILD=large TEST=bypass_incr` | one top-level test |
| `make synth` | synthesis and timing of both builds on ASAP7 at 2222 ps, then OpenROAD's repair_design and timing again, with area per unit and the masked-unit ratio (outside CI; about 90 minutes for the large build and 40 for the small one on a shared machine); `make synth-large` and `make synth-small` run one |
| `make test-ram` | the RAM wrappers' macro tiling against their flop model (run by `make synth`) |
| `make synth-aes-stage`, `make synth-ghash` | synthesis and timing of one AES stage or of the GHASH unit with the OpenROAD flow (outside CI) |
| `make model` | the Murphi models (outside CI; needs the Debian package `rumur`) |

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test` and `make mutants`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file; `cie_large.f` and `cie_small.f` list each build, `cie_checkers.f` the bound checker modules, and `cie_aes.f`, `cie_rng.f`, `cie_mdu.f`, `cie_ghash.f`, `cie_mdc.f`, `cie_mde.f` and `cie_pkc.f` the units that are also linted and tested on their own |
| `dv/` | top-level testbench (`tb`), C reference model (`model`), unit testbenches (`aes`, `rng`, `mdu`, `ghash`, `mdc`, `mde`, `pkc`, `regs`, `trk` for the tracker, and `ram` for the macro tiling), metadata protocol models (`murphi`), mutant table and scripts (`mutants`), test inputs (`tests/cases`) |
| `doc/` | interface specification, design review, metadata protocol, metadata cache, synthesis, test plan |
| `syn/` | elaboration check, whole-design synthesis and timing, AES stage synthesis scripts, macro models |
| `sw/` | C register header |

## Known issues

- Not built yet: the write-back of dirty counter blocks and tree nodes (the eviction buffer, write-back chains and parent updates), parallel walk slots with the pending-fetch table (walks run one at a time), the tree-failed state (fault type 7), and overflow re-encryption. Because nothing is written back, the root and parent slots stay zero, and a counter lookup that would need a dirty counter block or node evicted is answered SLVERR without a fault entry, so counter mode runs only over footprints whose counter blocks and tree nodes fit the metadata cache. A counter-mode write at minor 127 is answered SLVERR without a memory write instead of starting a re-encryption job, and CNT_OVERFLOWS stays zero.
- Known failing tests, run by `make test` and reported as known failures (`dv/tests/cases/known_failures.txt`), on both builds unless named:
  - `ctr_same_line_rewrite`: overflow re-encryption is not built.
  - `ctr_random_mixed`, large build, seed tanzanite: a partial counter-mode write reaches memory without the read that the model expects first. Not yet diagnosed; the same test passes with seed cordierite and on the small build.
- The tracker's own testbench (`make test-trk`, 12 tests a build against OpenSSL with a behavioural metadata engine and page-key cache) passes but is not part of `make test`.
- The Murphi counterexamples (`dv/tests/cases/murphi_*.txt`) are not yet directed top-level tests, and the review's planned metadata tests (walk_vs_sibling_eviction, writeback_stress_scattered, tree_flip_under_writeback and the others in `doc/test_plan.rst`) are not written, because they need the write-back side.
- The page-key cache's data bank holds K beside the H powers for a counter-mode entry (896 bits per entry instead of 640), because the tracker keys its data-lane keystream ops from the data-bank read. The architecture reads K once from the issue bank for both the keystream and E(J0).
- A counter-mode write looks up its counter like a read, which returns the line's stored tag and may fetch its tag line, unless its write data is already complete and covers the whole line when the lookup is sent.
- Counter-mode targets missed (`make perf`): the small build's read latency is 10 cycles against 8, because it hashes one block per cycle after each beat lands and its four beats leave only after the tag result; the small build's streaming bandwidth is 56.3% (reads), 37.5% (writes) and 47.2% (mix) of bypass against 90%, with reads at exactly one line per 8 cycles, which points at a serialized step not yet found; the large build's bandwidth run did not finish within the runner's wall-clock limit and has no figure. `make perf` fails on these.
- `make synth` misses 2222 ps on the large build: −1,920.6 ps after repair, in the key store's share RAM port (LOAD and refresh state through one port mux into the address, enable and data pins of 36 macros) and −1,120 ps in the page-key cache's pin counters (measured before the cache registered its pin updates). The small build meets 2222 ps after repair (+340.6 ps). Neither build has been synthesized with the GHASH unit, the metadata cache and the metadata engine instantiated, and the page-key cache's wider data bank is not in those figures.
- The masked derivation unit has had no leakage (TVLA) run and no formal masking check, and its DOM-dep multipliers open the blinded operand (a fresh random value) inside the S-box, as that gadget does.
- One mutant survives its test and is not yet proved equivalent: M42 runs a pin-count loop of the page-key cache one index past its last entry, and eqy proved 4,080 of its 4,081 partitions earlier, the one holding `pkc_ks_slot_pinned_o` not finishing in 20 minutes. It is listed in `dv/mutants/known_survivors.txt`, reported by `make mutants` and not counted as killed, proved or waived. Two rows (M03, M33) are waived with their reasons in the table, and three (M07, M23, M48) are proved equivalent by eqy, M07 and M48 with a sequential proof. Nine rows left the table because later work removed their lines (M01, M13, M20, M26, M30, the tracker allocation's M10, the key store's M39, and the metadata cache's M50 and M52). The new units (metadata engine, page-key cache counter-mode path, tracker counter-mode path, fault log and counters) have no mutant rows yet.
- The metadata cache's slice-read ready depends combinationally on an update request in the same cycle, a tag fill that finds every way of its set blocked is dropped and its waiters must look up again, and its update merge (about 55 gate levels in a generic mapping) has not been timed at the top.
- With one burst already in the front end's address queue, only one address channel is open, chosen from the previous cycle's valids, so a request on the other channel can wait one cycle.
- Not run yet: coverage, formal proofs, `make pnr`, the gate-level run from X, and the TVLA leakage check. The cover points of `doc/test_plan.rst` are listed but not measured.
- The specification leaves open questions raised by the tests, among them how soon a fault entry must be visible after its response, whether a flipped tag in DRAM must be caught while its tag line is held on chip, and how software learns that a re-encryption job has ended. The tests take the readings stated in `doc/test_plan.rst`.
- Verible's parameter-name rule asks for CamelCase, which the house style does not use, so Verible lint is not part of `make lint` (its formatter is).
