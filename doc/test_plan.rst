=========
Test plan
=========

Caen-IME is verified at the top level against one transaction-level
reference model, and the hardest units also have testbenches of their own.
The model and every top-level test are written from the interface
specification and the top-level ports alone. Expected values come from the
model, from OpenSSL libcrypto or from Python's cryptography package, never
from the design.

Testbench
=========

The top-level testbench (``dv/tb``) places ``cie_top`` between an LLC
traffic model (AXI4 master) and a DRAM model (AXI4 slave), with an APB4
master on the control port. The DRAM model has a latency of 100 ns (45
cycles at 450 MHz) and the channel bandwidth of the build (25.6 GB/s or
6.4 GB/s) shared by reads and writes. It answers out of order and
interleaves read data across IDs, applies random backpressure on every
channel when a test asks for it, injects SLVERR and DECERR, and can flip a
stored bit, splice a line to another address and restore an earlier
snapshot of a set of lines.

The scoreboard (``dv/tb/cie_scoreboard.sv``) watches every port and calls
the C reference model (``dv/model``) over DPI. It checks exactly one
response per request, read data and response codes beat by beat, RLAST,
per-ID order, the shape, address, strobes and data of every memory access,
register reads, and the quiet ports during reset. The model keeps the set
of every (session key, nonce) pair and fails on a repeat, across resets too.

No register shows the tree epoch, so the scoreboard reads it from the
metadata engine's ``mde_ks_epoch_o`` port (byte j of the epoch in bits
8j + 7 to 8j) whenever a STATUS read shows the tree initialized and idle,
and hands it to the model. The probe is compiled only when ``rtl/mde``
exists. Without it the model cannot check counter-mode writes, and every
counter-mode test fails. Each counter-mode test ends by checking that the
model checked every counter-mode memory write and that the nonce set grew
by at least one pair per counter-mode write run.

Every test starts from random initial state (Verilator
``+verilator+rand+reset+2``) under a named seed from
``dv/tests/cases/tests.txt``, runs on both builds, and is stopped by a
cycle watchdog if it makes no progress. Bound checker modules in
``rtl/checkers`` add concurrent assertions on every handshake, FIFO and
unit invariant during every run.

Top-level tests
===============

