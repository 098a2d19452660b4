# Metadata cache

The metadata cache holds the counter-mode metadata that the metadata engine works on: verified counter blocks and tree nodes in the counter-and-node array (`cie_mdc_lines`), and data tags in the tag-line array (`cie_mdc_tags`). `cie_mdc` contains both. Both arrays keep their 64-byte lines in eight 64-bit `cie_ram_1r1w` slices, one read and one write per slice and cycle, and keep tags, valid, dirty and hold bits in flops, so a lookup compares the four ways of one set in one cycle.

| | Large build | Small build |
|---|---|---|
| Counter-and-node lines (`MDC_LINES`) | 256, 64 sets of 4 ways | 64, 16 sets of 4 ways |
| Tag lines (`TAG_LINES`) | 256, 64 sets of 4 ways | 64, 16 sets of 4 ways |
| Resident tag footprint it must hold | 128 lines (16 pages) | 32 lines (4 pages) |
| Tag hold entries | 4 | 4 |
| Tag fetch slots | 8 | 4 |
| RAM bits, both arrays | 262,144 | 65,536 |

## Counter-and-node array

A line is named by a key (`meta_key_t`): a counter block by its window page, or a node by its line in the tree area. The low key bits select the set. A lookup that hits returns a line handle (set and way), and you pass that handle with the key to every later update and read, which check the pair again in their first cycle.

### Ports

| Port | Timing | Notes |
|---|---|---|
| Lookup | answer 1 cycle after the request, always accepted | `HIT` with the handle, `MISS`, or `BUSY` while a fill of the key or an eviction of its line runs; a lookup with `hold` set pins a hit line |
| Release | takes effect at the next edge | unpins a held line |
| Update | answer 2 cycles after the request; `ready` is low only in eviction read and install cycles | writes or increments a field of 1 to 64 bits at any bit offset, touching at most two slices; answers `DONE` or `OVERFLOW` with the old field, or `GONE` without a write |
| Read | data 1 cycle after the read; `ready` is low when an update or eviction read needs a requested slice at another line | returns the requested slices and whether the line still held the key |
| Fill | visible to lookups 2 cycles after acceptance when a free or clean way exists, later behind a dirty victim | the line is written whole, clean or dirty as requested |
| Eviction | valid 3 cycles after the victim choice, held until taken | key and 64 bytes of a dirty victim; the fill installs in the cycle after the handoff |
| Invalidate | one cycle | clears every line, hold, fill and pending eviction |

`read ready` depends combinationally on the update request of the same cycle.

### Ordering rules

An update reads its slices in its first cycle and writes them in the second. A write in one cycle is forwarded into every read of the same slice and line issued in that cycle, and a read one cycle later finds it in the RAM, so increments in consecutive cycles never overwrite each other (RULE_SLICE_FORWARD). The victim choice skips held lines and lines with an update in either stage (RULE_EVICT_STALL), and a line being evicted answers updates with `GONE` (RULE_SEALED_CHECK). A lookup in the install cycle of its key hits, and one between fill acceptance and install answers `BUSY`, never `MISS` (RULE_FILL_BYPASS).

## Tag-line array

A tag line is named by its window page and the upper three bits of the line index. Each of its eight tags has a valid and a dirty bit, and each tag is one slice, so a tag write is a single slice write with no read.

### Ports

| Port | Timing | Notes |
|---|---|---|
| Tag write | written 1 cycle after acceptance if the line is present or a free or clean way exists; 2 more cycles when a dirty line must move to the hold | allocates the line without a fetch and sets the tag valid and dirty |
| Tag lookup | answer 1 cycle after the request; `ready` is low in eviction read cycles | `HIT` with the tag, `MISS` (a fetch was started in `slot`), `PENDING` (join the fetch in `slot`), or `BUSY` (try again) |
| Tag fill | merged or installed 1 cycle after acceptance, 2 more cycles when a dirty line must move to the hold | tags valid on chip are kept; a fill that finds no way is dropped and its waiters look up again |
| Write-back | held until taken | key, 64 bytes and a strobe per dirty tag from a hold entry |
| Acknowledge | frees the hold entry at the next edge | give the `entry` of the write-back |

A write and a fill wait in separate registers, and the fill goes first, so a write that waits for a way in its set never holds up the fills that free it.

### Hold and fetch rules

An evicted dirty tag line moves to the hold and serves lookups until memory acknowledges its write. A lookup of a tag that the held copy does not have answers `BUSY`, so the line is not fetched while its write is outstanding, and a line whose older copy is in the hold is not evicted a second time (RULE_TAG_HOLD). A dirty line with a fetch outstanding is not evicted, so no write-back of a line is issued while a fetch of it is outstanding, and the fill merges into the on-chip copy (RULE_TAG_FETCH_ORDER).

## Testbench

`make test-mdc` builds `dv/mdc/cie_mdc_tb.sv` for both builds and runs it under every seed in `dv/tests/cases/mdc_seeds.txt`. The bench keeps its own model of the lines on chip, the newest value of every tag and the memory copy, and checks every answer against it. Directed tests name the rule they check. Add `+trace` to a run to print every request and answer.

## Limits

- Neither array has been through synthesis with the ASAP7 library, so the 450 MHz target is not shown. The deepest path is the update merge in the second update cycle (slice select, field extract, increment, field insert), 55 two-input gate levels in a Yosys generic mapping with the RAMs cut out.
- Invalidate-all clears the counter-and-node array only. The tag-line array and its hold keep their contents across a tree initialization.
- A tag fill that finds every way of its set pinned by fetches or held copies is dropped, and its waiters must look up again.
