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

This release carries bypass and XTS lines through the real top level. Software loads a key into a key ID as two shares, the key store activates it through the masked derivation unit, the page-key cache derives the XTS key pair once per key ID, and the tracker encrypts and decrypts lines on the AES pipeline. Counter mode with tags and the counter tree is specified but not built: the tree never becomes ready, so every counter-mode line is answered SLVERR with no memory access, as the specification requires while the tree is not initialized.

Built and tested:

- AXI front end: INCR and WRAP bursts of every length, narrow sizes, partial strobes, FIXED and other error bursts answered SLVERR on every beat, exclusive accesses answered OKAY, write data gathered per line, R and B in per-ID order.
- Transaction tracker: 64 or 24 entries, per-ID order links with no head-of-line blocking across IDs, the same-line hazard rules, line and tweak buffers behind RAM wrappers, the bypass path and the XTS path (tweak on the side lane, decryption on arrival, encryption once write data is complete, partial writes by read-modify-write, zeroize outcomes).
- Region lookup (64 or 16 regions, default policy, metadata areas, protected window) and the APB register file with the region refusal rule, the capability, key, health and interrupt registers.
- Memory port: full-line AXI4 accesses with tracker-indexed IDs, RREADY and BREADY held high, read data interleaved across IDs, memory errors returned as SLVERR.
- AES pipeline: AES-256 encryption and decryption on 4 or 1 data lanes plus a side lane, on-the-fly key expansion in both directions, 8 cycles from issue to result, with its own testbench.
- Randomness unit: the raw bit through a synchronizer, the SP 800-90B repetition count and adaptive proportion tests with register cutoffs, the 1,024-sample startup test, a seed pool, one or two Trivium instances (64 or 128 bits per cycle), reseeding and the sticky alarm, with its own testbench.
- Masked derivation unit: byte-serial AES-256 with 3 shares (large build) or 2 (small build) under domain-oriented masking, a four-stage tower-field S-box with DOM-dep multipliers, a masked key schedule, activation results kept as shares and derivation results recombined in one place, with its own testbench.
- Key store: two-share loading, activation of the XTS working key, working keys kept as d + 1 shares in one RAM per share, background share refresh, zeroize with generations under traffic.
- Page-key cache: 128 or 48 entries tagged by slot, domain, object, epoch and generation, pins, replacement among unpinned entries, the XTS pair install through the side lane, and the key-wait limit, which no committed test reaches yet.
- Murphi models of the metadata protocol and the counter pipeline (`dv/murphi`, `make model`), described in `doc/metadata_protocol.rst`. Their sixteen counterexamples are kept as directed test cases for counter mode.

## Measured results

| Figure | Large build | Small build | Measured by |
|---|---|---|---|
| Bypass streaming reads, 20,000 lines | 25.52 GB/s, 99.7% of the channel | 6.39 GB/s, 99.9% | `make perf` |
| Bypass streaming writes, 20,000 lines | 25.53 GB/s, 99.7% | 6.40 GB/s, 99.9% | `make perf` |
| Bypass even mix, 20,000 lines | 25.53 GB/s, 99.7% | 6.40 GB/s, 99.9% | `make perf` |
| XTS streaming reads, 20,000 distinct lines, % of bypass (target 90%) | 95.9% | 98.9% | `make perf` |
| XTS streaming writes, 20,000 distinct lines, % of bypass (target 90%) | 83.7%, target missed | 100.0% | `make perf` |
| XTS even mix, 20,000 distinct lines, % of bypass (target 90%) | 90.5% | 100.0% | `make perf` |
| Bypass read latency, last memory beat to last response beat | 16 cycles | 19 cycles | `make perf` |
| XTS read latency added over bypass (target at most 16) | 0 cycles | 0 cycles | `make perf` |
| AES stage (two rounds and key path, both directions), ASAP7 slow corner, 2222 ps clock, after synthesis | +605 ps worst slack, 3,798 µm² | same stage | `make synth-aes-stage` |
| Masked derivation, 2-block and 4-block job | 510 and 958 cycles | 510 and 958 cycles | `make test-mdu` |
| Masked derivation unit, Yosys generic cells (not a standard-cell area) | 29,207 | 19,076 | `make cells-mdu` |
| Randomness startup and first seed at the reset settings | 2,048 samples | 1,536 samples | `make test-rng` |