Each test below runs on the large and the small build (``make test-top``).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - bypass_smoke
     - A few lines written and read back.
   * - reg_access
     - Capability and version values, reset values, PSLVERR for read-only,
       unmapped and misaligned offsets, key-ID limits, byte strobes, the
       region refusal rule, base alignment, the fault log, counter and
       interrupt registers (read-only refusals, zero reads of an empty log,
       IRQ_ENABLE width, writes of one to IRQ_STATUS and FAULT_POP on an
       idle engine), then traffic.
   * - bypass_incr
     - INCR bursts of 1 to 256 beats, aligned and unaligned.
   * - bypass_wrap
     - WRAP bursts of 2, 4, 8 and 16 beats at every size, starting mid-line,
       including a window that visits its first line twice.
   * - bypass_narrow
     - Narrow sizes with partial strobes, including strobes set on lanes
       outside the transfer.
   * - bypass_exclusive
     - Exclusive accesses answered OKAY.
   * - burst_errors
     - FIXED, reserved type, too wide, bad WRAP length and unaligned WRAP
       bursts answered SLVERR on every beat with no memory access, alone and
       mixed with good traffic.
   * - mem_errors
     - Memory SLVERR and DECERR on chosen lines, and the good lines of a
       failed burst still written.
   * - metadata_area
     - No memory access inside an enabled metadata area, normal access just
       outside it and after disabling it.
   * - keyless_lines
     - XTS, counter-mode and reserved-policy lines answered SLVERR with zero
       data and no memory access while no key can be loaded.
   * - random_traffic
     - Random bursts of every kind with backpressure on every channel and
       many IDs (two seeds).
   * - same_line_races
     - Reads and writes to a few lines in flight together, with the outcome
       fixed by acceptance order.
   * - id_order
     - Per-ID order with up to 256 IDs.
   * - reset_mid_traffic
     - Four resets during traffic, register values after each, traffic
       afterwards.
   * - first_cycle_access
     - AW, AR and an APB read presented in the first cycle after reset.
   * - random_init
     - Random traffic from three further initial states.
   * - dram_hooks
     - Flip, splice and replay of DRAM lines seen through bypass reads.
   * - tb_self_check
     - A corrupted read that both the testbench and the scoreboard must
       catch.
   * - region_lookup
     - Default policy XTS, counter mode and reserved with bypass regions:
       first and last page of a region, one page outside, overlapping
       regions decided by the lowest index, disabled regions, rewrites after
       disabling, random region tables under backpressure.
   * - key_cmd_refusals
     - KEY_CMD refusals (operations 0 and 3, slots above the tree slot, a
       tree key LOAD before the tree is ready, bytes without strobes) and
       accepted zeroizes, with the key registers unchanged.
   * - tree_slot_zeroize_starts_init
     - A tree slot zeroize starts a tree initialization that waits for its
       epoch while the DRBG is unseeded. LOAD and TREE_CMD are refused while
       it waits, and it ends with tree_ready once the DRBG is seeded, after
       which the tree key can be loaded.
   * - key_load
     - Share and command registers, completion shown on STATUS, KEY_STATUS,
       KEY_VALID and IRQ_STATUS bit 3, zeroize and reload.
   * - xts_smoke
     - Whole, narrow and partial XTS writes read back, with DRAM holding the
       expected ciphertext.
   * - xts_traffic
     - Eight keys mixed with bypass regions, backpressure, bursts across
       lines, same-line races (two seeds).
   * - xts_zeroize_under_load
     - Three rounds of zeroize under XTS traffic, then reload and read back.
   * - xts_zeroize_line_pair
     - Two whole-line XTS writes to one line, under two IDs or one, then a
       zeroize of their key ID swept from 0 to 23 cycles after the second AW
       over 48 rounds, with a reload and read-back of the line after each.
       From the two B responses the line must hold the younger write, the
       older write or its old ciphertext in DRAM, and the younger write must
       never complete while the older one gets SLVERR. The sweep must reach
       both a refused pair and a written pair.
   * - xts_reset
     - Reset under XTS traffic, a read in the first cycle after reset, keys
       loaded again and the XTS data read back.
   * - xts_fast_memory
     - The XTS traffic above against a memory with 3 cycles of latency, so
       that line data arrives before its tweak.
   * - health_alarm
     - A stuck entropy bit during a LOAD: the cached key keeps working, the
       LOAD waits until the alarm is cleared and the DRBG has reseeded.
   * - mixed_return_paths
     - 5,200 bursts of bypass reads, XTS reads and whole and partial XTS
       writes in flight together on 1,024 lines under four keys and up to
       256 IDs, with memory jitter, memory responses out of order across
       IDs, and R and B backpressure, then a read-back (two seeds). The run
       fails with fewer than 500 line runs of any kind, with fewer than 500
       cycles in which a memory W beat meets bypass and XTS read lines that
       arrived from memory within the last 16 cycles, or when the scoreboard
       has not taken exactly the R beats, memory W beats and responses of
       the traffic.
   * - xts_zeroize_during_activation
     - A key ID zeroized while its LOAD runs in the masked derivation unit
       (two rounds, reloading at once and after the aborted activation
       would have ended). Requests on it are refused while the LOAD runs,
       its status bits and the key command done interrupt are checked, and
       after a reload whole, partial and read accesses use the new key,
       checked against the ciphertext in DRAM.
   * - xts_zeroize_during_derivation
     - A key ID zeroized while its XTS pair is being derived, with 20
       requests waiting on it. Requests whose memory access has not started
       get SLVERR and writes leave DRAM unchanged, then a reload and
       accesses to the same pages under the new key (two rounds).
   * - ctr_smoke
     - Counter-mode bring-up (areas, startup, TREE_CMD, tree key, data key,
       region), whole-line writes read back, and DRAM holding the
       ciphertext of each line at counter (0, 1) and either its tag or its
       initial contents in the tag slot.
   * - ctr_streaming
     - Write and read streams, a second write stream and an even mix over
       the resident footprint (16 pages in the large build, 4 in the small
       build), with sampled lines checked in DRAM.
   * - ctr_random_mixed
     - 2,400 random bursts over two counter-mode keys, two XTS keys and a
       bypass region, with LLC and memory backpressure and memory jitter,
       then a read-back (two seeds). No clean read may be answered SLVERR
       and the fault log must stay empty.
   * - ctr_partial_writes, ctr_narrow_wrap
     - Random strobes, narrow and unaligned writes on written and
       never-written lines, narrow INCR bursts, WRAP bursts of every length
       and size, and a WRAP window that visits its first line twice.
   * - ctr_zero_counter_lines
     - Never-written lines read as zeros, a first write takes minor 1 and a
       partial first write merges into zeros.
   * - ctr_same_line_rewrite
     - One line written 130 times with reads between. The 128th write
       overflows the minor, so the line ends at counter (1, 2) and every
       other line of the page is re-encrypted at (1, 0), written lines and
       never-written ones alike.
   * - ctr_attack_data_flip, ctr_attack_splice, ctr_attack_replay
     - A flipped ciphertext bit, a line and its tag copied to another line,
       and an old ciphertext and tag put back after a newer write. The
       attacked line is answered SLVERR with zero data and logged as type
       1 with its address, ID and key slot, every other line reads clean,
       and a whole-line write repairs it.
   * - ctr_attack_tag_flip
     - A flipped tag bit. Because the engine may hold the tag line on chip,
       the flip is made once the tag is in DRAM and other lines are then
       written until the tag line is fetched again. A read is answered
       SLVERR exactly when its tag line was fetched after the flip, and the
       test fails if that never happens.
   * - ctr_lockdown
     - A tag mismatch on a key ID with LOCKDOWN_EN set locks it (KEY_LOCKED,
       IRQ_STATUS bit 4, KEY_VALID and KEY_CTR_VALID clear). Its requests
       are refused without memory access and a LOAD is refused until a
       zeroize clears the lock. The reloaded key reads the old lines.
   * - ctr_key_wait_alarm
     - Writes to pages without a session key during a health alarm reach
       the key-wait limit: SLVERR, no memory access, fault type 8. After the
       alarm is cleared and the DRBG reseeded, the same writes complete.
   * - ctr_tb_self_check
     - The testbench's own counter-mode expectations, fixed per channel in
       acceptance order, checked against 1,500 random bursts on bypass
       lines under backpressure, together with the response monitor and the
       DRAM tag hooks. It passes on today's design.

   * - fault_log_mem_errors
     - SLVERR and DECERR from memory on bypass and XTS reads, whole writes
       and partial writes, one at a time. Each gives one entry of type 6
       with the line address, AXI ID, key slot and write bit, the entries
       pop oldest first, and an empty log reads zero. IRQ_STATUS bit 1 is
       set by each entry and cleared by writing one, and ``ime_irq_o``
       follows IRQ_STATUS and IRQ_ENABLE.
   * - fault_log_overflow
     - Twenty faults one after another keep the sixteen oldest and count
       four lost, which stays after the pops until FAULT_POP bit 1 clears
       it. Then 24 faults in flight together keep 16 and lose 8. IRQ_STATUS
       bit 2 rises with the first lost entry.
   * - traffic_counters
     - Random bypass and XTS traffic under backpressure with error bursts,
       metadata-area, reserved-policy, counter-mode and keyless lines and
       memory errors (two seeds). Counters are read during the traffic
       against the model's bounds. At the end the six traffic counters are
       compared with the line runs the testbench counts, the metadata
       counters must read zero, and a reset clears them all.
   * - ctr_tree_refusal_counts
     - Counter-mode reads and writes refused because the tree is not
       initialized, because a TREE_CMD is held open by a counter-mode write
       whose memory B is held back, and because a counter block write-back
       answered SLVERR has failed the tree. Each run gets SLVERR without
       touching its data line, its tag line or its counter block, and counts
       in CNT_CTR_LINES, CNT_ERROR_LINES and its direction counter, as the
       testbench counts them from the requests. Runs on a key ID without
       KEY_CTR_VALID count the same way, a counter-mode line outside the
       window counts only in CNT_ERROR_LINES and its direction counter, and
       the held write completes with OKAY once its B is released.
   * - tree_init_control
     - TREE_CMD refusals (areas disabled, startup not done, a LOAD
       running), the first initialization from TREE_CMD and the base
       registers locked once the tree is ready. A tree slot zeroize during
       a health alarm then holds an initialization: LOAD and TREE_CMD are
       refused, KEY_CTR_VALID and the tree key valid bit clear, KEY_VALID
       stays, bypass traffic runs and queued XTS requests complete once the
       alarm is cleared. The XTS data reads back afterwards with the same
       ciphertext in DRAM (xts_across_tree_init).
   * - key_wait_xts_alarm
     - A health alarm raised within a few cycles of a LOAD's end, so that
       the new key's XTS pair is not derived. A read and a write on that
       key ID wait at least KEY_WAIT_LIMIT cycles, get SLVERR without a
       memory write and log two entries of type 8, while a cached key keeps
       working. After the alarm clear and reseed the key ID works.
   * - ctr_overflow_under_traffic
     - A line brought to minor 127, then its 128th write with reads and
       writes to the same page and to another page in flight under
       backpressure. The page moves to major 1, the triggering line ends at
       (1, 0), DRAM holds the ciphertext of every line under the counter
       the model gives it, CNT_OVERFLOWS reads 1 and IRQ_STATUS bit 6 is set
       and clears by writing one.
   * - ctr_overflow_two_writes, ctr_overflow_two_partial_writes
     - Two lines of one page at minor 127 written back to back (whole lines
       with reads of both lines behind them, or partial writes). Both
       complete with OKAY, one job runs, and the two lines end at minors 0
       and 1 under major 1 in either order.
   * - murphi_overflow_partial_pair, murphi_overflow_second_write
     - The two Murphi counterexamples of the same names in
       ``dv/tests/cases``: partial writes at minor 127 under one ID in both
       orders and with a read behind them, and a merged partial write that
       finds the job of another line running. Every request completes and
       the merged data reads back.
   * - ctr_overflow_many_pages
     - One line written 260 times, so its page overflows twice and the line
       ends at (2, 4), while two other pages overflow once each. Four jobs
       are counted and the nonce set sees no repeated pair.
   * - alarm_during_overflow
     - A write at minor 127 during a health alarm. Its job cannot derive the
       new page key, so the write gets SLVERR with a fault of type 8, the
       line stays unchanged in DRAM, CNT_OVERFLOWS stays 0 and IRQ_STATUS bit
       6 is set by the abandoned job. Reads on a cached page complete. After
       the clear and reseed the same write overflows the page.
   * - zeroize_during_overflow
     - The key ID of a page zeroized just after its write at minor 127, and
       in a second round once the job has been seen re-encrypting another
       line. A committed job completes under the zeroize. After the reload
       both pages read back and CNT_OVERFLOWS matches the jobs the model
       saw.
   * - ovf_abandon_key_wait_held
     - A write at minor 127 during a health alarm with KEY_WAIT_LIMIT at 120,
       followed 200 cycles later by reads, whole-line writes and partial
       writes on its page and a read of its own line. The write gets SLVERR
       with a type 8 entry, its line is unchanged in DRAM, CNT_OVERFLOWS
       stays 0 and IRQ_STATUS bit 6 is set. Every held request completes
       under the old major, at least one of them answered more than the
       limit after the trigger. After the clear the write overflows the page.
   * - ovf_abandon_zeroize_held
     - The same write and held requests during an alarm whose limit is never
       reached, so the job waits in its derivation step. After 600 cycles
       nothing on the page has been answered, then the key ID is zeroized.
       The trigger and every held request get SLVERR, no line of the page
       changes in DRAM, no job is counted and the log stays empty. After the
       reload the page reads back as before and the write overflows it.
   * - ovf_alarm_after_commit_held
     - A write at minor 127 on a fully written page with held requests
       behind it, and a health alarm raised as soon as the job's first
       re-encryption write is seen. The job completes (CNT_OVERFLOWS 1,
       IRQ_STATUS bit 6), every held request completes with OKAY although
       at least one is answered more than KEY_WAIT_LIMIT (120) cycles into
       the alarm, and the log stays empty.
   * - ovf_tag_line_error
     - The tag line of lines 8 to 15 answers SLVERR while the job reads it.
       The job commits and logs one internal type 4 entry with the tag
       line's address and the tree key slot. Written lines 8 to 14 then fail
       their tag check with type 1, never-written lines 9 to 15 read as
       zeros, and the rest of the page reads back under the new major.
   * - ovf_whole_line_major_change
     - Whole-line writes to eight lines of a page, then its write at minor
       127 with whole-line writes to the same lines behind it, and a whole,
       partial, whole and partial write to the trigger line in a row, which
       ends at (1, 3). A second page overflows, one line is written on each
       of PKC_ENTRIES + 8 pages of another key ID, and whole-line writes to
       the second page sent during a health alarm then either complete or
       reach the key-wait limit with a type 8 entry and leave the line
       unwritten (on the small build all four reached the limit).
       Data, tags and the nonce set are checked by the model.
   * - ovf_commit_fetch_error
     - Whole-line writes to eight pages of key ID 1, one set count apart,
       whose counter blocks fall in the cache set of the page's block push
       that dirty block out, and
       every pool block is written back once so that its tag key is cached. A
       read brings the page's block back. During a health alarm with a limit
       that is never reached, the write at minor 127 and the held requests of
       ovf_abandon_key_wait_held are sent, and eight more rounds of pool writes
       push the block out again (it is clean, because an increment at minor 127
       changes nothing). Its next memory read answers SLVERR once and the alarm
       is cleared. The commit's walk reads the block, the trigger gets SLVERR
       and its line is unchanged in DRAM, the log holds exactly one internal
       type 4 entry with the block's address and the tree key slot,
       CNT_OVERFLOWS stays 0 and IRQ_STATUS bit 6 is set. Every held request is
       answered after the clear and completes under the old major. The write at
       minor 127 then overflows the page.
   * - ovf_commit_tree_failed
     - The same steps, with the write-back of one pool block during the alarm
       answered SLVERR, so the tree fails before the commit. The trigger and
       every held request get SLVERR, no line of the page changes in DRAM, the
       log holds exactly one internal type 5 entry with the pool block's
       address (its key slot field is shown, not checked), CNT_OVERFLOWS stays
       0 and IRQ_STATUS bit 6 is set. A tree initialization and a reload of the
       keys then let the page be written and read back.
   * - ovf_job_fault_entry, ovf_job_read_error_entry
     - Line A written once and line B of the same page 127 times, then a
       ciphertext bit of A flipped in DRAM (or A's next memory read answered
       SLVERR) and B written again. The job reads A once and leaves it as it
       is, writes each of the other 62 lines once with its ciphertext at
       counter (1, 0), and logs exactly one entry for A: internal, type 1 (or
       6), key slot 2, ID 0 and the write bit clear, with IRQ_STATUS bit 1
       set. A later read of A gets SLVERR with a type 1 entry of its own, and
       the rest of the page reads back.
   * - zeroize_under_write_load
     - Three rounds of whole and partial counter-mode writes on two keys, one
       of which is zeroized mid-stream and reloaded. Writes that got SLVERR
       leave their lines unchanged, and sampled lines hold their ciphertext
       in DRAM.
   * - health_alarm_during_derivation
     - Requests to six pages without session keys, then a health alarm while
       their keys are derived. Writes issued after the alarm wait at least
       KEY_WAIT_LIMIT cycles, get SLVERR without memory access and log type
       8. Every logged entry belongs to a waiting request. Cached pages keep
       working, and after the clear and reseed every page is written and
       read back.
   * - pkc_alarm_walk_reads
     - The bring-up of health_alarm_walk_key_wait, with region 1 over the
       whole window (REGION_LIMIT 0x403_FFFF or 0x4FF_FFFF). Line 5 of pages
       k x 4,096 (k = 1 to 59 on the small build, 1 to 39 on the large) and
       of pages 200 to 263 is written, at most six outstanding, and both
       ports go idle. With KEY_WAIT_LIMIT at 300 and a stuck raw bit, 24
       one-line reads of random lines of pages k x 4,096 (k = 1 to 54), with
       IDs cycling through 0 to 63, are kept outstanding for 40,000 cycles
       of the alarm, so that their walks need more tree keys than the
       page-key cache can hold. The fault log is popped as it fills. Each
       read must be answered once, OKAY with its data or SLVERR with its own
       type 8 entry (its ID, key slot 2, read), and the requests answered
       SLVERR without an entry must equal the lost count. KEY_WAIT_LIMIT
       then goes to 200,000 for the last 3,000 cycles of the alarm, the alarm
       is cleared, and reads go on for 8,000 cycles and until 24 reads
       issued after the raise are answered. Each of those must be answered
       OKAY with its data. Every line written is then read back, six at a
       time, and DRAM must hold its ciphertext.
   * - pkc_alarm_writeback
     - The same steps over line 5 of pages k x 4,096 and of MDC_LINES pages
       from page 200 (64 or 256), so that the footprint holds more counter
       blocks than the metadata cache and write-back chains and walks wait
       for tree keys through the alarm. Every tracker (24 or 64) is kept
       busy with reads and whole-line writes of footprint lines, half each,
       one request per line at a time. A write answered SLVERR must leave
       its line as it was, a write answered OKAY must read back, and no
       other SLVERR or fault entry is allowed.
   * - health_alarm_walk_key_wait
     - The metadata areas at 0x01_0000_0000 (counter blocks), 0x02_0000_0000
       (tags) and 0x01_4000_0000 (tree), the window at 0x40_0000_0000 and
       region 1 over it in counter mode under key ID 2. Whole-line writes of
       line 5 of page 4,096 and of pages k x 4,096 for k = 2 to 59, at most
       six outstanding, write the counter block of page 4,096 back (a class 2
       write of 0x01_0004_0000). Once both ports are idle, KEY_WAIT_LIMIT is
       set to 500 and a health alarm is raised. A read of line 5 of page 4,096
       with ARID 7 fetches the block and must get SLVERR during the alarm, 500
       to 4,000 cycles after its acceptance, with one type 8 entry (ID 7, key
       slot 2, read). The upper figure allows the limit plus the longest
       memory access (423 cycles on the small build) for every line of a path.
       The alarm is cleared 6,000 cycles after it rose, and reads with ARID 7
       of pages 4,096 and 8,192 then return their data.
   * - pkc_alarm_timeouts
     - The bring-up of health_alarm_walk_key_wait with region 1 over the
       whole window. Whole-line writes of line 5 of pages k x 4,096 (k = 1
       to 59 on the small build, 1 to 39 on the large) and of pages 200 to
       263, at most six outstanding. Once the memory port has been quiet for
       Q cycles, KEY_WAIT_LIMIT is set to 300 and a health alarm is raised.
       For 40,000 cycles every tracker holds a one-line read or whole-line
       write of a random filled line, with IDs cycling through 0 to 63,
       while the fault log is popped as it fills. KEY_WAIT_LIMIT then rises
       to 200,000 for 3,000 cycles, and the alarm is cleared under 8,000
       more cycles of traffic. Every request must be answered once, and
       every popped entry must be a request's type 8 entry (key slot 2)
       whose line, ID and direction belong to a request that waited. The
       entries popped and lost must equal the SLVERR responses, and no
       request accepted more than 256 cycles after the rise may get
       SLVERR. Every read answered OKAY, and the read-back of every filled
       line, must return what the last write accepted before it and
       answered OKAY left. The cycle budget charges the fill and the
       read-back one bound R per wave, and the chains after the fill and
       the drain one more each, plus a quarter.
   * - meta_alarm_held_set
     - The bring-up of health_alarm_walk_key_wait with region 1 over the
       whole window. One whole line in each of pages 8 to 15, 136 to 143,
       264 to 271 and 392 to 399 (large build: 40 to 47, 552 to 559, 1,064
       to 1,071 and 1,576 to 1,583), whose level-1 nodes share one metadata
       cache set, then one line of page 18 (70), until both ports are idle.
       With KEY_WAIT_LIMIT at 2,000 and a stuck raw bit, whole-line writes
       to pages 24, 40, 56 and 152 (104, 168, 232 and 296), 200 cycles
       apart, push out the dirty block of each group, whose chain then holds
       the group's level-1 node while it waits for its tree key, so every
       way of that set is held. A read of page 17 (69), whose new block
       falls in that set, follows 400 cycles later, and a read of line 9 of
       page 2 1,000 cycles after it. The writes must get SLVERR. Both reads
       must be answered before the alarm is cleared 20,000 cycles later, the
       read of page 2 OKAY with zeros, and an SLVERR no earlier than 2,000
       and no later than 2,256 cycles plus one memory access per line of a
       path after acceptance. Each SLVERR must have one type 8 entry of its
       own and nothing else may be logged. Every written line, and every
       line never written, is then read back.
   * - ctr_zeroize_under_load
     - A zeroize under random counter-mode bursts, a zeroize while eight
       fresh pages derive their keys, and a zeroize during the activation of
       a reload (KEY_STATUS shows the aborted LOAD). The key ID is then
       loaded with a new key and the same pages are rewritten and read back.
   * - counters_after_random
     - Every counter read after 900 random bursts over counter mode, XTS,
       bypass, error bursts and metadata lines (two seeds). The six traffic
       counters must equal the line runs the testbench counts. The fetch and
       write counters must equal the metadata reads and writes the DRAM
       model saw. The hit and miss counters must sum to at least the
       counter-mode runs, the key miss counter must reach the counter-mode
       pages and XTS keys used, and CNT_OVERFLOWS must read 0.
   * - fault_log_contents
     - A data memory error, a data tag mismatch on a key ID with lockdown
       enabled, and a key-wait fault during a health alarm, checked field by
       field in arrival order, then 21 memory errors that keep 16 entries and
       count 5 lost. Every IRQ_STATUS bit is cleared by writing one to it
       alone, the lock is cleared by a zeroize, and the reload raises bit 3.

