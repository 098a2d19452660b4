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
                 +------------------------------------ cie_top ------------------------------------+
 LLC  AXI4  ---->| AXI front end --> region lookup --> transaction tracker ------------> memory port |----> memory
 slave           | split bursts,     policy, key ID   order per ID, hazards,           AXI4 master  |      AXI4
                 | W gather, R, B    fault checks     line and tweak buffers                        |      master
                 |                                      |  ^ data lanes   | key lookup              |
                 |                                      v  |              v                         |
                 |                              AES pipeline <-- side --> page-key cache            |
                 |                              (7 stages)       lane     (XTS pair per key ID)     |
                 |                                                          | derivations           |
                 |                                                          v                       |
 APB4  --------->| register file -----------------------------------> key store <--> masked        |
 interrupt <-----|      ^ status, settings                             (shares)      derivation    |
 entropy bit --->| randomness unit (health tests, Trivium DRBG) --- masks -----------> unit (DOM)  |
                 +---------------------------------------------------------------------------------+
```

## Status

This release carries bypass and XTS lines through the real top level. Software loads a key into a key ID as two shares, the key store activates it through the masked derivation unit, the page-key cache derives the XTS key pair once per key ID, and the tracker encrypts and decrypts lines on the AES pipeline. Counter mode with tags and the counter tree is specified but not yet carried through the top level: the tree never becomes ready, so every counter-mode line is answered SLVERR with no memory access, as the specification requires while the tree is not initialized. The GHASH unit and the metadata cache arrays are built and tested on their own, and the reference model already predicts and checks counter mode, for the top-level work that joins them.

Built and tested:

- AXI front end: INCR and WRAP bursts of every length, narrow sizes, partial strobes, FIXED and other error bursts answered SLVERR on every beat, exclusive accesses answered OKAY, write data gathered per line, R and B in per-ID order. AWREADY and ARREADY come from registered state only: both are open while the address queue is empty, and an AR and AW taken in one cycle are ordered AW first.
- Transaction tracker: 64 or 24 entries, per-ID order links with no head-of-line blocking across IDs, the same-line hazard rules, line and tweak buffers behind RAM wrappers, the bypass path and the XTS path (tweak on the side lane, decryption on arrival, partial writes by read-modify-write, zeroize outcomes). Plain read beats land in the output buffer in the cycle they arrive, beside the AES results through a short skid, and XTS responses stream as their blocks land. An XTS write starts its tweak on the key answer, requests memory as its encryption is picked and sends each W beat as its ciphertext lands.
- Region lookup (64 or 16 regions, default policy, metadata areas, protected window) and the APB register file with the region refusal rule, the capability, key, health and interrupt registers.
- Memory port: full-line AXI4 accesses with tracker-indexed IDs, RREADY and BREADY held high, read data interleaved across IDs, memory errors returned as SLVERR.
- AES pipeline: AES-256 encryption and decryption on 4 or 1 data lanes plus a side lane, on-the-fly key expansion in both directions, 8 cycles from issue to result, with its own testbench.
- Randomness unit: the raw bit through a synchronizer, the SP 800-90B repetition count and adaptive proportion tests with register cutoffs, the 1,024-sample startup test, a seed pool, one or two Trivium instances (64 or 128 bits per cycle), reseeding and the sticky alarm, with its own testbench.
- Masked derivation unit: byte-serial AES-256 with 3 shares (large build) or 2 (small build) under domain-oriented masking, a four-stage tower-field S-box with DOM-dep multipliers, a masked key schedule, activation results kept as shares and derivation results recombined in one place, with its own testbench.
- Key store: two-share loading, activation of the XTS working key, working keys kept as d + 1 shares in one RAM per share, background share refresh, zeroize with generations under traffic, during an activation and during an XTS pair derivation.
- Page-key cache: 128 or 48 entries tagged by slot, domain, object, epoch and generation, pins, replacement among unpinned entries, the XTS pair install through the side lane, and the key-wait limit, which no committed test reaches yet.
- GHASH unit, on its own until counter mode joins the top: four 128 x 128 multipliers (large build) or one (small build), partial products summed before one reduction, two pipeline stages, a data port that is never refused and a side port for metadata tags and the H-power precompute, with its own testbench against OpenSSL GCM and a bitwise reference.
- Metadata cache arrays, on their own until the metadata engine joins the top: the counter-and-node array and the tag-line array, 4-way, each sliced into eight 64-bit RAMs, with slice forwarding, eviction stall, fill bypass, per-tag valid and dirty bits, and the tag write-back hold, with their own testbench (`doc/metadata_cache.rst`).
- Reference model: counter-mode lines, tags, the tree layout and tags, overflow, tree state and the error table at the ports, a DRAM metadata image verifier, and a nonce set, cross-checked against Python's `cryptography` package. No counter-mode RTL runs against it yet.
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
| Standard-cell area after synthesis, ASAP7 slow corner | 127,516 µm², 123 macros (13,681 µm²) | 59,211 µm², 41 macros (5,611 µm²) | `make synth` |
| Worst setup slack at 2222 ps before placement (target 0) | −6,533 ps, target missed | −229 ps, target missed | `make synth` |
| Masked derivation unit and its DRBG, share of the standard-cell area (target below 15% of the small build) | 3.5% | 4.8% | `make synth` |
| GHASH unit alone after synthesis, 2222 ps | +1,279 ps, 19,388 µm² | +1,475 ps, 4,900 µm² | `make synth-ghash` |
| AES stage (two rounds and key path, both directions), ASAP7 slow corner, 2222 ps clock, after synthesis | +605 ps worst slack, 3,798 µm² | same stage | `make synth-aes-stage` |
| Masked derivation, 2-block and 4-block job | 510 and 958 cycles | 510 and 958 cycles | `make test-mdu` |
| Masked derivation unit, Yosys generic cells (not a standard-cell area) | 29,207 | 19,076 | `make cells-mdu` |
| Randomness startup and first seed at the reset settings | 2,048 samples | 1,536 samples | `make test-rng` |

The bandwidth and latency figures are taken against the testbench's DRAM model with 100 ns latency and the channel bandwidth of the build. Read latency is absolute, measured on single reads that meet no other traffic. The write lifetime is broken down step by step in `doc/test_plan.rst`. The area per unit and the failing paths are in `doc/synthesis.rst`. The synthesis figures are taken before placement, without buffering of high-fanout nets and without wiring.

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, Verible (`verible-verilog-format`), Python 3 with `venv`, and the OpenSSL headers (Debian package `libssl-dev`). `make synth` also needs OpenSTA and the OpenROAD flow's ASAP7 platform (`FLOW_HOME`). `.ci/run` installs the Debian packages and runs the same targets as CI.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds and on each unit with a testbench of its own; every waiver in `rtl/lint/waivers.vlt` or inline states its reason; and a check that every RTL and testbench file matches `verible-verilog-format` with the flags in `rtl/lint/verible_format.flags` |
| `make format` | formats every RTL and testbench file in place |
| `make elab` | Yosys reads each build and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | the reference model self-test and vector cross-check, the AES pipeline, randomness unit, masked derivation unit, GHASH unit and metadata cache testbenches, and every top-level test on both builds |
| `make perf` | the bandwidth and latency measurements above; it fails while a target is missed |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `make test-one BUILD=large TEST=bypass_incr` | one top-level test |
| `make synth` | synthesis and timing of both builds on ASAP7 at 2222 ps with area per unit and the masked-unit ratio (outside CI; about 45 minutes for the large build and 17 for the small one); `make synth-large` and `make synth-small` run one |
| `make test-ram` | the RAM wrappers' macro tiling against their flop model (run by `make synth`) |
| `make synth-aes-stage`, `make synth-ghash` | synthesis and timing of one AES stage or of the GHASH unit with the OpenROAD flow (outside CI) |
| `make model` | the Murphi models (outside CI; needs the Debian package `rumur`) |

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test` and `make mutants`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file; `cie_large.f` and `cie_small.f` list each build, `cie_checkers.f` the bound checker modules, and `cie_aes.f`, `cie_rng.f`, `cie_mdu.f`, `cie_ghash.f` and `cie_mdc.f` the units that are also linted and tested on their own |
| `dv/` | top-level testbench (`tb`), C reference model (`model`), unit testbenches (`aes`, `rng`, `mdu`, `ghash`, `mdc`, and `ram` for the macro tiling), metadata protocol models (`murphi`), mutant table and scripts (`mutants`), test inputs (`tests/cases`) |
| `doc/` | interface specification, design review, metadata protocol, metadata cache, synthesis, test plan |
| `syn/` | elaboration check, whole-design synthesis and timing, AES stage synthesis scripts, macro models |
| `sw/` | C register header |