The bandwidth figures are taken against the testbench's DRAM model with 100 ns latency and the channel bandwidth of the build. Bypass read data passes through the same fixed delay as decrypted XTS data, so that one write port serves the output line buffer, which is why XTS adds no latency over bypass. The stage timing is a post-synthesis figure without placement or wiring. `make perf` exits with an error while the XTS write target is missed.

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with `venv`, and the OpenSSL headers (Debian package `libssl-dev`). `.ci/run` installs the Debian packages and runs the same targets as CI.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds and on the AES pipeline, randomness unit and masked derivation unit; every waiver in `rtl/lint/waivers.vlt` or inline states its reason |
| `make elab` | Yosys reads each build and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | the reference model self-test and vector cross-check, the AES pipeline, randomness unit and masked derivation unit testbenches, and every top-level test on both builds |
| `make perf` | the bandwidth and latency measurements above; it fails while a target is missed |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `make test-one BUILD=large TEST=bypass_incr` | one top-level test |
| `make synth-aes-stage` | synthesis and timing of one AES stage with the OpenROAD flow (outside CI) |
| `make model` | the Murphi models (outside CI; needs the Debian package `rumur`) |

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test` and `make mutants`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file; `cie_large.f` and `cie_small.f` list each build, `cie_checkers.f` the bound checker modules, and `cie_aes.f`, `cie_rng.f` and `cie_mdu.f` the units that are also linted and tested on their own |
| `dv/` | top-level testbench (`tb`), C reference model (`model`), unit testbenches (`aes`, `rng`, `mdu`), metadata protocol models (`murphi`), mutant table and scripts (`mutants`), test inputs (`tests/cases`) |
| `doc/` | interface specification, design review, metadata protocol, test plan |
| `syn/` | elaboration check and AES stage synthesis scripts |
| `sw/` | C register header |

## Known issues

- Not built yet: counter mode with tags and the counter tree, tree initialization, GHASH unit, metadata engine and cache, fault log, traffic counters, lockdown. Their registers read zero, and every counter-mode line gets SLVERR.
- XTS streaming writes on the large build reach 83.7% of bypass bandwidth (`make perf`), below the 90% target, after two attempts. A write needs its key answer, its tweak (8 cycles) and its encryption (8 cycles) before memory is written, and 64 trackers do not cover that occupancy at the channel rate. Reads (95.9%) and the even mix (90.5%) meet the target.
- Bypass read latency rose from 7 to 16 cycles (large) and from 10 to 19 (small) when XTS joined, because bypass read data now takes the same fixed delay as decrypted data into the output line buffer.
- Known failing test: `tree_slot_zeroize_starts_init` (both builds) fails because tree initialization is not built. It runs in `make test` and is reported as a known failure (`dv/tests/cases/known_failures.txt`).
- The key-wait limit is not reached by any test: with XTS alone a key ID needs one derivation, and `health_alarm` finds the key derived before the alarm. A request waiting for a key through an alarm is therefore not tested at the top level.
- Zeroize during a derivation and during an activation is tested in the masked derivation unit's own testbench only; the top-level tests zeroize under XTS traffic.
- The page-key cache withdraws the XTS pair of a slot on every generation change. A lookup waiting for that pair then gets SLVERR. Today only a zeroize changes a generation, so this matches the specification; once tree initialization exists, XTS lookups caught by it would fail, which the specification does not allow.
- The masked derivation unit has had no leakage (TVLA) run and no formal masking check, and its DOM-dep multipliers open the blinded operand (a fresh random value) inside the S-box, as that gadget does.
- Mutants: the first draw covered the front end, tracker, region lookup, register file, memory port and AES pipeline, and a second draw the randomness and masked derivation units. No rows are drawn yet for the key store, the page-key cache and the tracker's XTS path. Five rows (M01, M13, M20, M26, M30) left the table because the XTS work changed their lines. Two rows (M03, M33) are waived with their reasons in the table, and one (M23) is proved equivalent by eqy.
- Only the AES stage has been timed. Not run yet: coverage, formal proofs, `make synth` per unit, `make pnr`, the gate-level run from X, and the TVLA leakage check.
- The cover points of `doc/test_plan.rst` are listed but not measured.
- Of the six cases of the second plan review (`doc/design_review.rst`), the three-share working keys and the XTS working key without the tree epoch are built; the other four concern counter mode and tree initialization, which are not built. Their rules are in the specification and their tests in the test plan.
- AWREADY and ARREADY depend combinationally on the other channel's valid through the round-robin choice, so the LLC port needs an input-to-output delay budget.
- The AES pipeline's issue register carries the first AddRoundKey and the inverse affine step ahead of stage 1; that path has not been timed.
- Verible's parameter-name rule asks for CamelCase, which the house style does not use, so Verible lint is not part of `make lint`.