The model takes a fault entry as logged 40 ns after the response of its
line, the bound given in the interface specification, and faults whose
windows overlap may appear in either order. A key-wait entry can be logged
before the response of its request, which an older request with the same
ID can hold back for long. The model therefore does not check reads of the
fault log or IRQ_STATUS while a request that may reach the key-wait limit
is outstanding, and takes up the log again once it reads empty.


The model checks every counter read over APB. It predicts the six traffic
counters within bounds that close when the engine is idle, because a run is
counted when its response leaves. The lower bound of a read holds the runs
answered before its APB setup cycle. It counts the re-encryption jobs whose
triggering write it has seen, and accepts CNT_OVERFLOWS one above that
count, because a job commits before its triggering write reaches memory.
The metadata counters depend on the metadata cache contents, so the model
does not predict them once counter-mode lines have been looked up. The
tests compare them with the DRAM model instead. IRQ_STATUS bit 6 is
accepted either way once a line has reached minor 127, and bit 5 while the
model is unsure whether the tree has failed.
Metadata tests
==============

These tests drive counter mode over the metadata side at the top level:
walks, the write-back of counter blocks and tree nodes, tag lines, attacks on
metadata in DRAM and tree initialization. Each runs on both builds with the
seed named in ``dv/tests/cases/tests.txt``.

Most of them need dirty counter blocks and nodes to leave the metadata cache
(256 lines in the large build, 64 in the small build). They touch a pool of
scattered pages four times the cache size, spread over the whole protected
window, under one counter-mode region. A test that needs a metadata line in
DRAM writes the pool until the DRAM model has seen that line written after
its children, and fails with a message naming the line if that does not
happen within eight rounds. A counter-mode write answered SLVERR during
these rounds fails the test with a message saying that the engine did not
write dirty metadata back. Every wait is bounded by the cycle watchdog.

The DRAM model has these hooks for them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Hook
     - Effect
   * - ``read_error_once``
     - The next read of a line returns the given response, later reads are
       clean.
   * - ``hold_read``, ``hold_bresp``
     - The read data or the B of a line is held until the test releases it.
   * - ``bresp_delay``
     - Extra B latency for one memory ID class (for example tag lines).
   * - ``stale_reads``
     - A read of a line with a write whose B has not been sent returns the
       image from before that write. ``stale_read_count`` counts such reads
       whether or not the option is set, and every test that sets it
       requires the count to stay zero.
   * - ``last_write_cycle``
     - The cycle of the last write to each line, used to see that a path
       was written back child first.

When a metadata line that the engine reads back differs from what it wrote,
the model stops predicting counter-mode outcomes and the fault log until the
next tree initialization. The tests then check the attacked request, the
fault log entry and the clean lines themselves. An entry raised by the
metadata engine is checked for its type, its metadata line address, the
internal bit, a zero AXI ID and write bit, and the tree key slot number.

During a health alarm the model lets a counter-mode request wait for its
page key, and fail at the key-wait limit, unless that key has served a
request looked up after the last event that could have replaced it in the
page-key cache. The lookup counts rather than the response, because an older
request with the same ID can hold the response back long after the key was
used. Such events are the first use of another page key or XTS key pair
and every counter block or tree node access to memory, because the
specification does not fix the cache's victim.

A key-wait entry can be logged before the response of its request. While
such a request is unanswered, the model gives up its fault log prediction
when the log shows an entry that it has not placed, and it does not take an
empty log as a fresh start until every such request is answered. Tests that
pop the log during an alarm match the entries to their requests themselves.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - meta_cold_walks
     - Reads, writes and read-backs on eight pages whose paths share no
       node, then on pages that first meet at each level, with a tree
       initialization between groups. Pristine paths make no metadata read,
       and DRAM holds the expected ciphertext.
   * - meta_footprint_random
     - 4,000 random counter-mode bursts over the pool, mixed with XTS and
       bypass, under backpressure, then a read-back. No clean read is
       flagged, the fault log stays empty and the nonce set grows with every
       write.
   * - meta_attack_block_flip, meta_attack_node_flip
     - A bit flipped in a written-back counter block, or in the node above
       a page at each level (a tree initialization between levels). A read
       of the page fails exactly when the attacked line was fetched, with
       fault type 2 or 3 at the line's address, fails again on a second
       read, and every pool line reads clean.
   * - meta_attack_block_replay, meta_attack_node_replay
     - A counter block, or an L1 node, written back twice, and its first
       image put back in DRAM with the data line and tag line of that time,
       once the line has left the cache. The same checks as for a flip.
   * - walk_vs_sibling_eviction, murphi_shared_node_fetch
     - A walk of P0 holds the read data of the L1 node N (200 or 4,000
       cycles) while pressure evicts the dirty block of P1 under N. Every
       read is clean and the model checks that N's version rises at each
       write and that its slots match its children.
   * - ctr_write_during_writeback, murphi_sealed_increment,
       murphi_entry_retire_ack
     - The B of a counter block (or of N) is held while it is evicted, and
       a write to its page (or to P1) arrives in that window. The held line
       is not read from DRAM until its B, no read passes an unacknowledged
       write, and every line reads back.
   * - writeback_stress_scattered, murphi_chain_reservation
     - 6,000 random bursts on the pool, the second with XTS and bypass
       traffic, and every request answered.
   * - tree_flip_under_writeback
     - The same load with three L1 or L2 nodes flipped per phase. Lines may
       fail, but every request is answered, a fetched flip is logged, and
       after a tree initialization the pool reads as zero.
   * - tree_chain_discard_replay, murphi_tree_failed
     - The fetch of N by the chain of P0 returns SLVERR once. STATUS.tree_failed
       rises, a fault of type 7 is logged, and every counter-mode request
       gets SLVERR without memory access, also after the old block of P0 is
       put back (first test only). After TREE_CMD the line reads as zero.
   * - tree_init_under_traffic
     - Three initializations under counter-mode traffic on two keys.
       Requests in flight may complete or fail, requests accepted in any
       cycle after the one in which the TREE_CMD write completes are
       refused, and
       after the keys are loaded again the same lines read as zero and are
       written under the new epoch with no repeated nonce.
   * - xts_across_tree_init
     - XTS reads and writes through an initialization. KEY_VALID stays,
       no XTS read waits 400 cycles or more, and the data and ciphertext
       read back unchanged.
   * - tag_line_evict_refetch, murphi_tag_retire_ack,
       murphi_tag_fetch_order
     - Tag lines evicted with tag-line B delayed by 200 cycles and stale
       reads enabled, with the B (second test) or the fetch (third test) of
       the tag line of line 0 held. Clean reads are never flagged.
   * - murphi_pipe_sealed_write, murphi_pipe_evict_race
     - Writes to a page spread over the window in which its dirty block is
       evicted. Both lines read back and a further write is checked by the
       nonce set.
   * - murphi_pipe_slice_forward
     - Whole-line writes to lines 0 to 2 of a resident page issued back to
       back, four rounds. Each minor ends at 4.
   * - murphi_pipe_fill_bypass
     - A write timed around the fill of its counter block, on pristine
       pages and then on pages whose blocks were written back.
   * - murphi_pipe_early_increment
     - A write that reaches the key-wait limit during a health alarm gets
       SLVERR and fault type 8 and leaves its minor, and the line then reads
       its first data.
   * - murphi_pipe_install_generation
     - A write waiting for its page key is dropped by a zeroize, and writes
       under the reloaded key read back.
   * - murphi_pipe_init_generation
     - A tree initialization 20 cycles after a write to a page without a
       session key, then a write and read under the new epoch.

The ports cannot choose the metadata cache's victim, the cycle of an
eviction or the order between a walk and a chain, so the tests that
reproduce the Murphi counterexamples repeat their step at several offsets
and print how often the race was reached. The overflow counterexamples are
tested with the overflow tests.

Metadata concurrency tests
--------------------------

These tests set up one race between walks, write-back chains and a tree
event around an L1 node N, and set a flag when their run shows that the race
was reached. The flags drive the cover points of ``cie_cover_meta``, so a
point is hit only by a passing run that reached its case.

The pool of each test holds as many pages as the metadata cache has lines.
Half are scattered over the window, a quarter have counter blocks in the set
of the page's own block, and a quarter have L1 nodes in the set of N. At
most four writes are in flight. A test ends once the memory port has been
quiet for the longest spell that a chain can still be under way (39,312
cycles on the small build, 102,144 on the large build).

Most of these tests first need N written back once. You get this with
directed rounds of 16 writes: eight pages whose counter blocks share the set
of P0's block, so that P0's chain makes N dirty, and eight pages outside N
whose counter blocks share the set of N, so that no clean way is left there.
Up to four such rounds run, then up to eight rounds of the whole pool, and
the test fails if N is still not written. The directed rounds replaced
rounds of the whole pool, which took most of each run (114,000 of 187,000
cycles in meta_chain_fetch_error_waiters on the small build and 551,000 of
758,000 on the large build).

.. list-table::
   :header-rows: 1
   :widths: 30 28 42

   * - Test
     - Cover point
     - Case
   * - meta_walk_chain_pristine_node
     - ``cp_meta_pristine_node_chain``
     - The block of page A leaves through a chain under a pristine N while
       walks of its untouched siblings go through N.
   * - meta_write_in_tag_window, murphi_chain_tag_window
     - ``cp_meta_write_in_tag_window``
     - The chain of P0's block fetches N while the fetch is held, and writes
       to P0 arrive in that window. The lines read back clean.
   * - meta_chain_fetch_error_waiters, murphi_discard_waiters,
       meta_four_chains_fetch_error
     - ``cp_meta_chain_fetch_error_waiters``
     - The held fetch of N returns SLVERR once with requests waiting on N.
       Every waiter gets SLVERR, one type 7 entry is logged, and the tree
       stays failed until TREE_CMD.
   * - meta_four_chains_dirty_set, murphi_chain_sibling_wait,
       murphi_walk_chain_entry, murphi_install_dirty_set,
       murphi_chain_path_reserve, murphi_chain_entry_reuse
     - ``cp_meta_four_chains_one_node``
     - The blocks of P0 to P3 all leave through chains while the fetch of
       N is held, and the reads of P4 to P7 wait on N.
   * - meta_four_chains_tree_init, meta_four_chains_tree_zeroize,
       murphi_init_old_writeback
     - ``cp_meta_init_held_writeback``
     - A TREE_CMD or a tree-slot zeroize lands while the B of a block or
       node write-back is held, and STATUS.tree_ready stays low until that
       B is sent.

meta_tree_init_during_chains, meta_tree_zeroize_during_chains and
tree_key_load_refused use the same pool without the directed pages and set
no flag.

Results
~~~~~~~

The runs below were made with ``dv/tb/run_test.sh`` on plain testbenches
(``TB_COVERAGE=0``), with ``KNOWN_FAILURE_CYCLE_CAP=0`` and
``TB_TIMEOUT=2400``, which is what ``make test-one BUILD=<build>
TEST=<test> TB_COVERAGE=0`` does with those settings. The machine was shared
and loaded to about three times its cores, so the wall-clock times are
longer than on a quiet machine, and the CPU time of each run is given as
well. The cycle counts do not depend on the load.

The first table was run on the tree before the directed rounds, with each
test run to its end.