## Known issues

- Not built at the top level yet: counter mode with tags, the page-key cache's counter-mode entries, the metadata engine with its eviction buffer and pending-fetch table, the counter tree and tree initialization, overflow re-encryption, the fault log, traffic counters and lockdown. Their registers read zero, and every counter-mode line gets SLVERR. The GHASH unit and the metadata cache arrays are tested on their own only.
- `make synth` misses 2222 ps on both builds, and no path has been fixed in the RTL yet. The small build fails by 229 ps on two groups (an APB input fanned out to the address pins of all 24 key-share macros, and the AXI front end's write-run queue count into the tracker's allocation). The large build fails by up to 6,533 ps on at least 5,000 endpoints, led by the tracker's memory write queue count, the memory port's R input, the front end into the tracker's allocation and region lookup, the key store's macro addresses and the page-key cache's pin counters. The paths are listed in `doc/synthesis.rst`.
- Known failing test: `tree_slot_zeroize_starts_init` (both builds) fails because tree initialization is not built. It runs in `make test` and is reported as a known failure (`dv/tests/cases/known_failures.txt`).
- The key-wait limit is not reached by any test: with XTS alone a key ID needs one derivation, and `health_alarm` finds the key derived before the alarm. A request waiting for a key through an alarm is therefore not tested at the top level.
- The page-key cache withdraws the XTS pair of a slot on every generation change. A lookup waiting for that pair then gets SLVERR. Today only a zeroize changes a generation, so this matches the specification; once tree initialization exists, XTS lookups caught by it would fail, which the specification does not allow.
- The tree epoch is not visible at any port, so the reference model must be given it by the testbench after every tree initialization (`cie_dpi_tree_epoch`), and no testbench code does that yet. The model leaves some counter-mode outcomes open: after a metadata error until the next tree initialization, and after a LOAD into a tree key slot that already holds a key.
- The masked derivation unit has had no leakage (TVLA) run and no formal masking check, and its DOM-dep multipliers open the blinded operand (a fresh random value) inside the S-box, as that gadget does.
- Two mutants survive their tests and are not yet proved equivalent. M42 runs a pin-count loop of the page-key cache one index past its last entry: eqy proved 4,080 of its 4,081 partitions, and the one holding `pkc_ks_slot_pinned_o` did not finish in 20 minutes. M07 changes the reset value of the front end's alternation flag, which is never read before the first accepted request overwrites it now that both address channels open on an empty queue: eqy compares the flag as a register, so a sequential proof is still owed. Both are listed in `dv/mutants/known_survivors.txt`, reported by `make mutants` and not counted as killed, proved or waived. Two other rows (M03, M33) are waived with their reasons in the table, and one (M23) is proved equivalent by eqy. Five rows (M01, M13, M20, M26, M30) left the table earlier because the XTS work changed their lines.
- The metadata cache's slice-read ready depends combinationally on an update request in the same cycle, a tag fill that finds every way of its set blocked is dropped and its waiters must look up again, invalidate-all does not clear the tag-line array, and its update merge (about 55 gate levels in a generic mapping) has not been timed.
- With one burst already in the front end's address queue, only one address channel is open, chosen from the previous cycle's valids, so a request on the other channel can wait one cycle.
- Not run yet: coverage, formal proofs, `make pnr`, the gate-level run from X, and the TVLA leakage check. The cover points of `doc/test_plan.rst` are listed but not measured.
- Of the six cases of the second plan review (`doc/design_review.rst`), the three-share working keys and the XTS working key without the tree epoch are built; the other four concern counter mode and tree initialization, which are not built. Their rules are in the specification and their tests in the test plan.
- Verible's parameter-name rule asks for CamelCase, which the house style does not use, so Verible lint is not part of `make lint` (its formatter is).