.. list-table::
   :header-rows: 1
   :widths: 34 8 12 10 10 26

   * - Test (seed)
     - Build
     - Verdict, cycles
     - Wall, s
     - CPU, s
     - Case reached
   * - meta_chain_fetch_error_waiters (pectolite)
     - small
     - pass, 186,846
     - 31
     - 31
     - at cycle 141,798
   * - meta_chain_fetch_error_waiters (pectolite)
     - large
     - pass, 757,795
     - 1,628
     - 478
     - at cycle 652,046
   * - meta_four_chains_tree_init (mesolite)
     - small
     - pass, 221,809
     - 36
     - 36
     - at cycle 138,664
   * - meta_four_chains_tree_init (mesolite)
     - large
     - pass, 740,400
     - 2,117
     - 512
     - at cycle 595,605
   * - meta_four_chains_tree_zeroize (pumpellyite)
     - small
     - pass, 269,360
     - 45
     - 45
     - at cycle 180,725
   * - murphi_discard_waiters (phillipsite)
     - small
     - pass, 204,437
     - 33
     - 31
     - at cycle 162,348
   * - murphi_discard_waiters (phillipsite)
     - large
     - pass, 757,835
     - 2,391
     - 532
     - at cycle 652,283
   * - meta_walk_chain_pristine_node (thaumasite)
     - small
     - pass, 134,779
     - 80
     - 23
     - in all three rounds
   * - meta_write_in_tag_window (datolite)
     - small
     - pass, 932,605
     - 607
     - 155
     - in all three rounds
   * - murphi_chain_tag_window (gmelinite)
     - small
     - stopped at 993 s to free a slot, no verdict
     - 993
     - 250
     - at cycle 143,318 in the first round
   * - meta_attack_block_flip (zoisite)
     - small
     - pass, 2,150,079
     - 883
     - 329
     - no flag
   * - meta_tree_init_during_chains (okenite)
     - small
     - pass, 689,481
     - 111
     - 111
     - no flag
   * - meta_tree_zeroize_during_chains (gyrolite)
     - small
     - pass, 687,303
     - 109
     - 109
     - no flag
   * - tree_key_load_refused (laumontite)
     - small
     - pass, 672,018
     - 101
     - 101
     - no flag
   * - murphi_tree_failed (rhodochrosite)
     - small
     - no verdict at the 2,400 s limit
     - 2,400
     - not recorded
     - not known, the log was empty
   * - murphi_entry_retire_ack (calcite)
     - small
     - no verdict at the 2,400 s limit
     - 2,400
     - not recorded
     - not known, the log was empty

The second table was run with the directed rounds. The load on the machine
had dropped by the time of the large-build runs.

.. list-table::
   :header-rows: 1
   :widths: 34 8 12 10 10 26

   * - Test (seed)
     - Build
     - Verdict, cycles
     - Wall, s
     - CPU, s
     - Case reached
   * - meta_chain_fetch_error_waiters (pectolite)
     - small
     - pass, 75,536
     - 84
     - 16
     - at cycle 33,565
   * - meta_chain_fetch_error_waiters (pectolite)
     - large
     - pass, 143,755
     - 161
     - 93
     - at cycle 38,980
   * - meta_write_in_tag_window (datolite)
     - small
     - pass, 267,220
     - 335
     - 53
     - in the second and third rounds, not in the first
   * - meta_write_in_tag_window (datolite)
     - large
     - pass, 221,765
     - 167
     - 132
     - in all three rounds
   * - murphi_chain_tag_window (gmelinite)
     - small
     - pass, 267,524
     - 51
     - 47
     - in the second and third rounds, not in the first
   * - murphi_chain_tag_window (gmelinite)
     - large
     - pass, 217,724
     - 139
     - 137
     - in all three rounds
   * - murphi_discard_waiters (phillipsite)
     - small
     - pass, 90,119
     - 16
     - 15
     - at cycle 48,555
   * - murphi_discard_waiters (phillipsite)
     - large
     - pass, 156,587
     - 104
     - 103
     - at cycle 51,595
   * - meta_four_chains_fetch_error (epistilbite)
     - small
     - pass, 90,517
     - 89
     - 17
     - at cycle 48,428
   * - meta_four_chains_fetch_error (epistilbite)
     - large
     - pass, 158,221
     - 98
     - 98
     - at cycle 53,754
   * - meta_four_chains_dirty_set (ferrierite)
     - small
     - pass, 447,124
     - 541
     - 88
     - in both rounds
   * - meta_four_chains_dirty_set (ferrierite)
     - large
     - pass, 256,039
     - 163
     - 162
     - in both rounds
   * - murphi_chain_sibling_wait (mordenite)
     - small
     - pass, 236,053
     - 44
     - 40
     - at cycle 150,994
   * - murphi_chain_sibling_wait (mordenite)
     - large
     - pass, 185,975
     - 212
     - 118
     - at cycle 78,059
   * - murphi_walk_chain_entry (erionite)
     - small
     - pass, 231,349
     - 38
     - 38
     - at cycle 146,233
   * - murphi_walk_chain_entry (erionite)
     - large
     - pass, 176,719
     - 107
     - 107
     - at cycle 70,191
   * - murphi_install_dirty_set (stellerite)
     - small
     - pass, 427,423
     - 69
     - 69
     - in both rounds
   * - murphi_install_dirty_set (stellerite)
     - large
     - pass, 257,513
     - 152
     - 153
     - in both rounds
   * - murphi_chain_path_reserve (harmotome)
     - small
     - pass, 453,938
     - 78
     - 77
     - in both rounds
   * - murphi_chain_path_reserve (harmotome)
     - large
     - pass, 253,595
     - 150
     - 150
     - in both rounds
   * - murphi_chain_entry_reuse (wairakite)
     - small
     - pass, 437,639
     - 76
     - 76
     - in both rounds
   * - murphi_chain_entry_reuse (wairakite)
     - large
     - pass, 261,977
     - 158
     - 158
     - in both rounds
   * - meta_four_chains_tree_init (mesolite)
     - small
     - pass, 139,291
     - 167
     - 27
     - at cycle 52,632
   * - meta_four_chains_tree_init (mesolite)
     - large
     - fail, scoreboard, cycle 190,370
     - 226
     - 126
     - at cycle 49,612
   * - meta_four_chains_tree_zeroize (pumpellyite)
     - small
     - fail, scoreboard, cycle 160,270
     - 30
     - 29
     - at cycle 73,382
   * - meta_four_chains_tree_zeroize (pumpellyite)
     - large
     - pass, 190,984
     - 120
     - 120
     - at cycle 49,886
   * - murphi_init_old_writeback (brewsterite)
     - small
     - pass, 137,481
     - 105
     - 25
     - at cycle 54,673
   * - murphi_init_old_writeback (brewsterite)
     - large
     - pass, 183,977
     - 110
     - 109
     - at cycle 38,837

On the tree before the directed rounds, meta_four_chains_fetch_error stopped
on the small build because N was never written back after eight rounds of
the pool. With them N left after one round in every run of the second
table.

meta_four_chains_tree_init and meta_four_chains_tree_zeroize now pass on
both builds. On the tree before walk and chain tag ops took turns at the
tagger, meta_four_chains_tree_zeroize still failed on the small build. After
the zeroize with the B of a metadata write-back held, the scoreboard found a
node write at ``0xc000215d00`` whose version was 1 where 4 was expected.
With the turns it passed in 173,102 cycles in the ``.ci/run`` of this tree.
The error was not traced, so it can come back under other timing.

Every run that no line of ``known_failures.txt`` matches runs in full and
is counted by ``make coverage`` when it passes, and so is a listed run that
passes. Every cover point of
``cie_cover_meta`` is therefore set by a counted run on both builds, as
long as the runs of the coverage testbench reach their cases at the same
cycles as the plain runs above. That was not checked, because
``make coverage`` was not run.

Unit testbenches
================

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Testbench
     - What it checks
   * - ``make test-model``
     - The reference model alone: FIPS 197 (Appendix C.3) AES-256, IEEE Std
       1619-2007 XTS-AES-256 (Annex B), a GCM test case, line and metadata
       tags against a bit-serial GHASH, the nonce set, and the model's
       burst, ordering and register rules with planted faults. The sample
       vectors in ``dv/tests/cases/crypto_vectors.txt`` are regenerated and
       cross-checked with Python's cryptography package.
   * - ``make test-aes``
     - The AES pipeline against the FIPS 197 vector and OpenSSL in both
       directions, a new key every cycle, the side lane busy together with
       the data lanes, random gaps, the decryption key pair returned by the
       side lane, exact latency, and reset in mid-traffic.
   * - ``make test-ghash``
     - The GHASH unit against OpenSSL GCM and a bitwise GF(2^128) multiply
       written from NIST SP 800-38D (Algorithm 1): whole lines in the large
       build and four accumulated blocks in the small build, H powers
       computed by the unit's own side port, edge values, full-rate data
       with side requests waiting, and reset in mid-traffic.
   * - ``make test-mdc``
     - The metadata cache arrays against a behavioural model in the
       testbench: random lookups, fills, increments, slot updates across
       two slices, tag writes, merging tag fills, evictions with random
       ready and late acknowledges, invalidate-all in mid-traffic, and one
       directed test for each rule of the metadata protocol that the arrays
       carry (slice forwarding, eviction stall, sealed check, fill bypass,
       tag hold and tag fetch order). A fill into a set whose every way is
       held must be refused with ``fill_blocked`` in the cycle after
       acceptance and must take a way once one is released
       (held_set_refusal, held_set_dirty_way, random_held).
   * - ``make test-pkc``
     - The page-key cache with the AES pipeline and the GHASH unit, against
       the reference model's key derivation, H powers and tags: random
       lookups, releases and tag ops with both banks read by others, tree
       initialization, zeroize, the key-wait limit during a stall, the
       order of the two derivation queues, prefetch joins, upper tree keys
       through page-key churn, and every tracker, walk slot and chain slot
       asking for its keys at once while derivation is held. In
       time_out_fill, lookups and tag ops under new keys time out during a
       stall until more keys have timed out than the cache has entries, and
       the lookups and tag ops that ask for new keys while those keys still
       wait must each be answered with their own key once the stall ends.
   * - ``make test-ram``
     - The macro tiling of the RAM wrappers used by ``make synth`` against
       their flop model, for every shape in use.

Measurements
============

``make perf`` runs the measurements below on both builds against the DRAM
model without jitter or backpressure, and prints one line per figure that
starts with ``PERF``, the build and the policy (for example ``PERF large XTS
read latency: min 16, mean 16.0, max 16 cycles over 64 reads (limit 16)``).
The targets are those of the interface specification (section Performance).
Each run prints its ``PERF`` lines as it ends, so you see the figures even
when ``make perf`` stops at a missed target.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Measurement
     - Figure
     - Fails when
   * - perf_bandwidth
     - Bypass streaming reads, streaming writes and an even mix, 20,000
       distinct lines each
     - Never
   * - perf_xts_bandwidth
     - The same streams in XTS, as a share of bypass
     - A share is below the target
   * - perf_latency
     - Bypass read latency over 64 single-line reads, minimum, mean and
       maximum
     - Never, bypass has no target
   * - perf_xts_latency
     - XTS read latency over 64 single-line reads, minimum, mean and maximum
     - The maximum is above the target
   * - perf_ctr_bandwidth
     - Counter-mode reads, writes and an even mix of 20,000 lines each over
       the resident footprint after a warm-up pass, as a share of bypass on
       the same footprint shape
     - A share is below the target
   * - perf_ctr_latency
     - Counter-mode read latency over 64 single-line reads of written lines
       with resident metadata
     - The maximum is above the target
   * - perf_ctr_distinct
     - Counter-mode streaming reads and writes over every line of MDC_LINES
       / 2 written pages spaced 512 pages apart, whose counter blocks and L1
       to L3 nodes need about twice the metadata cache, as a share of bypass
       over as many lines, with the derivation unit's busy share and its
       session keys per page in each stream
     - Never, a known limit without a target
   * - perf_ctr_new_page
     - Counter-mode streaming reads and writes into 64 pages each that were
       never touched since the tree was initialized, so every page derives
       its key, as a share of bypass over as many lines, with the derivation
       unit's busy share and its session keys per page in each stream. The
       written pages are then read back.
     - The busy share of a stream that derives keys is below 90% (large
       build) or 80% (small build). The bandwidth has no target.

Read latency is counted from the last memory R beat of a line to the last
LLC R beat of the same read, with one read in flight at a time.

The busy share of the derivation unit is the number of cycles in which the
``mdu_busy_o`` port of ``u_mdu`` in ``cie_top`` is asserted, divided by the
cycles of the stream, from the cycle in which its requests are queued to its
last response. The testbench reads the port through a hierarchical
reference. Session keys are counted from ``mdu_pkc_key_valid_o`` and jobs
from the request handshake of the unit over the same cycles. A read of a
never-written line takes the zero-counter path and derives no key, so the
new-page read stream has no busy target.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Stream
     - Large build
     - Small build
   * - perf_ctr_new_page, new-page writes
     - 81.0% busy (target 90%), 1.00 keys per page, 11.6% of bypass
     - 64.8% busy (target 80%), 1.19 keys per page, 31.0% of bypass
   * - perf_ctr_new_page, new-page reads
     - 0.0% busy, no key derived, 95.7% of bypass
     - 0.0% busy, no key derived, 112.5% of bypass
   * - perf_ctr_distinct, distinct reads
     - 85.5% busy, 3.99 keys per page, 3.0% of bypass
     - 76.3% busy, 3.91 keys per page, 11.2% of bypass
   * - perf_ctr_distinct, distinct writes
     - 88.8% busy, 5.08 keys per page, 2.5% of bypass
     - 82.7% busy, 4.44 keys per page, 10.6% of bypass

These figures come from ``make test-one BUILD=<build> TEST=<test>
TB_COVERAGE=0 TB_TIMEOUT=3600 KNOWN_FAILURE_CYCLE_CAP=0`` with the seeds of
``dv/tests/cases/perf.txt``. Each session key keeps the unit busy for about
509 cycles. Both builds miss the busy target in the new-page write stream,
so perf_ctr_new_page is a known failure on both builds. perf_ctr_distinct
passed on the large build in 929,477 cycles (826 s) and on the small build in
248,633 cycles, on the tree before the walk key-wait change. Its case in
``perf.txt`` gives it 2,400 s, because the large run takes longer than the
default limit of 600 s.

In the new-page write stream, the unit waits between the key of one page
and the start of the next page's derivation, because the next page asks for
its key only when its first line takes a tracker entry. The table gives the
median cycles of each step of that wait over the 63 page changes of the
seed rhodonite. They were taken from a trace of the handshakes between the
units, which the testbench does not carry. On the small build, 24 entries hold lines 0 to 23
of a page, so the first line of the next page waits for the other 40 lines
to enter at the channel rate.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Step, from the key of page p
     - Large build
     - Small build
   * - Install of the key, H = E_K(0) and its powers
     - 19
     - 19
   * - Answer to the first waiting entry
     - 2
     - 2
   * - Increment, keystream and memory request of its write
     - 10
     - 10
   * - Memory B of that write
     - 53
     - 56
   * - Entry free and AXI acceptance of line 0 of page p + 1
     - 6
     - 186
   * - Write data and insertion
     - 0
     - 19
   * - Counter lookup sent
     - 2
     - 5
   * - Counter answer, with the counter block created on chip
     - 15
     - 16
   * - Page-key lookup sent
     - 2
     - 2
   * - Lookup resolved and entry allocated
     - 2
     - 2
   * - Candidate loaded into the request register
     - 2
     - 2
   * - Key store share read and request accepted by the unit
     - 3
     - 3
   * - Total idle cycles per page
     - 116
     - 322

On the large build the page's AW was accepted long before an entry freed,
so the entry's free and the insertion are counted together. On the small
build, walks that wait for write-back chains delay 8 of the 63 counter
answers, by 5,349 cycles in all, and the keys of those chains delay 2
page-key derivations, by 682 cycles in all. Before the change in the page-key cache,
the install took 24 cycles and the load 4, so the large build waited 123
cycles per page (80.1% busy). The traced run of the small build measured
64.1% busy before the change (60,359 cycles) against 63.5% in the run
recorded earlier, so the change gains the small build less than one point.

The tracker checker also profiles the XTS write stream of
``perf_xts_bandwidth`` and prints the mean cycle, counted from the entry's
reservation, at which each step of an XTS write ends. On the large build
the 64 entries must turn over within about 72 cycles on average to keep up
with the channel, and the memory B alone takes about 45 of them.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Step, large build
     - Before the shorter write path
     - Before the input registers
     - Now
   * - Inserted after the region lookup
     - 2.0
     - 2.0
     - 2.0
   * - Key answer
     - 8.0
     - 7.0
     - 7.0
   * - Write data complete
     - 2.0
     - 2.0
     - 2.0
   * - Tweak done
     - 18.0
     - 16.0
     - 16.0
   * - Encryption issued
     - 19.0
     - 17.0
     - 18.0
   * - Ciphertext landed
     - 29.2
     - 26.2
     - 27.2
   * - Memory write requested
     - 31.2
     - 19.1
     - 19.1
   * - Last memory W beat
     - 35.3
     - 27.2
     - 28.2
   * - Memory B
     - 83.3
     - 75.5
     - 76.4
   * - Response
     - 84.3
     - 75.5
     - 77.4
   * - Entry free
     - 85.3
     - 76.5
     - 78.4

The side-lane results now pass a register before they reach the entries,
which moves the encryption of an XTS write one cycle later, and the decoded
memory B entry passes another, which moves the response one cycle after
memory's B. The last column was measured by ``perf_xts_bandwidth`` on the
large build (seed hematite), where XTS writes then reached 91.1% of bypass.

On the small build an entry is freed 118.7 cycles after its reservation on
average, but that stream is bound by the channel, not by the 24 entries.

The metadata engine checker prints, at the end of every top-level run that
walked or wrote back metadata, the number of walks and of write-back chains
with their mean time in cycles. A walk is timed from its start in a slot to
its end, so a walk that became stale and ended early counts with its short
time. A chain is timed from the cycle its victim enters the eviction buffer
to its end. Give ``+mde_trace`` to the testbench binary to print every walk
and chain as it starts and ends, with a status line every 10,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run, small build
     - Walks, mean cycles
     - Chains, mean cycles
   * - ``perf_ctr_distinct`` (passed, 259,128 cycles)
     - 298, 433.4
     - 60, 1,747.3
   * - ``meta_walk_chain_pristine_node`` (passed, 134,779 cycles)
     - 146, 805.4
     - 74, 2,749.4
   * - ``walk_vs_sibling_eviction`` with ``+mde_trace``, counted from the
       trace up to the progress assertion near cycle 133,500
     - 1,448, 303.6 (44 that installed lines, 9,526.8)
     - 22, 5,041.8

These figures come from the small build's testbench run on its own with
``dv/tb/run_test.sh`` and ``KNOWN_FAILURE_CYCLE_CAP=0``, the way ``make
test-one BUILD=small TEST=<test>`` runs it. The first row was taken again
on this tree with the same figures, the second on this tree, and the last
one on the walk slots before a read offered to memory
was held until taken. The large
build was not run.
A write-back test that stops at the progress assertion prints no figures,
because a stopped run ends before the checker's final report, so the last
row was counted from the trace. Most walks in these runs are short ones that
became stale while the chain ran, and the chains are long because every
chain level waits for its tag-key derivation.

The checker profiles the counter-mode writes of ``perf_ctr_bandwidth`` in the
same way, once for the whole-line write stream and once for the writes of the
even mix. A stream ends when the tracker has held no entry for two cycles,
and a stream of fewer than 2,048 writes, such as the warm-up fill, is not
printed. The write op computes the keystream and the ciphertext on the data
lanes, and the GHASH result is the cycle in which the line's tag is complete.
The figures below come from ``perf_ctr_bandwidth`` on the large build (seed
titanite): before the early page-key lookup, with it, and for the mix also
with write lookups ahead of reads. The write stream has no reads, so the
last change leaves it as it is.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - Step, large build
     - Writes, before
     - Writes, now
     - Mix, before
     - Mix, early key
     - Mix, now
   * - Inserted after the region lookup
     - 2.0
     - 2.0
     - 2.0
     - 2.0
     - 2.0
   * - Write data complete
     - 2.0
     - 2.0
     - 2.0
     - 2.0
     - 2.0
   * - Counter answer
     - 9.0
     - 9.2
     - 14.6
     - 17.1
     - 9.6
   * - Key answer
     - 15.0
     - 7.0
     - 20.6
     - 7.3
     - 7.3
   * - Increment answer
     - 19.0
     - 13.2
     - 24.6
     - 21.1
     - 13.6
   * - Write op picked
     - 22.0
     - 15.2
     - 28.0
     - 24.0
     - 16.3
   * - Ciphertext landed
     - 31.0
     - 24.2
     - 37.7
     - 33.8
     - 25.9
   * - Memory write requested
     - 24.0
     - 16.2
     - 30.3
     - 25.2
     - 17.5
   * - Last memory W beat
     - 30.9
     - 24.8
     - 36.2
     - 32.3
     - 24.4
   * - GHASH result
     - 35.0
     - 28.2
     - 42.6
     - 38.7
     - 30.7
   * - Tag sent
     - 36.0
     - 29.2
     - 43.6
     - 39.7
     - 31.7
   * - Memory B
     - 80.0
     - 74.0
     - 87.4
     - 83.6
     - 75.6
   * - Response
     - 81.0
     - 75.0
     - 88.4
     - 84.6
     - 76.6
   * - Entry free
     - 82.0
     - 76.0
     - 89.8
     - 85.6
     - 77.6

A write looks up its page key beside its counter, under the major that an
earlier write answer of its page returned (see the counter-mode writes in
``doc/interface.rst``), so its key answer no longer waits for its counter
answer. A write op is picked in the cycle after the J0, from the page key
read for that J0, and the write asks for memory in the cycle after its pick.
The write is answered in the cycle after memory's B, because the decoded B
entry passes a register before it reaches the entries, and only once the
metadata engine has taken its tag, which happens long before the B.

With the early key lookup alone, the counter answer of a write in the mix
came 7.9 cycles later than in the write stream, because reads and writes
share the metadata engine's lookup port. Write lookups now go ahead of read
lookups, and a waiting read goes after four write lookups in a row. The
write steps of the mix are now within 2.5 cycles of the write stream, but
the mix only went from 85.0% to 85.4% of bypass. A counter-mode read
fetches its line only once its page key is ready, and it looks up that key
after its counter answer, so the wait at the lookup port has largely moved
from the writes to the reads.

A whole-line write to a page whose major the tracker has seen now sends no
counter lookup at all. It looks up its page key at insert, increments under
that major once its data is in, and the metadata engine checks the major in
the same operation (see the counter-mode writes in ``doc/interface.rst``).
After the warm-up, only the reads of ``perf_ctr_bandwidth`` use the lookup
port. The checker also profiles the counter-mode reads of a stream, with the
same stream rules, and counts the writes that had a counter lookup. None of
the writes below had one. The figures come from ``make test-one BUILD=large
TEST=perf_ctr_bandwidth TB_COVERAGE=0`` and the same on the small build
(seed titanite). The read stream and the mix of the large build reach 99.9%
and 94.5% of bypass, and the write stream 97.2%. The small build reaches
98.5%, 100.0% and 100.0%.

.. list-table::
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Write step
     - Writes, large
     - Mix, large
     - Writes, small
     - Mix, small
   * - Inserted after the region lookup
     - 2.0
     - 2.0
     - 2.0
     - 2.0
   * - Write data complete
     - 2.0
     - 2.0
     - 5.1
     - 5.0
   * - Key answer
     - 7.0
     - 7.3
     - 7.0
     - 7.1
   * - Increment answer
     - 11.0
     - 11.3
     - 11.1
     - 11.1
   * - Write op picked
     - 13.0
     - 13.8
     - 13.1
     - 14.5
   * - Memory write requested
     - 14.0
     - 15.2
     - 14.1
     - 15.6
   * - Last memory W beat
     - 21.9
     - 22.4
     - 52.5
     - 72.5
   * - Ciphertext landed
     - 22.0
     - 23.6
     - 25.1
     - 30.1
   * - GHASH result
     - 26.0
     - 28.6
     - 29.1
     - 37.4
   * - Tag sent
     - 27.0
     - 29.6
     - 30.1
     - 38.4
   * - Memory B
     - 71.0
     - 73.7
     - 105.0
     - 131.7
   * - Response
     - 72.0
     - 74.7
     - 106.0
     - 132.7
   * - Entry free
     - 73.0
     - 75.7
     - 107.0
     - 133.7

.. list-table::
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Read step
     - Reads, large
     - Mix, large
     - Reads, small
     - Mix, small
   * - Inserted after the region lookup
     - 2.0
     - 2.0
     - 2.0
     - 2.0
   * - Counter lookup picked
     - 3.0
     - 3.0
     - 3.0
     - 3.0
   * - Counter answer
     - 9.0
     - 10.8
     - 9.0
     - 9.2
   * - Key answer
     - 15.0
     - 17.2
     - 15.0
     - 15.3
   * - Memory read requested
     - 16.0
     - 18.6
     - 16.0
     - 16.4
   * - Last memory R beat
     - 66.0
     - 67.6
     - 86.1
     - 69.0
   * - Response picked
     - 67.0
     - 69.6
     - 101.1
     - 69.1
   * - Tag check passed
     - 69.0
     - 70.6
     - 89.1
     - 72.0
   * - Entry free
     - 71.0
     - 73.6
     - 108.7
     - 80.1

A read's response can be picked before its tag check, and its beats leave
only once the check has passed. On the large build a
read of the mix now waits 1.8 cycles longer for its counter answer than in
the read stream, and a write of the mix is freed 2.7 cycles later than in the
write stream. On the small build the channel sets the pace, so the memory W
and B steps of the mix come later than in the write stream while the mix
still runs at the channel's rate.

Leakage
=======

``make leakage`` checks the masked derivation unit (``cie_mdu``) with
fixed-vs-random TVLA on a Verilator toggle-count model. The model counts the
bits that change from one clock edge to the next, with zero delay. It is a
transition model and not a glitch model: glitches, early evaluation, wire
coupling and the cells of a netlist are not modelled, so a pass does not
show that the unit is free of leakage on silicon.

The target is not part of ``make ci`` because it takes longer than a few
minutes (see the results below).

Harness
-------

``dv/leakage/cie_leak_tb.sv`` places the unit beside the Trivium DRBG of
the randomness unit (``cie_rng_drbg``, one instance in the small build and
two in the large build), which supplies its masks in every cycle. The DRBG
is seeded once by the testbench after reset, and its reseed interval is
held at the largest value so that the masks never pause in a run. The C++
driver ``dv/leakage/cie_leak_main.cpp`` runs the jobs and counts the
toggles.

Every trace is one session-key derivation: a DERIVE job of two blocks,
D(0) and D(1), with a fixed domain and object. Sample 0 is the clock edge
that accepts the job, and the last sample is the edge that presents the
session key on ``mdu_pkc_key_o``. Every session key is compared with
OpenSSL, and a run fails if any trace is longer or shorter than the first.

A sample is the number of bits that changed at that edge, stored as a
little-endian ``uint16`` in ``build/leakage/<build>/traces_<run>.u16``,
with the set of each trace in ``sets_<run>.u8``. Counted are all variables
that Verilator keeps in the scopes under ``u_mdu`` when it is run with
``--public-flat-rw``: the unit's ports, flops and named combinational nets,
those of its S-box and DOM multipliers included. The driver walks the scope
tables from C++, skips parameters and masks the unused bits of each storage
word. A value that the RTL never names (a subexpression inside an
assignment) is not counted. The list with the width of each variable is
written to ``build/leakage/<build>/signals.txt``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Trace model
     - Large build
     - Small build
   * - Shares
     - 3
     - 2
   * - Counted variables and bits
     - 242, 10,668 bits
     - 238, 8,178 bits
   * - Cycles per trace
     - 510
     - 510

Fixed and random sets
---------------------

The fixed set uses one fixed working key, and the random set a new random
key for every trace. The public blocks are the same in both sets. The
working key is the unit's long-lived secret, and an attacker who can start
derivations would collect traces of it under public inputs that they know
or choose. Fixing the public input and varying the key makes every
key-dependent value differ between the sets, the masked key schedule
included. A fixed-vs-random public input under one key would leave the key
schedule identical in both sets and could not see it.

The two sets are interleaved at random, 50,000 traces per build. The key is
split into fresh shares for every trace by the testbench's generator
(xoshiro256**), as the key store's refresh would leave it, and the unit's
S-box and refresh masks come from the DRBG. The generator and the DRBG are
seeded from the named seeds in ``dv/leakage/leakage.mk``.

Test
----

Welch's t is computed at every sample with NumPy and SciPy
(``scipy.stats.ttest_ind`` with unequal variances), both installed from
PyPI into ``build/leakage/venv`` by the target. Both builds are tested at
first order. The large build is also tested at second order: every sample
is centered on the mean of its own set, and Welch's t is computed on the
product of every pair of samples at most 8 cycles apart, each sample with
itself included. The S-box has four register stages, so a window of twice
that covers every pair of values that the shares of one byte produce on
their way through the DOM multipliers, together with the bytes that enter
just before and after it.

Test window
-----------

The session key is the unit's specified output. The architecture lets only
a finished session key leave the unit, recombined, and places the one share
recombination at that output. In the fixed set that key is always the same
and in the random set it changes, so the toggles of the released key and of
the net that forms it differ between the sets at any mask quality. A t-test
on that cycle measures the key, not the masking. The test window therefore
runs from cycle 0, the edge that accepts the job, to the last cycle before
the one that presents the session key. The driver ends every trace on the
edge at which ``mdu_pkc_key_valid_o`` is asserted, so the window is every
sample but the last. At second order the window holds every pair of samples
that leaves out that last cycle. The |t| of the result cycle is still
computed and printed beside the verdict as a stated limit of the check.

A run passes when every |t| inside the window is below 4.5. A missing or
short trace file, a trace count other than 50,000, a trace with no cycle
before the result, an unparsed run summary, a session key that disagrees
with OpenSSL or a trace of the wrong length fails it.

Zero-mask control
-----------------

To show that the check can fail, the same run is repeated with every mask
at zero: the testbench replaces the DRBG output at the unit's mask input
with zeros and loads the key with share 0 equal to the key and every other
share zero. The design is unchanged. The control must reach 4.5 at first
order inside the same window, and ``make leakage`` fails if it does not.

Results
-------

The figures below were measured by ``make leakage-large`` and then ``make
leakage-small``, one after the other on a shared machine whose load average
was about 20, with 50,000 traces per run. ``make leakage-summary`` prints
them again from the verdict files. The large build took 24 minutes and the
small build 15 minutes, their builds and t-tests included. Earlier runs on
a less loaded machine took 10 to 13 minutes per build. Cycle k is the k-th clock edge after the one that accepted the job, so the
window is cycles 0 to 508 and cycle 509 is the edge that presents the
session key.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Figure
     - Large build
     - Small build
   * - Max |t|, first order, cycles 0 to 508
     - 3.18 at cycle 149, passed
     - 3.57 at cycle 119, passed
   * - Max |t|, second order, pairs up to 8 cycles apart without cycle 509
     - 3.45 at cycles 353 and 359, passed
     - not run (first order only)
   * - |t| of the result cycle 509, first order, outside the window
     - 14.22
     - 15.55
   * - Max |t|, second order, pairs with cycle 509, outside the window
     - 9.85
     - not run
   * - Max |t| of the zero-mask control, first order, cycles 0 to 508
     - 596.86 at cycle 45, 488 cycles at or above 4.5, leaks as it must
     - 596.86 at cycle 45, 488 cycles at or above 4.5, leaks as it must
   * - Trace time of the masked run and of the control
     - 697.1 s and 561.6 s
     - 644.7 s and 221.9 s

``make leakage`` passes on both builds. The result cycle stays far above
4.5 on both builds. In that cycle the
session key leaves the unit recombined on ``mdu_pkc_key_o`` with
``mdu_pkc_key_valid_o``, as specified, so the figure measures the key and
is a stated limit of the check rather than a verdict on the masking. Note
that the window also leaves out every other variable's toggles in that
cycle, so a leak that showed only in the result cycle would not be seen.
An earlier run by hand with the same seeds and fewer variables counted
bounds that gap: leaving out ``mdu_pkc_key_o`` and the unit's
``recombined`` net (1,040 bits together in either build) gave a max |t| of
3.57 over every cycle on the small build, and 3.18 at first order and 3.45
at second order on the large build, result cycle included. That run is not
part of ``make leakage``.

The t-test was also run by hand on a copy of the small build's masked
traces with 3 added to cycle 200 of every fixed trace. It failed with a
|t| of 9.12 at that cycle, and it failed on a copy cut short by one sample
and on a missing trace file.

With every mask at zero the extra shares of the large build never toggle,
and both builds draw the same keys from the same seed, so the two controls
give the same figure.

To find which variables carry a leak, run the driver by hand with
``--skip=NAME`` for each variable to leave out (a name from
``signals.txt`` without the unit's path) and the t-test with
``--allow-skipped``. ``make leakage`` never leaves a variable out, and the
t-test refuses a run that did unless it is asked.

Mutants
=======

``dv/mutants/mutants.tsv`` holds the deliberate test bugs: one-line RTL
faults on lines drawn once with ``shuf`` by ``dv/mutants/draw.py``, half in
control logic, each with the test expected to catch it. ``make mutants``
applies each one to a copy of the tree and runs that test. Only a failed
check, an assertion or the cycle watchdog counts as a kill. A build error or
a wall-clock time-out does not. A row that survives while its proof or
catching test is still owed is listed with its reason in
``dv/mutants/known_survivors.txt``. ``make mutants`` reports it and counts it
neither as killed nor as waived.

Each draw names its seed, its files and the unit testbench that must catch
its rows. The rows of the metadata engine, the metadata cache, the
re-encryption job and the register file's lockdown, fault log and counters
(M66 to M79), those of the page-key cache's derivation queues, chain
turn, reserved tree-key share and prefetch port (M80 to M86), and those of
the metadata engine's walk slots, chain slots, pending fetches and tree
generation checks (M87 to M99) were drawn from the tree at that time as
follows.

.. list-table::
   :header-rows: 1
   :widths: 14 54 10 10 12

   * - Seed
     - Files
     - Rows
     - Test
     - Result
   * - tourmaline
     - ``rtl/mde/cie_mde.sv``, ``cie_mde_evb.sv``, ``cie_mde_mem.sv``,
       ``cie_mde_walk.sv``
     - M66 to M69
     - ``mde``
     - 4 killed
   * - corundum
     - ``rtl/mdc/cie_mdc.sv``, ``cie_mdc_lines.sv``, ``cie_mdc_tags.sv``
     - M70, M71
     - ``mdc``
     - 2 killed (M70 by the write-back cycle check)
   * - wollastonite
     - ``rtl/tracker/cie_tracker_reenc.sv``
     - M72 to M75
     - ``trk``
     - 3 killed, M74 proved by eqy
   * - sillimanite
     - ``rtl/regs/cie_lockdown.sv``, ``cie_fault_log.sv``,
       ``cie_counters.sv``
     - M76 to M79
     - ``regs``
     - 4 killed
   * - labradorite
     - ``rtl/pkc/cie_pkc_queue.sv``, lines of the two derivation queues
     - M80, M81
     - ``pkc``
     - 2 killed
   * - anorthite
     - ``rtl/pkc/cie_pkc_queue.sv``, lines of the chain-first turn
     - M82
     - ``pkc``
     - 1 killed
   * - sanidine
     - ``rtl/pkc/cie_pkc.sv``, lines of the reserved tree-key share
     - M83, M84
     - ``pkc``
     - 2 killed
   * - microcline
     - ``rtl/pkc/cie_pkc.sv``, lines of the prefetch port
     - M85, M86
     - ``pkc``
     - 2 killed
   * - epidote
     - ``rtl/mde/cie_mde_walk.sv``, ``cie_mde_walks.sv``, lines of the
       walk slots
     - M87 to M89
     - ``mde``
     - 2 killed, M88 did not build
   * - pyrophyllite
     - ``rtl/mde/cie_mde_walk.sv``, ``cie_mde_walks.sv``, lines of the
       walk slots
     - M99
     - ``mde``
     - 1 killed
   * - axinite
     - ``rtl/mde/cie_mde_chain.sv``, lines of the chain slots
     - M90 to M92
     - ``mde``
     - 3 killed
   * - lawsonite
     - ``rtl/mde/cie_mde_walks.sv``, lines of the pending-fetch table
     - M93 to M95
     - ``mde``
     - 3 killed
   * - margarite
     - ``rtl/mde/cie_mde_chain.sv``, ``cie_mde_evb.sv``, ``cie_mde_tree.sv``,
       ``cie_mde_walk.sv``, ``cie_mde_walks.sv``, lines of the tree
       generation
     - M96 to M98
     - ``mde``
     - 3 killed

For example, the first draw is
``python3 dv/mutants/draw.py --seed tourmaline --count 4 --test mde`` with
the four files. The page-key cache draws took two rows each with
``--match`` set to the names of the feature's signals (for the queues,
``(order|chain)_(push|head|tail|count|member)`` and ``push_(valid|chain|entry)``
on lines without ``pop_`` or ``chain_run``, for the turn,
``chain_run|pop_chain|pop_order|CHAIN_RUN``, for the share,
``reserved|upper_|RESERVE``, and for the port, ``prefetch|mde_key_req``).
Every line of the turn counts as control logic, so its data half drew
nothing and it has one row. They were drawn from the cache after its
derivation queues and derivation job were split into ``cie_pkc_queue.sv``
and ``cie_pkc_derive.sv``. That split moved M41, M55, M56 and M57, which
``run.py --follow`` found, and M42, which was set by hand on the pin and
flag loop that it held before. M66 survived the metadata engine testbench until it was
made to compare the engine's fetch and write counts with the requests its
memory model takes.

The metadata engine draws took three rows each with ``--count 3 --test mde``.
Their ``--match`` patterns were
``^(?!.*(generation|entry_|join|fetch|offer_|rbeat)).*$`` for the walk slots,
``^(?!.*(generation|gen_q)).*$`` for the chain slots,
``entry_|join|fetch_|offer_|rbeat`` for the pending-fetch table, which is
kept in ``cie_mde_walks.sv``, and ``generation|gen_q|entry_fresh`` for the
generation checks. Every row ran with ``make mutants`` two at a time, each
in 178 s to 268 s of wall-clock time. The engine's checker stopped M87, M93,
M94, M95, M97 and M98, and the bench's own checks failed the others
(M89 in fetch_verified). M88, the walk slot loop run one slot past the last,
did not build, because Verilator rejects its out-of-range selections, and it
left the table, as M22 had. One more walk slot row, M99, was then drawn with
its own seed and the same pattern (``--count 1``), and the bench's checks
killed it in 214 s. These rows keep the text of the engine as it was
drawn. When its rewrite lands, each row must be followed by hand to the line
that does the same job.

Five rows that had left the table were put back at its end with their first
id and fault: M20, M26, M30, M50 and M52. Each had been dropped as gone once
its text appeared on more than one line of its file, although the line was
still there, and M20 had been waived and M26 proved before they were
dropped. Their lines are now found by line number, and ``make mutants``
reports a row whose text is on several lines as MOVED instead of dropping
it. M30 is killed by the register file testbench's partial-strobe test, M50
by the metadata cache testbench, and M26 and M52 are proved by eqy on the
small build. M20 was proved by eqy on both builds and then left the table
again, because the registered write response pick replaced its loop with a
read through the held entry index. The rows M01, M02, M10, M13 and M39 left because later work removed or
rewrote their lines, and M22 because it did not build. No recorded run shows
any of these six surviving, so they were not put back.

A row may change its catching test to a faster one that kills it, and
never its fault. M30 is caught by the register file testbench's partial-strobe
test instead of a top-level test. The tracker testbench runs all 23 of its
tests in every row, and its build compiles at -O0, so its large build alone
runs for about 150 CPU seconds. Seven of its rows moved to top-level tests,
each of which kills its row and passes without the fault. The CPU times
below come from ``make mutants``, the old ones from the whole run on three
job slots and the new ones from runs of these rows alone beside it.

.. list-table::
   :header-rows: 1
   :widths: 12 40 16 16 16

   * - Row
     - New catching test
     - Old CPU s
     - New CPU s
     - Verdict
   * - M62
     - ``ctr_smoke``, small build
     - 103
     - 37
     - killed
   * - M63
     - ``ctr_smoke``, large build
     - 421
     - 56
     - killed
   * - M64
     - ``ctr_smoke``, small build
     - 106
     - 39
     - killed
   * - M65
     - ``mixed_return_paths``, large build
     - 228
     - 56
     - killed
   * - M72
     - ``ctr_overflow_two_writes``, small build
     - 78
     - 45
     - killed
   * - M73
     - ``ctr_overflow_two_writes``, large build
     - 205
     - 88
     - killed
   * - M75
     - ``ctr_overflow_two_writes``, large build
     - 211
     - 76
     - killed

``ctr_smoke`` does not catch M65. M74 survives the tracker testbench and
is proved equivalent by eqy (``dv/mutants/eqy/M74.eqy`` and
``M74.reenc.eqy``), under the assumption, asserted by ``cie_aes_checker``,
that the AES pipeline returns every lane tag unchanged. M43 left the table when the page-key
cache's derivation pick was rewritten to load from registered state.

Proof under the key store protocol
----------------------------------

M57 lets a zeroize withdraw the counter-mode entries and waiters of its
slot only when the slot's generation also moves (``kill_gen`` in
``cie_pkc.sv`` becomes ``kill_xts && gen_moved``). No legal stimulus can
tell the two apart, because the key store moves a slot's generation in the
cycle of its zeroize. The generation also moves in the cycle after a tree
initialization, when ``kill_gen`` differs, but the cache's own copy of the
initialization withdraws the same entries and answers in that cycle.

The row is proved on the large build, the build it names, by
``dv/mutants/seq/M57.ys``, which ``make mutants`` runs with Yosys instead of a
test. The script reads the cache and its faulty copy flattened, with the
four RAM wrappers as black boxes, matches the two sides by name and shares
the logic whose inputs are the same nets. A pair of RAM wrappers is shared
only when every input of the pair is the same net. ``equiv_induct`` then
proves by induction that every other matched net, register and output is
equal. The two nets that carry ``kill_gen`` (listed in ``M57.blacklist``)
are left out of the match, because they do differ. The protocol is bound
into both sides as assumptions by ``cie_m57_protocol.sv``, and the key
store checker asserts each of them in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Assumption at the cache's ports
     - Assertion in ``cie_keystore_checker``
   * - In reset, every generation is zero, and no zeroize and no tree
       initialization arrive.
     - generations held at zero in reset, no broadcast in reset
   * - A zeroize names a slot below ``SLOTS``.
     - a zeroize names a slot that exists
   * - Out of reset, a slot's generation advances by one in the cycle of its
       zeroize and in the cycle after a tree initialization, and holds in
       every other cycle.
     - generation advances on every zeroize and tree initialization

The cache's ``ks_pkc_gen_i``, ``ks_zeroize_valid_i``, ``ks_zeroize_slot_i``
and ``mde_tree_init_i`` are the nets that the key store drives or reads, as
the port connections of ``cie_top.sv`` show. The checker starts its reset
properties at the second reset edge, so the first reset cycle is not
checked in simulation. ``equiv_induct`` shows that two sides that agree in
one cycle agree in the next. That they agree in a reset cycle is not part
of the proof. It follows because the protocol then holds every generation
at zero with no zeroize, so ``kill_gen`` is zero on both sides, provided
that both sides start from the same state. ``make mutants MUTANTS=M57``
proved the row in 196 s (163 CPU s) on the shared machine. A copy of the
script for the small build, run by hand and not kept, proved the row there
as well. As a control, that copy with the generation assumption taken out
left 18 points unproved (``kill_ctr`` of the 17 slots and the waiters' late
unpin). With the two new assertions,
tree_slot_zeroize_starts_init, ctr_lockdown, tree_init_under_traffic and
zeroize_under_write_load passed on both builds (plain testbenches,
``TB_COVERAGE=0``). No other top-level test was run with them.

Formal proofs
=============

``make formal`` runs five SymbiYosys proofs of four properties over the AXI
front end and the transaction tracker (``dv/formal``). Every other unit is cut away. The
region lookup, the memory port, the page-key cache, the metadata engine, the
AES pipeline and the GHASH unit are replaced by stand-ins in the harness
``cie_formal_top``, which answer from free inputs under the assumptions
listed below. The real AES side-lane arbiter is kept, with the page-key
cache side idle. The proofs use their own build package
(``dv/formal/cie_build_pkg.sv``): the small build's 128-bit data path, two
AXI IDs (``AXI_ID_W`` = 1), eight tracker entries and two re-encryption
slots. Eight entries is the least the tracker accepts with two job slots,
because its lane tags must name a job slot and an op.

Each property is written twice over the same helper state: as a
one-expression immediate assertion for Yosys, and as concurrent SVA for
Verilator. Both checkers are built into the top-level testbench, so every
top-level test checks them: the LLC-level checker ``cie_formal_llc_props``
is bound into ``cie_axi_front`` and the tracker-level checker
``cie_formal_line_props`` into ``cie_tracker``.

The tracker-level checker follows every line in a slot of its own, from the
cycle the line enters the tracker until its last read beat or its write
completion is taken by the front end. A tracker entry can be freed once its
line's answer has moved to the response stage, before the front end has
taken it, and can then take a new line. The checker therefore never keys a
line by its entry. Lines of one ID are ordered by their insertion, and a
counter answer, which names an entry, goes to the latest line inserted into
that entry. The checker has ``TRACKERS`` + 16 slots in simulation and eight
in the proofs, and it fails if a line arrives while every slot is open.
Nothing is asserted about when an entry takes its next line.

To show that the bound checker can fail in simulation, M45 (the tracker
stream's read valid reset to one) was applied to a scratch copy and the
small build's bypass_smoke run on it. It stopped at 30 ns on
``p_line_once_r``, a read beat with no open line of its ID. With both
checkers bound, every case of ``dv/tests/cases/tests.txt`` that is not a
known failure (83 runs per build) passed on plain testbenches
(``TB_COVERAGE=0``) of both builds, each run through ``dv/tb/run_test.sh``.
The known failures were not run with the tracker-level checker bound.

Two parts hold only under the stand-ins
and are switched off in simulation: the tag compare of the release
property and the beat data check of the order property. In simulation the progress bounds
of both checkers are the specification's longest wait of a counter-mode
request (``CTR_REQUEST_BOUND`` of the page-key cache package), because a
line may wait that long with no tracker step in between, and the LLC
checker follows up to ``TRACKERS`` + 24 open bursts.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Property
     - Statement
     - Checked at
   * - release
     - An OKAY read beat of a counter-mode line leaves the tracker only after
       the metadata engine answered its counter lookup with CTR_OK and,
       unless the counter is (0, 0), only if its stored tag equals the
       computed tag. Under the stand-ins every cipher and hash result is
       zero, so the computed tag is zero for every line.
     - tracker to front end, read beats
   * - order
     - Read lines and write completions of one ID leave the tracker in the
       order their requests entered it (run descriptor and burst end
       compared with the oldest open line of the ID). At the LLC port every
       R beat of a bypass line carries the line and chunk of its own beat
       address, and every beat and B of an error burst is SLVERR.
     - both
   * - once
     - No R beat, B, read line or write completion without an open request
       of its ID, RLAST exactly on the burst's last beat, B only after the
       burst's last W beat, and a free checker slot for every line that
       enters the tracker.
     - both
   * - progress
     - While any tracker line is open, the tracker takes a step on its own
       ports at least once every ``QUIET_BOUND`` cycles: a memory request
       or W beat, a key or counter lookup, an increment, a tag write, an
       AES, side-lane or GHASH op, a read beat or a write completion.
     - tracker ports

The assumptions about the neighbours are stated beside them in
``cie_formal_top.sv`` and ``cie_formal_mem.sv``:

* The memory answers only accesses that are open, counts read beats per ID
  in beat order, returns every open read beat and B within ``LIMIT``
  cycles of waiting, and takes W beats only behind their AW. It can
  interleave IDs, reorder accesses and answer with an error.
* The page-key cache and the metadata engine answer only open lookups,
  within ``LIMIT`` cycles, with any status except the reserved one. A
  minor increment is answered OK or RETRY exactly two cycles after it is
  taken, never OVERFLOW, so no re-encryption job starts. Commits and tag
  reads are never taken.
* The AES lanes answer exactly eight cycles after issue, with the post
  whitening read one cycle earlier, and the GHASH data port two cycles
  after issue. Both return zero.
* The region lookup answers two cycles after the front end with a policy
  fixed per line for the whole run (bypass, XTS or counter mode) and a free
  access fault per request. No zeroize arrives.
* The LLC holds every valid and payload until it is taken, sends W beats
  only after their AW with WLAST on the last, sends owed W beats and takes
  R and B within ``LIMIT`` cycles, and keeps to the limits below.

``LIMIT`` is 1 cycle, except in the one-burst order proof and the progress
proof, which must reach deeper and take 0 (an answer in the cycle after the
request) and one burst at a time. The LLC uses four lines (addresses below
0x100), full-width beats aligned to 16 bytes, lengths up to 4 beats, at most two
open bursts per ID and direction and at most two open bursts in all. Write
data is zero, strobes are free. Every register starts at zero before the
reset cycle (``zinit -all``), so power-on contents of the data path are
not explored.

The progress proof narrows this further to reach a useful depth: one
single-beat burst at a time and increments answered OK only. A metadata
engine that kept answering RETRY would send a write back to its lookup
forever, so no bound holds without that assumption. ``QUIET_BOUND`` is 12
cycles, above the eight-cycle AES latency that is the longest legal wait
with prompt neighbours. A bound on the whole life of a line was tried
first and dropped: a single counter-mode read with prompt neighbours takes
about 30 cycles from acceptance to its R beat and a partial counter-mode
write more than 40, beyond the depth a run can reach in a few minutes. In
simulation the step bound is 4,096 cycles, and two watchdogs also bound
the life of every line and every burst to 16,384 cycles.

Results
-------

Every proof of ``make formal`` is bounded (``abc bmc3``). ``abc pdr``
on the first version of the harness had not converged after six minutes,
and the bounded runs slow down about twofold per step past step 13 while
two bursts can be open. A bounded proof covers only the traces up to its
depth. With two bursts open, no OKAY R beat of a bypass line reaches the LLC
port within 16 steps, so the two-burst order proof checks the tracker-side
line order and the error responses only, and the one-burst order proof
checks the beat addresses at the LLC port. The progress proof at depth 36
checks every quiet stretch that starts before step 24.

.. list-table::
   :header-rows: 1
   :widths: 16 18 66

   * - Proof
     - Result
     - Deliberate fault applied to a scratch copy, never committed
   * - release
     - bounded to depth 16
     - M63 (the tracker entries take a failed counter answer as good and a
       good one as failed) fails at step 12, also with the slot-based line
       checker.
   * - order
     - bounded to depth 16
     - M12 and M06 pass at this depth (see above).
   * - order_burst
     - bounded to depth 20
     - M12 (the front end's read data fill compare inverted) fails at step
       18. The tracker's read beat index flipped on its way to the front end
       fails at step 16.
   * - once
     - bounded to depth 16
     - M45 (the tracker stream's read valid reset to one) fails at step 2,
       also with the slot-based line checker.
   * - progress
     - bounded to depth 36
     - M64 (a counter answer never marked as answered) fails at step 21.

The M rows are those of ``dv/mutants/mutants.tsv``, applied by their old
and new text. M12, M06 and M64 were run against the checker that followed
lines by their tracker entry and have not been run again against the
slot-based one. ``make formal`` runs the five proofs on ``FORMAL_JOBS`` job
slots (4 unless given). With ``FORMAL_JOBS=2`` on a shared machine whose
load average was about 20, the whole run took 10 minutes 40 seconds, and
the five proofs took 44, 98, 77, 100 and 103 seconds of process time
(release, order, order_burst, once, progress, as sby reports them). The
once proof of the entry-keyed checker took 102 seconds of process time
under the same load, and ``make formal`` with that checker took 141 seconds
on four slots of an idle machine in ``.ci/run``. The slot-based checker has
not been timed on an idle machine.

Unbounded proofs
----------------

``make formal-prove`` tries to prove release, order and once without a
bound, by k-induction (``mode prove`` with ``smtbmc yices``) at depth 8,
each with a 600-second limit. It is not part of CI. The checker adds helper
invariants of its own slot table, asserted in these runs
(``FV_INVARIANTS``): no line is older than itself, any two open lines are
ordered one way exactly, a latest line is open, and no two latest lines
name one entry. No invariant relates the checker to the tracker's own
state, because the harness names only the tracker's ports. A task that ends
in anything but PASS fails the target, an induction that does not close
included.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Proof
     - Result of ``make formal-prove`` on ``FORMAL_JOBS=1``, load average
       about 20
   * - release
     - Undecided, TIMEOUT at 600 s. The base case passed to depth 8 in
       2 minutes. The induction step, which counts down from step 7, was at
       step 4.
   * - order
     - Undecided, TIMEOUT at 600 s. The base case passed to depth 8. The
       induction step had reached step 0, its last, after 7 minutes.
   * - once
     - Undecided, UNKNOWN after 5 minutes. The base case passed to depth 8,
       and the induction step failed. Its counterexample starts from a
       state that is free apart from the asserted invariants, not from a
       reachable one, and breaks the LLC-level clause (an R beat or B with
       no open burst of its ID).

A release run by hand at depth 4 passed its base case and failed its
induction step in one minute on the release assertion, again from such a
free state. A release run by hand with ``abc pdr`` in place of k-induction
reached frame 5 without converging and stopped at its 30-minute limit.
No property is proved without a bound. An induction that closes would need
invariants tying the checker's open lines to the tracker's entries, its
response queues and the front end's burst state, which this harness does
not name.

Cover points
============

The cover points are cover properties in the modules of ``dv/coverage``,
which are bound into the top-level testbench's design and compiled only into
the coverage build (the default of ``make test``). Each one counts the cycles
in which its condition holds over the passing top-level runs of a build.
``make coverage`` reports every point of each build as hit or missed, and a
missed point fails it. The sizes 5 and 6 exist only in the large build,
whose data path is 64 bytes wide. Verilator merges the cover points of a
generate loop into one, so every point is written out on its own.

.. list-table::
   :header-rows: 1
   :widths: 38 20 42

   * - Cover point
     - Bound into
     - Cover properties
   * - Every burst type and size, every WRAP length, INCR lengths 1, 2 to 16
       and over 64 beats, unaligned starts
     - ``cie_top``
     - ``cp_aw_burst_*``, ``cp_aw_size_<n>``, ``cp_aw_wrap_<n>_beats``,
       ``cp_aw_incr_*``, ``cp_aw_unaligned_start`` and the same for AR
   * - A read waiting behind a write on its line, a write waiting behind
       reads, overlapping reads of one line
     - ``cie_tracker``
     - ``cp_read_waits_behind_write``, ``cp_write_waits_behind_read``,
       ``cp_reads_overlap_on_line``, from the entries' line links
   * - Two runs of one WRAP burst on one line
     - ``cie_top``
     - ``cp_aw_wrap_two_runs_one_line``, ``cp_ar_wrap_two_runs_one_line``: a
       WRAP burst wider than a line that starts inside a line
   * - An ID chain of more than four lines, every tracker entry in use
     - ``cie_tracker``
     - ``cp_id_chain_over_four_lines`` (a request inserted while four lines
       of its ID are held), ``cp_every_entry_in_use``
   * - The write-run queue of the front end full
     - ``cie_axi_front_wdata``
     - ``cp_write_run_queue_full``: the queue refuses runs because it holds
       16. The split offers a write run only while the queue has room, so
       the point watches the queue's ready and not a refused offer.
   * - Memory SLVERR and DECERR on reads and writes, R data interleaved
       across IDs, B responses out of order
     - ``cie_top``
     - ``cp_mem_read_slverr``, ``cp_mem_read_decerr``,
       ``cp_mem_write_slverr``, ``cp_mem_write_decerr``,
       ``cp_mem_read_interleaved``, ``cp_mem_write_b_out_of_order`` (a B
       whose write is not the oldest one outstanding). The interleave point
       exists only in the small build, because a large-build line is one
       memory beat and leaves no burst open for another ID to enter.
   * - A tag line read answered with an error (ovf_tag_line_error, where
       the re-encryption job reads it)
     - ``cie_top``
     - ``cp_mem_tag_read_error``: an R beat of ID class 1 with SLVERR or
       DECERR
   * - Reset with requests in flight in every tracker state
     - ``cie_tracker``
     - ``cp_reset_with_<flag>``, one for each control flag of an entry: the
       reset is asserted while at least one entry holds that flag
   * - A request in the first cycle after reset
     - ``cie_top``
     - ``cp_request_first_cycle_after_reset``: a request taken in the
       first cycle after reset in which AW or AR is open
   * - Every refused register write
     - ``cie_regfile``
     - ``cp_refused_*``, one for each refusal rule of the register map
       (unmapped offset, unaligned offset, read-only register and each
       register's own rules), told apart by the write and the register
       file's state in the cycle the transfer completes
   * - Every register read
     - ``cie_regfile``
     - ``cp_read_*``, one for each register and key share word, and for the
       region registers the first and the last region

These top-level tests were written for points and branches that the rest
of the suite left open. Each one checks its results against the reference
model, and the cycle counts are those of one run on each build.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - What it checks
     - Cycles (large, small)
   * - reg_read_every_register
     - The reset value of every readable register, then random writes to
       the base pairs (read back aligned to their area, with the enable,
       as the register model predicts), to LOCKDOWN_EN (only bits of
       existing key IDs), DEFAULT_POLICY, IRQ_ENABLE, KEY_WAIT_LIMIT and
       the health test settings, and byte-strobe writes to ENTROPY_CFG. The
       sixteen key share words read as zero before and after a LOAD, and
       the key they held (loaded with a 256-cycle reseed interval) then
       decrypts unwritten XTS lines and writes the expected ciphertext.
     - 4,670 (fails, see below), 4,239
   * - write_data_held_back
     - A 20-line burst and four single-line writes whose W beats are held
       for 400 cycles, which fills the 16-entry write-run queue. No write
       completes before its data, and every line reads back as written,
       once with W released at once and once at 30% of cycles.
     - 1,347, 1,985
   * - ctr_page_key_churn
     - One counter-mode write on each of eight more pages than the page-key
       cache's shared entries hold, then every page read back and the first
       16 again, with CNT_KEY_MISSES at least one per page.
     - 140,002, 50,731
   * - meta_one_set_writeback
     - Writes to six pages whose counter blocks fall in one set of the
       4-way metadata cache, two rounds, each followed by reads of the
       written line and an unwritten one. The data and the DRAM image
       match the model, no fault is logged and STATUS.tree_failed stays
       clear.
     - 14,318, 15,835

The figures below come from one top-level run of this tree on two job
slots (``make test-top TB_JOBS=2``), followed by ``make coverage``. The
large build's known failures were stopped at 2,000 cycles
(``KNOWN_FAILURE_CYCLE_CAP=2000``) instead of 150,000 to fit the run into
the time available, which changes no figure, because a failed run is not
counted either way. Of the 195 points of the large build 175 are hit, and
all 192 of the small build. The 20 points that the large build misses are
reads of LOCKDOWN_EN_LO, LOCKDOWN_EN_HI, TAG_BASE_LO, TAG_BASE_HI,
TREE_BASE_HI and PROT_BASE_HI and of 14 key share words, which only
reg_read_every_register makes. That test fails on the large build, because
the C reference model keeps the bits of TAG_BASE_HI and PROT_BASE_HI that
lie below the alignment of their areas, where the interface specification
and the register file read them as zero. The thresholds are 90% for each
build.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure (``make coverage``)
     - Large build
     - Small build
   * - Lines
     - 96.3% (4,713 of 4,896)
     - 96.6% (4,744 of 4,912)
   * - Branches
     - 94.4% (2,499 of 2,648)
     - 95.2% (2,519 of 2,645)
   * - Cover points
     - 175 of 195, missed
     - 192 of 192
   * - Units under 90%
     - ``mde`` lines 88.2% and branches 82.8%
     - ``mde`` lines 88.0% and branches 84.2%
   * - Page-key cache, lines and branches
     - 98.0% and 94.8%
     - 98.3% and 95.4%

The 86 passing runs of the large build and the 87 of the small build are
counted. The 24 known failures of each build, which hold most of the
write-back traffic, and the large build's reg_read_every_register are not.
Every branch arm left out of the AES pipeline's figures is fixed by a
parameter (the side lane's stages are built without decryption, and only
stage 7 is the last), so no stimulus reaches it and no unit-testbench case
was added for it. The write-run queue point was rewritten, because its old
condition, a run offered while the queue refuses it, cannot hold. The
memory R interleave point exists only in the small build.

Planned tests
=============

These tests cover features that are specified but not built yet. The design
review table names the case each one covers.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Planned test
     - What it will check
   * - derive_three_shares
     - In the large build the working key stays in three shares from
       activation to derivation, checked with the second-order TVLA run
       with varying keys.
