================================
Caen-IME interface specification
================================

Caen-IME is an inline memory encryption and integrity engine. It is placed
between the last-level cache (LLC) and the memory controller, and it looks
like memory to the LLC and like an LLC to the memory controller. Every 64-byte
line that passes through it is looked up in a physical-address region table
and handled under one of three policies:

* bypass, where the line is passed through unchanged,
* AES-256-XTS, which gives confidentiality,
* counter-mode AES-256 with a 64-bit GMAC tag per line and a counter tree,
  which gives confidentiality, integrity and replay protection.

Software controls the engine through an APB4 register port. It loads keys as
two shares, sets up the regions and the metadata areas in DRAM, and reads the
fault log, the status and the counters. A one-bit raw entropy input feeds the
health tests and the mask generator of the masked key derivation unit.

This document describes what you see at the ports and registers. It is
written so that you can build a reference model and tests from it without
reading the RTL. Physical addresses are 40 bits, a line is 64 bytes and a
page is 4 KiB in both builds. All multi-byte values in this document are
written with the most significant digit first. Byte 0 of a 16-byte AES block
is the first byte of the block as defined in FIPS 197.


Builds
======

One RTL source gives two builds. The build is selected by the build package
in the file list (``rtl/cie_large.f`` or ``rtl/cie_small.f``), and software
reads it from CAP0 and CAP1.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Parameter
     - Large build
     - Small build
   * - Data width of both AXI ports (``DATA_W``)
     - 512 bits
     - 128 bits
   * - Beats per line (``BEATS``)
     - 1
     - 4
   * - Largest AxSIZE (``BEAT_SIZE``)
     - 6 (64 bytes)
     - 4 (16 bytes)
   * - AXI ID width on the LLC port
     - 8
     - 8
   * - AXI ID width on the memory port
     - 8
     - 8
   * - Trackers (lines in flight)
     - 64
     - 24
   * - Key IDs (``KEY_IDS``)
     - 64
     - 16
   * - Tree key slot number
     - 64
     - 16
   * - Regions
     - 64
     - 16
   * - Protected window
     - 64 GiB (2^24 pages)
     - 1 GiB (2^18 pages)
   * - Tree levels in DRAM
     - 7 (L1 to L7)
     - 5 (L1 to L5)
   * - Masking order d (shares of a working key)
     - 2 (3 shares)
     - 1 (2 shares)
   * - AES data lanes
     - 4
     - 1
   * - Walk slots
     - 8
     - 4
   * - CAP0 value
     - ``0x72404040``
     - ``0x51101018``
   * - CAP1 value
     - ``0x08846200``
     - ``0x08414880``

``PAGES_LOG2`` below means 24 in the large build and 18 in the small build.


Ports
=====

The engine has one clock and one reset. Both AXI4 ports and the APB4 port are
synchronous to ``clk_i``. The entropy input ``trng_ime_bit_i`` is asynchronous
and passes through a two-flop synchronizer.

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Clock, 450 MHz on the ASAP7 reference flow
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low, asynchronous assertion
   * - ``llc_ime_awvalid_i``
     - in
     - 1
     - LLC write address valid
   * - ``ime_llc_awready_o``
     - out
     - 1
     - LLC write address ready
   * - ``llc_ime_awid_i``
     - in
     - 8
     - AWID
   * - ``llc_ime_awaddr_i``
     - in
     - 40
     - AWADDR, byte address
   * - ``llc_ime_awlen_i``
     - in
     - 8
     - AWLEN, beats minus one
   * - ``llc_ime_awsize_i``
     - in
     - 3
     - AWSIZE, log2 of bytes per beat
   * - ``llc_ime_awburst_i``
     - in
     - 2
     - AWBURST (0 FIXED, 1 INCR, 2 WRAP, 3 reserved)
   * - ``llc_ime_awlock_i``
     - in
     - 1
     - AWLOCK, ignored (exclusive writes are treated as normal writes)
   * - ``llc_ime_awcache_i``
     - in
     - 4
     - AWCACHE, ignored
   * - ``llc_ime_awprot_i``
     - in
     - 3
     - AWPROT, ignored
   * - ``llc_ime_wvalid_i``
     - in
     - 1
     - LLC write data valid
   * - ``ime_llc_wready_o``
     - out
     - 1
     - LLC write data ready
   * - ``llc_ime_wdata_i``
     - in
     - ``DATA_W``
     - WDATA
   * - ``llc_ime_wstrb_i``
     - in
     - ``DATA_W``/8
     - WSTRB
   * - ``llc_ime_wlast_i``
     - in
     - 1
     - WLAST, ignored (the burst length is taken from AWLEN)
   * - ``ime_llc_bvalid_o``
     - out
     - 1
     - LLC write response valid
   * - ``llc_ime_bready_i``
     - in
     - 1
     - LLC write response ready
   * - ``ime_llc_bid_o``
     - out
     - 8
     - BID
   * - ``ime_llc_bresp_o``
     - out
     - 2
     - BRESP, OKAY or SLVERR
   * - ``llc_ime_arvalid_i``
     - in
     - 1
     - LLC read address valid
   * - ``ime_llc_arready_o``
     - out
     - 1
     - LLC read address ready
   * - ``llc_ime_arid_i``
     - in
     - 8
     - ARID
   * - ``llc_ime_araddr_i``
     - in
     - 40
     - ARADDR, byte address
   * - ``llc_ime_arlen_i``
     - in
     - 8
     - ARLEN
   * - ``llc_ime_arsize_i``
     - in
     - 3
     - ARSIZE
   * - ``llc_ime_arburst_i``
     - in
     - 2
     - ARBURST
   * - ``llc_ime_arlock_i``
     - in
     - 1
     - ARLOCK, ignored (exclusive reads are treated as normal reads)
   * - ``llc_ime_arcache_i``
     - in
     - 4
     - ARCACHE, ignored
   * - ``llc_ime_arprot_i``
     - in
     - 3
     - ARPROT, ignored
   * - ``ime_llc_rvalid_o``
     - out
     - 1
     - LLC read data valid
   * - ``llc_ime_rready_i``
     - in
     - 1
     - LLC read data ready
   * - ``ime_llc_rid_o``
     - out
     - 8
     - RID
   * - ``ime_llc_rdata_o``
     - out
     - ``DATA_W``
     - RDATA
   * - ``ime_llc_rresp_o``
     - out
     - 2
     - RRESP, OKAY or SLVERR
   * - ``ime_llc_rlast_o``
     - out
     - 1
     - RLAST
   * - ``ime_mem_awvalid_o``
     - out
     - 1
     - Memory write address valid
   * - ``mem_ime_awready_i``
     - in
     - 1
     - Memory write address ready
   * - ``ime_mem_awid_o``
     - out
     - 8
     - AWID, class and index (see `Memory port`_)
   * - ``ime_mem_awaddr_o``
     - out
     - 40
     - AWADDR, always line-aligned
   * - ``ime_mem_awlen_o``
     - out
     - 8
     - AWLEN, always ``BEATS`` - 1
   * - ``ime_mem_awsize_o``
     - out
     - 3
     - AWSIZE, always ``BEAT_SIZE``
   * - ``ime_mem_awburst_o``
     - out
     - 2
     - AWBURST, always INCR
   * - ``ime_mem_awlock_o``
     - out
     - 1
     - AWLOCK, constant 0
   * - ``ime_mem_awcache_o``
     - out
     - 4
     - AWCACHE, constant ``0b0011``
   * - ``ime_mem_awprot_o``
     - out
     - 3
     - AWPROT, constant 0
   * - ``ime_mem_wvalid_o``
     - out
     - 1
     - Memory write data valid
   * - ``mem_ime_wready_i``
     - in
     - 1
     - Memory write data ready
   * - ``ime_mem_wdata_o``
     - out
     - ``DATA_W``
     - WDATA
   * - ``ime_mem_wstrb_o``
     - out
     - ``DATA_W``/8
     - WSTRB
   * - ``ime_mem_wlast_o``
     - out
     - 1
     - WLAST, on the last beat of every line
   * - ``mem_ime_bvalid_i``
     - in
     - 1
     - Memory write response valid
   * - ``ime_mem_bready_o``
     - out
     - 1
     - Memory write response ready, high except in reset
   * - ``mem_ime_bid_i``
     - in
     - 8
     - BID
   * - ``mem_ime_bresp_i``
     - in
     - 2
     - BRESP
   * - ``ime_mem_arvalid_o``
     - out
     - 1
     - Memory read address valid
   * - ``mem_ime_arready_i``
     - in
     - 1
     - Memory read address ready
   * - ``ime_mem_arid_o``
     - out
     - 8
     - ARID, class and index
   * - ``ime_mem_araddr_o``
     - out
     - 40
     - ARADDR, always line-aligned
   * - ``ime_mem_arlen_o``
     - out
     - 8
     - ARLEN, always ``BEATS`` - 1
   * - ``ime_mem_arsize_o``
     - out
     - 3
     - ARSIZE, always ``BEAT_SIZE``
   * - ``ime_mem_arburst_o``
     - out
     - 2
     - ARBURST, always INCR
   * - ``ime_mem_arlock_o``
     - out
     - 1
     - ARLOCK, constant 0
   * - ``ime_mem_arcache_o``
     - out
     - 4
     - ARCACHE, constant ``0b0011``
   * - ``ime_mem_arprot_o``
     - out
     - 3
     - ARPROT, constant 0
   * - ``mem_ime_rvalid_i``
     - in
     - 1
     - Memory read data valid
   * - ``ime_mem_rready_o``
     - out
     - 1
     - Memory read data ready, high except in reset
   * - ``mem_ime_rid_i``
     - in
     - 8
     - RID
   * - ``mem_ime_rdata_i``
     - in
     - ``DATA_W``
     - RDATA
   * - ``mem_ime_rresp_i``
     - in
     - 2
     - RRESP
   * - ``mem_ime_rlast_i``
     - in
     - 1
     - RLAST, ignored (beats are counted per ID)
   * - ``apb_ime_psel_i``
     - in
     - 1
     - PSEL
   * - ``apb_ime_penable_i``
     - in
     - 1
     - PENABLE
   * - ``apb_ime_pwrite_i``
     - in
     - 1
     - PWRITE
   * - ``apb_ime_paddr_i``
     - in
     - 12
     - PADDR, byte address of a 32-bit register
   * - ``apb_ime_pwdata_i``
     - in
     - 32
     - PWDATA
   * - ``apb_ime_pstrb_i``
     - in
     - 4
     - PSTRB, byte enables of a write
   * - ``apb_ime_pprot_i``
     - in
     - 3
     - PPROT, ignored
   * - ``ime_apb_pready_o``
     - out
     - 1
     - PREADY
   * - ``ime_apb_prdata_o``
     - out
     - 32
     - PRDATA
   * - ``ime_apb_pslverr_o``
     - out
     - 1
     - PSLVERR
   * - ``ime_irq_o``
     - out
     - 1
     - Interrupt, level, active high
   * - ``trng_ime_bit_i``
     - in
     - 1
     - Raw entropy bit, asynchronous


Clock and reset
===============

The whole engine runs on ``clk_i`` and has one reset. ``rst_ni`` is asserted
asynchronously. Its release is synchronized by two flops, so the internal
reset ends at the second rising edge of ``clk_i`` at which ``rst_ni`` is
high.

While the internal reset is asserted, every ready and valid output is low
(AWREADY, WREADY, BVALID, ARREADY, RVALID on the LLC port, AWVALID, WVALID,
BREADY, ARVALID, RREADY on the memory port, and PREADY), so no port accepts
or offers a transfer. ``ime_irq_o`` is low as well.

The engine accepts requests in the first cycle after the internal reset
ends. In the clock cycle that starts at the second rising edge described
above, a request presented on AR or AW is accepted at the end of that cycle.
If both are presented, both are accepted in that cycle and the AW is ordered
first (see `Acceptance order`_). An APB transfer whose setup phase is in that
cycle is also served normally.

A reset does the following:

* Every request in flight is dropped. No response is ever given for a
  request accepted before the reset, and memory accesses that were issued
  before the reset are not waited for.
* Every key slot, the tree root, the tree epoch, the metadata cache, the
  page-key cache, the fault log and every counter are cleared. Every register
  returns to its reset value.
* The health tests restart with the startup test, and the DRBG must be
  seeded again before any key can be activated.

Because the root is cleared, every line of the protected window reads as zero
in counter mode once the tree has been initialized again after the reset
(see `Tree initialization`_), whatever DRAM holds. XTS data in DRAM survives
a reset and can be read after the keys are loaded again.

The LLC and the memory controller must be reset together with the engine.
The engine forgets its outstanding memory IDs, so a memory response that
arrives after the reset for an access issued before it would be taken as a
response to a new access. Likewise the LLC must not wait for responses to
requests issued before the reset.


LLC port
========

The LLC port is an AXI4 slave. It takes bursts of every type and size that
the bus width allows, and it gives one response per burst (B) or per beat
(R), in order per ID.

Accepted bursts
---------------

The beat addresses of a burst are the ones defined in the AMBA AXI protocol
specification (section A3.4.1, "Address structure"). An INCR burst can have
1 to 256 beats and an unaligned start address. A WRAP burst wraps at the
boundary of its total size. A burst is answered with SLVERR on every beat,
with no memory access, in the following cases:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Burst
     - Condition
   * - FIXED
     - Any FIXED burst
   * - Reserved type
     - AxBURST = 3
   * - Too wide
     - AxSIZE larger than ``BEAT_SIZE``
   * - Bad WRAP length
     - WRAP with AxLEN not 1, 3, 7 or 15
   * - Unaligned WRAP
     - WRAP whose start address is not aligned to 2^AxSIZE

Such an error burst still takes all of its W beats (AxLEN + 1 of them) and
gives one B with SLVERR, or it gives AxLEN + 1 R beats with SLVERR, zero data,
and RLAST on the last. AXI4 limits a FIXED burst to 16 beats, and the answer
to a longer FIXED burst is not specified.

The 4 KiB boundary rule of AXI4 is not checked. An INCR burst that crosses a
page is handled like any other, and each of its lines is looked up at its own
address, so different lines of one burst can get different policies.

An exclusive access (AxLOCK = 1) is handled as a normal access. Its response
is OKAY, never EXOKAY, so a master sees an exclusive write fail.

Line runs
---------

Inside the engine, every burst is split into line runs in beat order. A run
is a maximal sequence of consecutive beats whose addresses lie in one 64-byte
line. A WRAP burst larger than a line that starts in the middle of a line
visits its first line twice and so gives two runs for that line.

Every run takes one tracker entry and is handled as one line request. The
runs are what the ordering rules, the hazard rules and the counters count.
An error burst is one run, or several runs of at most 64 beats each when it
has more than 64 beats.

Write data
----------

W beats are accepted only after the AW of their burst has been accepted, so
a master must not wait for WREADY before it presents AWVALID. W beats follow
the AW order, as AXI4 requires.

A beat writes the bytes of its container, which is the 2^AxSIZE-byte aligned
block on the bus that holds the beat's address, for which WSTRB is set. The
first beat of an unaligned INCR burst writes only from its start address to
the end of its container. Byte lanes outside these are never written, even
when WSTRB sets them.

Read data
---------

Every R beat carries the whole ``DATA_W``-bit chunk of the line that holds
the beat's address, placed on its usual lanes. Lanes outside a narrow
transfer therefore carry the line's other bytes, not zeros. In the large
build every R beat carries the whole line. A beat of a line answered with an
error carries zero on every lane.

RLAST is set on the last beat of the burst. RID and BID are the ID of the
request. RRESP can differ between beats of one burst, because each line is
answered on its own. The beats of one run are sent back to back, and the
engine can interleave the runs of different IDs. The LLC must accept R data
interleaved across IDs, as AXI4 allows.

Write responses
---------------

A write burst gets one B after every line of the burst has completed. BRESP is
SLVERR if any line of the burst was answered with an error, and OKAY
otherwise. The lines of the burst that had no error are still written, so a
failed burst can leave memory partly written.

A write line completes when memory has answered the line's write, or, for a
line that makes no memory access (an error or a fault), once all of its W
beats have been accepted.


Memory port
===========

The memory port is an AXI4 master. Every access it makes is one whole line,
as shown below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - AxADDR
     - Line address, bits 5:0 zero
   * - AxLEN
     - ``BEATS`` - 1 (0 in the large build, 3 in the small build)
   * - AxSIZE
     - ``BEAT_SIZE`` (6 in the large build, 4 in the small build)
   * - AxBURST
     - INCR
   * - AxLOCK, AxCACHE, AxPROT
     - 0, ``0b0011``, 0
   * - AxID[7:6]
     - Class: 0 data line, 1 tag line, 2 counter block or tree node,
       3 re-encryption
   * - AxID[5:0]
     - Index chosen by the engine (the tracker index for class 0)

The W beats of a write follow the AW order, beat 0 first, with WLAST on the
last beat of each line. A write always sends ``BEATS`` beats. In bypass the
strobes are those of the LLC write, restricted to the written bytes, and
zero for every byte the run did not write. In XTS and counter mode every
strobe is set. Tag line writes carry a strobe for each tag they update.

RREADY and BREADY are high whenever the engine is out of reset. The memory
can return R beats of different IDs interleaved, and B responses in any
order across IDs. The engine counts R beats per ID and ignores RLAST. An
RRESP or BRESP of SLVERR or DECERR is an error for the line. EXOKAY is taken
as OKAY.

The engine never issues a memory access to a line while a write to that
line is outstanding (AW issued and B not yet received), and it never issues
a write to a line while a read of that line is outstanding. Reads of one line
can overlap. A DRAM model can therefore apply every access at any point
between its address handshake and its response.


Ordering and hazards
====================

Acceptance order
----------------

AR and AW can be accepted in the same cycle, and the AW is then ordered
first. When both stay valid (valid in this cycle and in the one before) and
only one can be taken, they alternate: after an accepted AR the next choice
goes to AW, and after an accepted AW it goes to AR. An AW and an AR accepted together count as an AW followed by an AR. The
engine can hold either ready low for flow control.

The acceptance order, given by the cycles of the AR and AW handshakes with the
AW first within a cycle, is the order that every rule below refers to. Any two
requests are therefore ordered. All runs of a burst come before all runs of
every later burst.

Response order
--------------

Responses with the same ID come back in acceptance order, R and B each on
their own. The lines of one burst come back in beat order. Responses with
different IDs can come back in any order, and the engine does not hold one ID
behind another.

Same-line rules
---------------

Two line requests meet when their runs lie in the same 64-byte line. The
outcome depends on their acceptance order, as shown below. A run answered
with an error or a fault takes part in no hazard, because it neither reads
nor writes memory.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests on one line
     - Outcome
   * - Write W, then read R
     - R returns the data that W wrote. R reads memory only after memory has
       answered W.
   * - Read R, then write W
     - R returns the data from before W. W writes memory only after R's data
       has come back from memory.
   * - Write W1, then write W2
     - Memory is written in that order. Bytes that W2 writes hold W2's data
       afterwards, and the other bytes that W1 writes hold W1's data.
   * - Read R1, then read R2
     - Both can be in flight together and both return the same data if no
       write comes between them.
   * - Two runs of one WRAP burst
     - The same rules apply, in beat order.

These rules hold in every policy. They also decide what a partial write sees
in XTS and counter mode, where the engine reads, merges and rewrites the
whole line. A later write never loses the bytes of an earlier one.

Other meeting points
--------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests that meet
     - Outcome
   * - AR and AW valid in one cycle
     - Both can be accepted, with the AW ordered first, or one is accepted by
       the alternation above.
   * - Requests to different lines
     - Their memory accesses can be issued and completed in any order,
       including requests with one ID. Only the responses keep the ID order.
   * - Data, tag and metadata traffic on the memory port
     - The order between them is free, within the same-line rule of the
       memory port.
   * - A register write and traffic it affects (region, default policy,
       base registers)
     - Each line uses the settings in force when its lookup runs, which is
       after its burst has been accepted. Which lines in flight see the old
       setting and which see the new one is free. To change a setting at a
       known point you must first let the affected traffic complete.
   * - Two writes to different lines of one page in counter mode
     - Each takes its own minor counter value. The order of their counter
       increments is free.
   * - A request and a key zeroize, a tree initialization, a lockdown or a
       health alarm
     - See `Zeroize`_, `Tree initialization`_, `Lockdown`_ and `Health
       alarm`_.
   * - A request and a page re-encryption
     - See `Minor counter overflow`_.
   * - A key command and another key command or a tree initialization
     - A LOAD is refused while another LOAD or a tree initialization runs,
       and TREE_CMD is refused while a LOAD runs. A zeroize is always taken
       and aborts a running LOAD of its slot.
   * - Read lines of different IDs ready for the R channel together
     - The order between them is free.
   * - Faults detected in one cycle
     - They enter the fault log in the order given in `Fault log`_.
   * - An interrupt event and a write of one to clear the same IRQ_STATUS
       bit in one cycle
     - See `Interrupt`_.
   * - Two APB transfers
     - APB serves one transfer at a time, in order.


Policies and region lookup
==========================

Every line request is looked up at its line address. The lookup gives a
policy, a key ID, or an access fault. The checks below are applied in order,
and the first that applies decides.

1. A line inside an enabled metadata area gets an access fault. The counter
   area covers ``[CTR_BASE, CTR_BASE + 2^(PAGES_LOG2 + 6))``, the tag area
   ``[TAG_BASE, TAG_BASE + 2^(PAGES_LOG2 + 9))`` and the tree area
   ``[TREE_BASE, TREE_BASE + 2^(PAGES_LOG2 + 4))``. An area is enabled when
   bit 0 of its base register is set.
2. The lowest-numbered enabled region whose page range contains the line's
   page (``REGION_BASE`` <= page <= ``REGION_LIMIT``, page = address bits
   39:12) gives the policy and key ID. If no region matches, DEFAULT_POLICY
   gives them.
3. The reserved policy (3) gives an access fault.
4. A counter-mode line outside the protected window
   ``[PROT_BASE, PROT_BASE + 2^(PAGES_LOG2 + 12))``, or any counter-mode line
   while the window is disabled (PROT_BASE bit 0 clear), gets an access
   fault.

A region whose base is above its limit matches nothing. Regions can overlap,
and the lower number wins. A line with an access fault is answered with
SLVERR and makes no memory access.

Each base register pair holds a 40-bit address aligned to the size of its
area, with bit 0 as the enable. The address bits below the alignment are
ignored and read as zero.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Area
     - Size
     - Large build
     - Small build
   * - Counter area
     - 64 bytes per page
     - 1 GiB
     - 16 MiB
   * - Tag area
     - 512 bytes per page
     - 8 GiB
     - 128 MiB
   * - Tree area
     - 16 bytes per page
     - 256 MiB
     - 4 MiB
   * - Protected window
     - 4 KiB per page
     - 64 GiB
     - 1 GiB

A line that passes the lookup is then handled by its policy.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Policy
     - Handling
   * - 0 bypass
     - The line is read or written unchanged. The key ID is not used.
   * - 1 XTS
     - Needs the key ID's working key (KEY_VALID). See `XTS`_.
   * - 2 counter mode
     - Needs the key ID's counter-mode working key (KEY_CTR_VALID), the
       tree key, and an initialized tree that has not failed. See
       `Counter mode`_.
   * - 3 reserved
     - Access fault.


Bypass
======

A bypass read reads the whole line from memory and returns the beats of
its run, as described under `Read data`_. If any memory beat of the line
returns SLVERR or DECERR, every R beat of the run is SLVERR with zero data.
The engine answers a line only after all of its memory beats have arrived.

A bypass write sends one full-line memory write per run, with the run's
bytes and strobes placed as described under `Write data`_ and every other
strobe clear. If memory answers it with SLVERR or DECERR, the burst's B is
SLVERR.

A line that has never been written reads as the DRAM model's initial
contents (see `Testbench conventions`_).


XTS
===

An XTS line is encrypted with AES-256-XTS as defined in IEEE Std 1619
("IEEE Standard for Cryptographic Protection of Data on Block-Oriented
Storage Devices"). The data unit is the 64-byte line, four 16-byte blocks
with the byte at the lowest address first, so ciphertext stealing never
occurs. The key is K1 || K2, where K1 encrypts the data and K2 the tweak
(see `Session keys`_). The tweak value is the line number, which is address
bits 39:6, encoded as a 16-byte little-endian integer as in IEEE Std 1619.
With OpenSSL you get the same result from ``EVP_aes_256_xts`` with the
64-byte key K1 || K2 and the encoded line number as IV. The ciphertext is
stored at the line's own address.

A read decrypts the line from memory. A write of a whole line (every byte of
the line written by the run) encrypts the new data and writes it with every
strobe set. A partial write reads and decrypts the line, merges the new
bytes, encrypts the result and writes the whole line. If the read of a
partial write returns a memory error, the write is answered with SLVERR and
memory is not written.

XTS gives no integrity. A flipped ciphertext bit reads back as a changed
block, with OKAY.

The XTS key is used unmasked in the AES pipeline. Only its derivation from
the loaded key runs in the masked unit.


Counter mode
============

Counter mode encrypts each line with a session key per page and major
counter and a nonce built from the line index and its minor counter. It
stores a 64-bit tag per line, and a counter tree over the counter blocks
protects the counters against replay. All metadata lives in three DRAM
areas that software places with the base registers, except the root, which
is on chip.

In this section, for a line at address ``a`` in the protected window:

* ``P`` is the physical page number, ``a[39:12]``,
* ``p`` is the page index in the window, ``(a - PROT_BASE) >> 12``,
* ``n`` is the line index in the page, ``a[11:6]``,
* ``M`` is the page's major counter and ``m`` the line's minor counter.

Counter blocks
--------------

Each page of the window has one 64-byte counter block at
``CTR_BASE + 64 * p``. Number the bits of the block so that bit ``b`` is bit
``b mod 8`` of byte ``b / 8``. The 64-bit major is bits 63:0, so bytes 0 to 7
hold it in little-endian order. The 7-bit minor of line ``n`` is bits
``64 + 7n + 6`` to ``64 + 7n``. The 64 minors fill the other 448 bits
exactly.

Tags
----

Each line of the window has an 8-byte tag at ``TAG_BASE + 8 * (64 * p + n)``,
tag byte 0 at the lowest address. A 64-byte tag line holds the tags of eight
consecutive lines. Tag lines are not part of the tree. The engine writes a
tag line without fetching it first, with strobes for only the tags it has
updated. A tag line that is being written back is still used by lookups
until memory has answered its write, and a fetch or a second write-back of
that tag line waits until then, so a stale copy is never read back.

A data line is checked against the copy of its tag line that the engine
holds. A tag changed in DRAM while its tag line is on chip is therefore not
seen at once. It is caught by the first read of the data line after the tag
line has been fetched again, unless the engine has written that tag over it
in between.

Tree
----

The tree has arity 8. Level L1 has one node per eight counter blocks, each
level above has one node per eight nodes below, and the top DRAM level
(L7 in the large build, L5 in the small build) has eight nodes, whose tags
are held in the on-chip root. Level ``l`` has
``N(l) = 2^(PAGES_LOG2 - 3l)`` nodes. Node ``i`` of level ``l`` is at

``TREE_BASE + 64 * (N(1) + N(2) + ... + N(l - 1) + i)``

so L1 starts at TREE_BASE and each level follows the one below it.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Level
     - Large build: nodes, offset from TREE_BASE
     - Small build: nodes, offset from TREE_BASE
   * - L1
     - 2,097,152 at 0x0000000
     - 32,768 at 0x000000
   * - L2
     - 262,144 at 0x8000000
     - 4,096 at 0x200000
   * - L3
     - 32,768 at 0x9000000
     - 512 at 0x240000
   * - L4
     - 4,096 at 0x9200000
     - 64 at 0x248000
   * - L5
     - 512 at 0x9240000
     - 8 at 0x249000
   * - L6
     - 64 at 0x9248000
     -
   * - L7
     - 8 at 0x9249000
     -

A node holds a 64-bit version in bytes 0 to 7, little-endian, and eight
56-bit child tags. The tag of child ``s`` (0 to 7) is in bytes ``8 + 7s`` to
``14 + 7s``, tag byte 0 first. The children of L1 node ``i`` are the counter
blocks of pages ``8i`` to ``8i + 7``, and the children of node ``i`` at a
higher level are nodes ``8i`` to ``8i + 7`` of the level below. Root slot
``s`` holds the tag of top-level node ``s``.

A child tag of zero means that the child is pristine: it and everything
below it are all zero and have never been written since the tree was
initialized. A pristine counter block has major 0 and every minor 0, and a
pristine node has version 0 and every child tag 0. The engine creates
pristine blocks and nodes on chip without reading DRAM. A computed 56-bit
tag that is all zero is stored, and compared, as ``01 00 00 00 00 00 00``.

A counter block or node is verified against the tag in its parent (or the
root) before it is used, and it is kept in the metadata cache only once it
has been verified. The engine walks up to ``WALK_SLOTS`` counter blocks at
once, each from its first cached level or the root. A request whose counter
block misses waits for the walk of that block, and a second request for
the block joins the walk under way. It waits for the walk of another page
only while every walk slot is busy.
When a dirty counter block or node is written back, its
tag is computed again (a node first increments its version) and stored in
its parent, which in turn becomes dirty. When the engine writes counter
blocks, nodes and tag lines back to DRAM is not specified, so a test can
check the metadata in DRAM for consistency but cannot predict it.

The write-back chains under way when the last LLC response leaves can go on
fetching and writing back metadata afterwards. Once the LLC traffic has
stopped, the next step of such a chain waits at most for the keys already
queued, so the memory port is never left with no access outstanding for
more than ``Q = N x (T2 + O) + X x (T4 - T2)`` cycles while a chain is
under way (terms as in `Longest wait for a key`_). Q is 102,144 cycles in
the large build and 39,312 in the small build. A testbench must therefore
see no memory access outstanding for Q cycles after the last response
before it treats the engine as idle and checks that every metadata read has
its data and every metadata write its B.

Line encryption and tag
-----------------------

The session key is ``K = KDF(W_C(k), 0x10, P, M)`` for the line's key ID
``k`` (see `Session keys`_). The 96-bit IV is

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - IV bytes
     - Content
   * - 0
     - 0x01
   * - 1
     - Line index ``n``
   * - 2
     - Minor counter ``m``
   * - 3 to 11
     - Zero

As in GCM, ``J0 = IV || 0x00000001`` and ``H = AES-256-Enc(K, 0^128)``. The
ciphertext is the plaintext XORed with the keystream
``E(IV || 2) || E(IV || 3) || E(IV || 4) || E(IV || 5)``, where E is
AES-256 encryption under K and the counter is a 32-bit big-endian value. The
tag is the first 8 bytes of ``E(J0) XOR GHASH_H(A = ciphertext, C = empty)``.

This is standard AES-256-GCM twice with key K and the IV above. The
ciphertext is the GCM ciphertext of the 64-byte plaintext, and the tag is
the GCM tag, truncated to 8 bytes, of an empty plaintext with the 64-byte
ciphertext as additional data.

Counter block and node tags
---------------------------

Counter blocks and nodes are tagged in the same way with keys derived from
the tree key, and the tag is truncated to its first 7 bytes. The additional
data is the whole 64-byte block or node, version included.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Item
     - Key
     - IV (12 bytes)
   * - Counter block of page ``p``
     - ``KDF(W_C(tree), 0x20, p, M)``
     - Byte 0 = 0x02, bytes 1 and 2 = the sum of the 64 minors as a
       big-endian 16-bit value, bytes 3 to 11 zero
   * - Node ``i`` of level ``l``, version ``V``
     - ``KDF(W_C(tree), 0x21, (l << 40) | i, V >> 7)``
     - Byte 0 = 0x03, byte 1 = ``V & 0x7F``, bytes 2 to 11 zero

Reads
-----

A counter-mode read first obtains the line's counter block, verified up to
the first cached ancestor or the root. If the line's counter is (major 0,
minor 0), the line has never been written since the tree was initialized.
It reads as 64 zero bytes with OKAY and its tag is not checked. The engine
may still read the data line from memory, and it discards that data and any
error that the read returns.

Otherwise the engine reads the data line and its tag line, computes the tag
over the ciphertext and compares it with the stored tag. The plaintext is
returned with OKAY only if the tags match and the counter path verified.

Writes
------

A counter-mode write increments the line's minor counter in the cached
counter block, encrypts the line under the new counter, places the tag in
its tag line, and writes the ciphertext to memory with every strobe set.
The first write to a line at (major 0, minor 0) therefore uses minor 1. The
B for the line is given after memory's B for the data write and after the
metadata engine has taken the line's tag. Until both have happened the write
holds its counter value, so a tree initialization waits for it and never
drops the tag of a write that it lets complete.

A partial write first reads and verifies the line under its current
counter, decrypts it and merges the new bytes, then increments the counter
and writes the merged line like a whole-line write. A line at counter
(0, 0) is merged into 64 zero bytes without a memory read check. If the read
fails (memory error, tag mismatch or a failed walk), the write is answered
with SLVERR, memory is not written and the counter is not incremented.

A write takes its counter value only when its session key is present in the
page-key cache and its encryption can start. From then on it completes,
whatever happens to its key ID.

The tracker keeps the page and major of recent counter answers, of reads and
writes alike, one for each value of the low four bits of the page number. A
write to a page held there looks up its session key at once, under the kept
major. A whole-line write to such a page sends no counter lookup. Its
increment carries the kept major, and the metadata engine increments the
minor only when the counter block holds that major. Otherwise it answers
with the block's major and changes nothing, and the write releases its key,
looks up the key of the answered major and increments again. An increment
whose counter block has left the metadata cache is answered with a retry,
and the write then looks up its counter as below.

A partial write, and a write to a page that is not held, looks up its
counter once all of its write data has arrived. A partial write to a held
page looks up its key beside it, and the counter answer confirms the major.
If the major has changed, the key is released and the write looks up its
counter and its key again, one after the other. Either way the write takes
its minor only with the session key of that major pinned. The early lookup
can derive the key of a major that the page has left, and a key-wait
time-out of that lookup fails the write like any other.

Minor counter overflow
----------------------

A write that finds its minor at 127 starts a re-encryption of the page. The
job raises the page's major by one, sets every minor to zero, and
re-encrypts every other line of the page at minor 0 under the new session
key. The triggering write is encrypted at minor 0 under the new major.
Lines that were never written (counter (0, 0), possible only while the
major is 0) are written as encrypted zeros with their tags. A line that
fails verification during the job is logged and left as it is, so it still
fails when it is read later. The job makes its own memory accesses (class
3) and takes no tracker entry. One job runs at a time, and an overflow on
another page waits for it.

Requests on the page behave as follows while the job runs.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Request
     - Outcome
   * - Request that took its counter value before the job started
     - Completes under the old major. The job waits only for its memory
       access, not for its response.
   * - Any other request on the page, including a second write at minor
       127 and a partial write that has already merged its data
     - Waits and takes its counter value after the job, under the new
       major. A partial write keeps its merged data.
   * - Triggering write, if the job cannot derive its new keys (zeroize
       of the key ID, or the key-wait limit)
     - SLVERR, the job is abandoned and nothing is changed. The waiting
       requests then proceed under the old major.
   * - Any request, once the job has committed the new major
     - The job completes through a zeroize or a health alarm, because it
       needs no further derivation.

Two writes at minor 127 on one page therefore both complete. The second
takes minor 1 under the new major, because its line has been re-encrypted
at minor 0.

The job runs in four steps:

1. It waits for the memory access of every request on the page that already
   holds a counter value: the fetch of a read or of a partial write, and the
   write of a write that has incremented its minor. Every other request on
   the page waits from the start of the job.
2. It derives and pins the page key of the new major, K(key ID, P, M + 1),
   in the page-key cache. A zeroize of the key ID or the key-wait limit in
   this step abandons the job.
3. It commits the counter block, which moves to major M + 1 with every minor
   zero. The metadata engine returns the 64 minors that the block held before
   the commit, and the job needs no further derivation.
4. It reads the page's eight tag lines and re-encrypts each other line on one
   of its own slots (8 in the large build, 4 in the small build), several
   lines at a time. A slot reads the line, checks its tag under the old key,
   and writes it at minor 0 under the new key with its new tag. A line at
   (0, 0) is not read.

The job's AES operations, GHASH operations, page-key reads and memory
requests take cycles that the tracker entries leave free. A job that has
waited 16 cycles for the AES lanes, the GHASH data port, the page-key read
port or the memory request port takes that port in the next cycle in which
the port can accept it and no memory read beat needs it. You see the job's
memory accesses with ID class 3. A line that fails its tag check is logged
with fault type 1, and a line whose read returns a memory error with type 6,
both with the internal bit set. The job leaves such a line as it is.

A tag line of the page whose read returns a memory error is logged with
fault type 4, the internal bit set, the tag line's address and the tree key
slot, as for any tag line fetch. The job then leaves the lines of that tag
line that it would have had to verify as they are, without reading them, so
they fail their tag check when they are read later. Lines of that tag line at (0, 0) need no tag
and are written as encrypted zeros as usual.

If the commit in step 3 fails because the walk of the counter block fails,
that walk's fault (type 2, 3 or 4, or type 8 when the walk passes the
key-wait limit) is logged, the triggering write gets
SLVERR and the job is abandoned with nothing changed. This can happen when
the counter block has left the metadata cache during step 2. The walk's
entry is the only one logged, and the triggering write adds none of its
own. The requests held on the page then proceed under the old major, as
after a failed derivation, and each looks up its counter again, so a fetch
that now succeeds serves them normally.

If the tree enters the failed state before the job has committed (for
example through a write-back error while the job waits in step 2), the job
is abandoned in the same way. The triggering write gets SLVERR and adds no
entry beside the one that failed the tree. The held requests then get SLVERR
without memory access, as every counter-mode request does in that state.

CNT_OVERFLOWS counts each committed job, and IRQ_STATUS bit 6 is set when a
job ends, committed or abandoned. The job ends once every line has been
written and answered by memory and the triggering write has started its
encryption.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Job time per page, from the overflow answer to the end, with no other
       traffic (``make test-trk``, test ctr_overflow_page)
     - Large build
     - Small build
   * - 42 written lines and 21 lines at (0, 0), memory latency 40 cycles
     - 855 cycles
     - 1,880 cycles

Nonce rules
-----------

No (session key, nonce) pair is ever used for two different messages.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Use
     - Session key binds
     - Nonce
   * - Data line
     - Key ID's working key, page ``P``, major
     - Line index, minor
   * - Counter block tag
     - Tree key, page ``p``, major
     - Sum of the minors
   * - Tree node tag
     - Tree key, level and node, version bits 63:7
     - Version bits 6:0

Minors only rise within a major, and the major only rises. The sum of the
minors rises by one at every write within a major, and a node's version
rises by one at every write-back. Every working key depends on the tree
epoch, a fresh 96-bit random value drawn at every tree initialization, so
counters that restart from zero after a reset or a tree initialization never
repeat a pair, even when the same keys are loaded again. XTS has no nonce,
and its tweak repeats whenever a line is rewritten, as in any XTS use.

The tree-failed state
---------------------

A write-back chain is discarded when the fetch of a parent returns an error
or fails verification. The updates it carried are then lost, so a counter
block already written to DRAM could later be replaced by an older copy that
still verifies against the parent. To avoid this the engine enters the
tree-failed state (STATUS.tree_failed), logs a fault of type 7 and answers
every counter-mode request with SLVERR, without memory access, until the
tree is initialized. Requests that already hold a counter value complete.
XTS and bypass traffic is not affected. STATUS.tree_failed stays set while
the initialization runs and clears only in its last step, where
STATUS.tree_ready is set. Once that step has been seen, the new tree
is not failed, and counter-mode lines read as zero and can be written again
after the keys are loaded.

A counter block or node write-back that memory answers with an error leaves
DRAM holding a line that its parent no longer matches, so it also sets the
tree-failed state, with a fault of type 5. A chain that cannot have its tree
key (the tree key slot is not loaded, or the key-wait limit has passed during
a health alarm) is not discarded. It waits and asks for the key again.


Keys
====

Key slots
---------

The engine has ``KEY_IDS`` data key slots, numbered 0 to ``KEY_IDS`` - 1,
and one tree key slot, numbered ``KEY_IDS``. A data key slot serves the
regions that name its key ID. The tree key slot keys the counter block and
node tags. It is not tied to a region, and zeroizing or reloading a data key
never makes the tree unverifiable.

Loading a key
-------------

You load a 256-bit key M as two shares: write the eight words of share 0 to
KEY_SHARE0_0 to KEY_SHARE0_7, the eight words of share 1 to KEY_SHARE1_0 to
KEY_SHARE1_7, then write KEY_CMD with the slot and operation LOAD. The key is
``M = share0 XOR share1``, with key byte ``4i + j`` in bits ``8j + 7`` to
``8j`` of word ``i``. Choose share 0 at random for every load. The share
registers are cleared when the LOAD is accepted, and the engine discards M
once the activation ends.

A LOAD is refused (PSLVERR) while another LOAD or a tree initialization is
running, for a locked key ID, for the tree key slot while the tree is not
ready, and for the tree key slot while it holds a key (KEY_STATUS bit 0
set). A refused LOAD starts no activation and sets no interrupt, and the
slot, its key and KEY_STATUS stay as they were. Reloading the tree key in the
middle of an epoch would change every node key, so to replace it you zeroize
the tree key slot, which initializes the tree, and load the new key once
STATUS.tree_ready is set. A LOAD into a data key slot that holds a key first
zeroizes the slot, with the outcomes of a zeroize for traffic in flight.

While the LOAD runs, STATUS.key_busy is set. When it ends, KEY_STATUS shows
its slot and whether it was aborted, and IRQ_STATUS bit 3 is set. A LOAD is
aborted by a zeroize of its slot and by a tree initialization. A health
alarm only delays it.

Activation
----------

The masked unit turns M into working keys on shares. With
``AES-256_M(X)`` meaning AES-256 encryption of the 16-byte block X under M:

* The XTS working key, for data slots, is
  ``W_X = AES-256_M(A_X(0)) || AES-256_M(A_X(1))``. ``A_X(j)`` has byte 0 =
  0x02, byte 1 = j and bytes 2 to 15 zero.
* The counter-mode working key, for data slots and the tree slot, is
  ``W_C = AES-256_M(A_C(0)) || AES-256_M(A_C(1))``. ``A_C(j)`` has byte 0 =
  0x01, byte 1 = j, bytes 2 and 3 zero and the 96-bit tree epoch in bytes 4
  to 15.

The first block gives key bytes 0 to 15 and the second bytes 16 to 31. W_C is
computed only when the tree is ready at the start of the LOAD. A data slot
loaded while the tree is not ready gets KEY_VALID but not KEY_CTR_VALID, and
you must load it again after the tree initialization to use it in counter
mode. A tree initialization invalidates every W_C and leaves every W_X valid,
so XTS data stays readable across a tree initialization without a reload.

Working keys are stored and refreshed as shares: three shares in the large
build and two in the small build, from activation through every refresh to
every derivation. Software always loads two shares.

Session keys
------------

A session key is derived from a working key W as

``KDF(W, domain, object, epoch) = AES-256_W(D(0)) || AES-256_W(D(1))``

and an XTS key pair takes four blocks, ``K1 = AES-256_W(D(0)) ||
AES-256_W(D(1))`` and ``K2 = AES-256_W(D(2)) || AES-256_W(D(3))``. Block
``D(j)`` is laid out as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bytes
     - Content
   * - 0
     - Domain
   * - 1
     - Block index j
   * - 2 to 7
     - Object, 48 bits, big-endian
   * - 8 to 15
     - Epoch, 64 bits, big-endian

.. list-table::
   :header-rows: 1
   :widths: 22 18 10 25 25

   * - Use
     - Working key
     - Domain
     - Object
     - Epoch
   * - Counter-mode data line
     - W_C of the key ID
     - 0x10
     - Physical page ``P``
     - Major ``M``
   * - XTS key pair
     - W_X of the key ID
     - 0x11
     - 0
     - 0
   * - Counter block tag
     - W_C of the tree key
     - 0x20
     - Window page ``p``
     - Major ``M``
   * - Tree node tag
     - W_C of the tree key
     - 0x21
     - ``(l << 40) | i``
     - Version ``V >> 7``

Only a finished session key leaves the masked unit, recombined. It is kept
in the page-key cache until its slot is zeroized, its page moves to a new
major, the tree is initialized, or the cache needs its entry. The page-key
cache holds 128 entries in the large build and 56 in the small build, shared
by page keys, XTS key pairs and the keys of counter block and node tags, and
it replaces an unpinned entry when a new key needs room.

The entries outside the reserved share (below) must number at least
``TRACKERS + 2 x WALK_SLOTS + 2 x CHAIN_SLOTS + 4``, which is 92 in the large
build and 44 in the small build, so that a new key always finds an unpinned
entry while every tracker entry, walk and write-back chain holds its keys.
The large build leaves 112. The small build has 56 entries, 48 of them
shared, because 48 entries left only 40. Its two key banks are 64-word
register-file macros at any depth from 33 to 64, so the eight extra entries
add no macro and cost only their tags, flags and pin counters in flops.
Shrinking the reserved share to 4 entries would also have met the rule, but
with no margin and at the cost of upper tree keys. The cache refuses to
elaborate with fewer shared entries, and its checker asserts that no more
entries are pinned than there are waiters. In ``make test-pkc`` every
tracker asks for a page key of its own and every walk and chain slot
prefetches a counter-block key and a node key and sends their tag ops, all
while derivation is held. Every request is taken, every key is derived
once, and the trackers hold all their pins at once.

A new key takes a free entry first, then an installed key that nothing pins.
When the shared entries hold neither, it takes the entry of a key that waits
without a pin and whose derivation has not started. Prefetches leave such
keys, and so do requests that give up at the key-wait limit during a health
alarm, because no derivation runs until the alarm is cleared. Their number
is not bounded, but pinned entries never outnumber the waiters, so a new key
always finds an entry. The key that gives up its entry is not derived, and a
later request for it takes an entry again. Keys still waiting when the alarm
is cleared are derived in turn. The checker asserts that an allocation never
takes a pinned entry or one whose key is being derived, and that every ready
answer names an entry holding the key that its request asked for.

The keys of tree nodes at level 2 and above have a reserved share of the
cache, 16 entries in the large build and 8 in the small build. They take a
reserved entry while one is free or holds an installed key that nothing
pins, and a shared entry otherwise. Every other key takes shared entries
only, so no amount of page-key traffic evicts an upper tree key from the
reserved share. In ``make test-pkc``, six upper tree keys are all still
cached after 1,024 page-key lookups (736 derivations) in the large build and
448 (293) in the small build, while all six are derived again when the
testbench is built without the reserved share (``PKC_TB_FLAGS=-GRESERVE=0``).
Which entry a new key replaces within its share is not specified, so a
later derivation can evict a page key, and the next request on that page
then waits for it again.

Derivation order
----------------

Session keys are derived one at a time. A key that is not cached takes a
cache entry and waits in one of two queues of entries. The chain queue holds
the entries of keys that write-back chains ask for, and the order queue the
entries of every other key, each in the order in which it was queued. A key
waiting in the order queue that a chain then asks for also joins the chain
queue. The masked unit takes the oldest key of the chain queue, except that
after three chain keys in a row (``CHAIN_RUN``) it takes the oldest key of
the order queue if one is waiting. A request for a key that is cached,
waiting or being derived joins it and starts no second derivation.

An entry keeps its place in a queue until that place comes up, even when its
key is withdrawn, derived through the other queue or replaced in the
meantime. A new key in such an entry takes over the places the entry holds,
so it can be derived ahead of keys asked for before it, and it joins its own
queue only if the entry holds no place there.

The metadata engine asks for the keys of a walk's missing levels, and for a
chain's keys as the chain enters the eviction buffer, ahead of their tag
ops. Such a prefetch takes an entry without a pin and gets no answer, and the
tag op that follows joins or hits it. Prefetches are held back while 40 or
more entries (large build) or 18 or more (small build) wait for a key
without a pin, so that the pins of the tracker and the tagger always find
an entry.

The tagger answers a tag op with no_key only when its key cannot be had: the
tree key slot is not loaded, or it lost its working key to a zeroize or a
tree initialization, or the key-wait limit passed during a health alarm.

Longest wait for a key
----------------------

Outside LOADs, health alarms, zeroizes and tree initializations, a key
that is asked for is answered within the bound below, counted from the
lookup that asks for it to its answer.

``W = Q x (T2 + O) + X x (T4 - T2) + WAITERS``

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Term
     - Meaning
     - Large build
     - Small build
   * - ``N``
     - Keys that can wait at once, each in an entry of its own:
       ``min(PKC_ENTRIES, TRACKERS + WALK_SLOTS x (TREE_LEVELS + 1) +
       EVB_ENTRIES)``
     - min(128, 144) = 128
     - min(56, 60) = 56
   * - ``Q``
     - Jobs issued before a key of the order queue is answered, the running
       job included: ``1 + (N - 1) + CHAIN_RUN x N``
     - 512
     - 224
   * - ``X``
     - Four-block XTS pair jobs among them: ``min(KEY_IDS, TRACKERS)``
     - 64
     - 16
   * - ``T2``, ``T4``
     - Masked derivation of two and four blocks (``make test-mdu``)
     - 510, 958
     - 510, 958
   * - ``O``
     - Allowance per job for its issue, the share read and the install
     - 64
     - 64
   * - ``WAITERS``
     - Answers leave one per cycle: ``TRACKERS`` + tagger slots
     - 68
     - 26
   * - ``W``
     - Longest wait for a key
     - 322,628 cycles
     - 135,770 cycles

A key of the chain queue waits at most
``Qc x (T2 + O) + (1 + ceil(C / CHAIN_RUN)) x (T4 - T2) + WAITERS`` cycles,
with ``C = EVB_ENTRIES`` and ``Qc = C + ceil(C / CHAIN_RUN)``: 15,832 cycles
in the large build (``C`` = 16) and 11,450 in the small build (``C`` = 12).
The allowance ``O`` covers the gap from one result to the next request, which
``make test-pkc`` measures with the side lane and the GHASH unit loaded by
other traffic and checks against 64 cycles.

Longest wait of a counter-mode request
--------------------------------------

Under the same conditions as the key bound, a counter-mode request is
answered within ``R`` cycles of its acceptance (AR or AW handshake to its
last R beat or its B). The bound is built up from the waits of the metadata
engine, one step at a time, with the memory model of the testbench (100 ns
and the channel bandwidth of the build). ``R`` is ``CTR_REQUEST_BOUND`` in
``rtl/pkc/cie_pkc_pkg.sv``, and the other terms have their own constants
there.

1. A memory access waits at most ``A = 45 + ceil(M x t)`` cycles: the 45
   cycles of the memory latency, then the channel time ``t`` (1.125 cycles
   per line on the large build, 4.5 on the small one) of every line that can
   be queued ahead of it. These are ``M = 2 x TRACKERS + 4 x WALK_SLOTS +
   EVB_ENTRIES + 2 x REENC_SLOTS`` lines: a data line and a tag line per
   tracker entry, the pending-fetch table, the eviction buffer and a read and
   a write per re-encryption slot.
2. A chain that waits for no other chain ends within ``C = 2 x A + Wc + L x
   G``: its parent fetches, sent at once, then its keys, asked as its lines
   enter the buffer, then one tag op and slot update per level of its path,
   and the write of its last entry. ``Wc`` is the chain-queue key wait given
   above, ``L = TREE_LEVELS + 1`` is the number of lines on a path, and ``G
   = 64`` is the allowance for one level's tag op, verification, fill or
   slot update.
3. A chain in a slot ends within ``E = CHAIN_SLOTS x C``, because it waits
   only on chains above it in the tree, each in a slot of its own, and
   those never wait on it.
4. A fill that needs a dirty victim has it within ``V = (ceil(WALK_SLOTS /
   CHAIN_SLOTS) + 1) x E``. At most one fill per walk slot waits for a chain
   slot, the slots are given in the order the fills asked, and the chain then
   waits for its reservation at most until the chains ahead of it end.
5. A walk ends within ``K = W + A + E + L x (G + V)``: the keys of all its
   levels, asked at once, and its fetches, sent at once, then at most one
   wait for an eviction-buffer entry it meets, then one fill per level.
6. A miss waits for a walk slot at most ``S = ceil((TRACKERS - 1) /
   WALK_SLOTS) x K``, because the waiting misses are walked in turn, so each
   tracker entry ahead of it is walked at most once first.
7. A request held by a page's re-encryption job waits at most ``J = W +
   ceil(63 / REENC_SLOTS) x (2 x A + G)``: the job's keys, then a read and a
   write of each other line of the page, ``REENC_SLOTS`` at a time.
8. The request then needs its page key, at most ``W``, one memory access
   ``A`` and its release, within ``G``.

``R = S + K + J + W + A + G``

.. list-table::
   :header-rows: 1
   :widths: 28 42 15 15

   * - Term
     - Meaning
     - Large build
     - Small build
   * - ``W``
     - Longest wait for a key
     - 322,628
     - 135,770
   * - ``Wc``
     - Longest wait for a key of the chain queue
     - 15,832
     - 11,450
   * - ``M``
     - Lines that can be queued at the memory port ahead of an access
     - 192
     - 84
   * - ``A``
     - One memory access (``MEM_ACCESS_CYCLES``)
     - 261
     - 423
   * - ``L``
     - Lines on one path, counter block to top level
     - 8
     - 6
   * - ``C``
     - One chain on its own (``CHAIN_RUN_CYCLES``)
     - 16,866
     - 12,680
   * - ``E``
     - One chain in a slot, to its end (``CHAIN_END_CYCLES``)
     - 67,464
     - 50,720
   * - ``V``
     - A dirty victim for one fill (``VICTIM_WAIT_CYCLES``)
     - 202,392
     - 101,440
   * - ``K``
     - One walk (``WALK_CYCLES``)
     - 2,010,001
     - 795,937
   * - ``S``
     - A walk slot for a miss (``WALK_SLOT_WAIT_CYCLES``)
     - 16,080,008
     - 4,775,622
   * - ``J``
     - A re-encryption job (``JOB_CYCLES``)
     - 327,316
     - 150,330
   * - ``R``
     - Longest wait of a counter-mode request (``CTR_REQUEST_BOUND``)
     - 18,740,278 cycles
     - 5,858,146 cycles

``R`` is the progress bound of the tracker checker and of the LLC-side
properties in every top-level test. The testbench also checks it for every
counter-mode request, and while a counter-mode request is outstanding its
watchdog counts a stall against ``R`` rather than a shorter limit. No test
holds a counter-mode request to a shorter limit than ``R``.

Note that ``R`` is far above the waits you will see in practice, because it
assumes that every wait on the way meets the worst case at once. Most of it
is the walk slot term ``S``, which charges every tracker entry ahead of the
request with a full walk whose every fill waits for a victim.

Generations
-----------

Each key slot has a generation number that every zeroize, lock and tree
initialization advances, and every activation and derivation carries the
generation it started with. A result whose generation is stale is discarded.
You can observe this as follows: a derivation or activation that was running
when its slot was zeroized never installs its result, and after a reload
every request uses keys derived from the new key.

Zeroize
-------

Writing KEY_CMD with operation ZEROIZE takes effect at once and is accepted
even while a LOAD runs. The slot's working keys and every session key
derived from them are invalidated, KEY_VALID, KEY_CTR_VALID and KEY_LOCKED
clear, and KEY_BUSY is set until nothing refers to the zeroized key any
more. A running LOAD of the slot is aborted. Zeroizing the tree key slot also
starts a tree initialization.

The outcome for traffic of that key ID depends on how far each request has
got.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Request state at the zeroize
     - Outcome
   * - Looked up after the zeroize (any request accepted after the APB
       write that zeroizes)
     - SLVERR, no memory access, until a new key is loaded
   * - Read whose data has not been released
     - SLVERR with zero data
   * - Read whose data has been released
     - Completes with its data
   * - Counter-mode write that has not taken its counter value, XTS write
       whose encryption has not started
     - Dropped with SLVERR, memory not written
   * - Write that has taken its counter value or started its encryption
     - Completes with OKAY
   * - Re-encryption job that has committed
     - Completes
   * - Re-encryption job that has not committed
     - Abandoned, its triggering write gets SLVERR

For a test this means that a request in flight at the zeroize either
completes normally or gets SLVERR, and a write that gets SLVERR leaves its
line unchanged in memory.

Writes to one line keep their acceptance order through a zeroize. If the
zeroize drops an older write on the line, it drops every younger write on
that line too. Two writes W1 and W2 to one line that meet a zeroize therefore
end in one of three ways: both complete and the line holds W2's bytes over
W1's, W1 completes and W2 gets SLVERR and the line holds W1's bytes, or both
get SLVERR and the line is unchanged. W2 never completes while W1 gets
SLVERR.

Lockdown
--------

If LOCKDOWN_EN is set for a key ID, a data tag mismatch on a line of that key
ID locks it: KEY_LOCKED is set, IRQ_STATUS bit 4 is set, and the key ID is
zeroized with the outcomes above. A locked key ID cannot be loaded. You clear
the lock by zeroizing the key ID, after which you can load it again.

Tree initialization
-------------------

Writing one to TREE_CMD bit 0 initializes the tree. A zeroize of the tree
key slot does the same. The initialization runs these steps, with
STATUS.tree_init_busy set:

1. Counter-mode requests that do not hold a counter value get SLVERR (reads
   with zero data, writes not written). New counter-mode requests get SLVERR
   until the initialization ends.
2. Requests that hold a counter value complete, and a committed re-encryption
   job completes. An uncommitted job is abandoned.
3. The generation of every key slot advances, including the tree key slot.
   Every counter-mode page key and every counter-mode working key is
   invalidated, so no counter-mode session key survives the change of epoch.
   KEY_CTR_VALID and the tree key valid bit clear. XTS working keys and the
   XTS key pairs derived from them stay valid, because they do not depend on
   the epoch, so an XTS request never waits for a derivation because of a
   tree initialization.
4. The metadata cache and its tag lines are dropped without being written
   back, and a new tree epoch is drawn from the DRBG.
5. The root is cleared to all zero and STATUS.tree_failed clears.
   STATUS.tree_ready is set and STATUS.tree_init_busy clears.

A counter-mode request whose AR or AW handshake comes in a cycle after the
one in which the TREE_CMD write completes (PREADY high in its access phase)
is new and gets SLVERR. A request accepted in that cycle or earlier is in
flight, so it completes or gets SLVERR as in steps 1 and 2.

The metadata engine keeps a tree generation of 2 bits, which advances in the
cycle an initialization starts. Every write-back chain, every eviction buffer
entry and every tag op of a chain carries the generation it started under. A
chain of an older generation stops at once, except that it first waits for
the beats of a parent fetch in flight. A tag answer, a root slot write, a
parent slot update or a write-back error of an older generation is dropped,
so it is neither applied nor logged, and an older entry is never written to
memory. No chain starts while the initialization runs. The initialization
does not drop the cache until every chain has stopped, every write-back
handed to memory has its response and the tag op of every chain slot has
its answer. An op is therefore never more than one generation old while it
is outstanding, and 2 bits cannot wrap onto a live op. The answer of a
stopped chain's tag op is dropped even so, and a zeroize of the tree key
slot logs no fault for the chains that it stops.

The initialization also ends every walk, frees the eviction-buffer entries
and the held lines of the chains it stops, and answers every request that
waits on one of them with SLVERR. An entry of an older generation is never
read by a lookup or installed in the cache. A chain discarded because its
parent fetch failed ends the same way, before the tree enters the
tree-failed state: every walk that joined that fetch and every request that
waits on one of the chain's entries gets SLVERR, and no request waits on
its lines afterwards.

Every line in the window then reads as zero. XTS and bypass traffic keeps
running through the initialization. Before counter-mode traffic can run
again, you must load the tree key and the data keys of counter-mode regions.

A typical bring-up after reset is therefore: set CTR_BASE, TAG_BASE,
TREE_BASE and PROT_BASE with their enables, wait for STATUS.startup_done,
write TREE_CMD and wait for STATUS.tree_ready, load the tree key, load the
data keys, then enable the regions.


Randomness
==========

The raw bit on ``trng_ime_bit_i`` is synchronized and sampled once every
ENTROPY_CFG.divider cycles. Every sample goes through the two health tests
of NIST SP 800-90B ("Recommendation for the Entropy Sources Used for Random
Bit Generation"):

* The repetition count test (section 4.4.1) counts consecutive identical
  samples, starting at one on every change. It fails when the count reaches
  RCT_CUTOFF.
* The adaptive proportion test (section 4.4.2) works on consecutive,
  non-overlapping windows of 1,024 samples. It counts the samples of a window
  that equal the window's first sample, the first included, and fails when
  the count reaches APT_CUTOFF.

Software computes the cutoffs from the assessed min-entropy per sample H
(ENTROPY_CFG.min_entropy / 16) for a false-positive rate of 2^-20:

* RCT_CUTOFF = 1 + ceil(20 / H),
* APT_CUTOFF = 1 + CRITBINOM(1024, 2^-H, 1 - 2^-20), where CRITBINOM gives
  the smallest k at which the binomial distribution function reaches the
  given probability.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - H (ENTROPY_CFG bits 15:8)
     - RCT_CUTOFF
     - APT_CUTOFF
     - Note
   * - 0.25 (4)
     - 81
     - 915
     -
   * - 0.5 (8)
     - 41
     - 793
     - Reset values
   * - 0.75 (12)
     - 28
     - 684
     -
   * - 1.0 (16)
     - 21
     - 589
     -

Startup and seeding
-------------------

After reset, and after every alarm clear, the startup test runs both tests
over 1,024 samples. When it passes, healthy samples are collected into the
seed pool, which credits each sample with H bits. The DRBG is seeded once
the pool has credited 256 bits per DRBG instance (two instances in the large
build, one in the small build), and STATUS.startup_done is then set. At the
reset values this takes 2,048 samples in the large build and 1,536 in the
small build.

The DRBG supplies the masks and share refreshes of the masked unit and the
tree epoch. It reseeds from the pool after every RESEED_INTERVAL cycles of
output. If no seed is ready at that point, derivation pauses until one is.

Health alarm
------------

When either test fails, STATUS.health_alarm, the matching HEALTH_STATUS bit
and IRQ_STATUS bit 0 are set. Derivation and activation stop at once and
discard their state, and the pool is emptied. No unmasked or partial value
leaves the masked unit. Cached session keys keep working, so traffic whose
keys are cached is not affected. Requests that need a new key wait, a LOAD
waits, and a tree initialization waits for its epoch.

Writing one to HEALTH_CTRL bit 0 clears the alarm and the failure bits and
restarts the startup test. Derivation resumes once the DRBG has been seeded
again. A write while no alarm is set has no effect.

Key-wait limit
--------------

A request that waits for a session key, directly or through its walk or a
re-encryption job, counts the cycles in which derivation is stopped by a
health alarm or is waiting for a seed. When the count exceeds
KEY_WAIT_LIMIT, the request gets SLVERR, its write (if any) is not written,
and a fault of type 8 is logged. Cycles in which derivation runs normally
are not counted, so a queue of ordinary derivations never triggers the
limit.

A request that waits through its walk takes the count of that walk. The walk
counts the stopped cycles from the first beat of each counter block or node
line it fetches until that line's tag is computed, wherever its tag op is
held up, and while it is held by a write-back chain or an eviction-buffer
entry on its path, waits for room in the eviction buffer, or waits for a
way in a metadata cache set that write-back chains hold in full. A request
counts nothing while it waits for a free walk slot or looks up its counter
again. A request that joins a walk late can reach the limit after fewer
stopped cycles of its own. When the walk's count exceeds
KEY_WAIT_LIMIT, every request waiting on it gets SLVERR with a type 8 entry
of its own, and a request that joins the walk after that looks up its counter
again.

The request is answered, and its entry logged, within 256 cycles after its
count exceeds KEY_WAIT_LIMIT, unless the LLC holds its R or B channel or an
older request with the same ID is still unanswered. Without other traffic
the entry is logged 6 cycles after the count exceeds the limit for a request
that waits on its page key, and 12 cycles after for one that waits through
its walk, and the response follows within one more cycle.

A request held behind the re-encryption job of its page does not count
while it is held. The job counts for its own derivation, and only the
triggering write gets SLVERR when the job reaches the limit. The held
request counts again once the job has ended and it waits for a page key of
its own.


Errors
======

Every error is reported on the response of the line it hits. A read line
with an error returns SLVERR with zero data on every beat of its run, and a
write line with an error makes the burst's B SLVERR. No decrypted or
unverified data is ever returned with an error, and no line gets more than
one response.

.. list-table::
   :header-rows: 1
   :widths: 35 45 20

   * - Case
     - Outcome
     - Fault log type
   * - Error burst (FIXED, reserved type, too wide, bad WRAP)
     - SLVERR on every beat, no memory access
     - none
   * - Line in a metadata area, reserved policy, or counter-mode line
       outside the protected window
     - SLVERR, no memory access
     - none
   * - Key ID not loaded, zeroized or locked, or counter-mode key ID
       without a counter-mode working key
     - SLVERR, no memory access
     - none
   * - Counter-mode line while the tree is not ready, is being
       initialized, or has failed
     - SLVERR, no memory access
     - none
   * - Memory SLVERR or DECERR on a data line read or write
     - SLVERR for the line, data never decrypted
     - 6
   * - Data tag mismatch
     - SLVERR, the key ID is locked if its lockdown is enabled
     - 1
   * - Counter block fails verification
     - SLVERR for every request waiting on the walk (reads poisoned, writes
       dropped), the block is not cached
     - 2
   * - Tree node fails verification
     - As for a counter block
     - 3
   * - Memory error on a counter block, tree node or tag line fetch
     - As for a counter block
     - 4
   * - Memory error on a counter block or tree node write-back
     - The write-back retires and the tree enters the failed state
     - 5
   * - Memory error on a tag line write-back
     - The write-back retires. A line whose tag the write carried then
       fails its tag check (type 1) once the tag line has been fetched
       again
     - 5
   * - Parent fetch of a write-back chain fails (error or verification)
     - The chain is discarded and the tree enters the failed state
       (STATUS.tree_failed). Every counter-mode request then gets SLVERR
       until the tree is initialized
     - 7
   * - Line of a re-encryption job fails verification
     - The line is left as it is, so it still fails later
     - 1
   * - Request waits for a key longer than KEY_WAIT_LIMIT
     - SLVERR for the line, writes not written
     - 8
   * - Key ID zeroized or locked with traffic in flight
     - See `Zeroize`_
     - none

A line whose memory read returned an error is never decrypted, and its data
tag is not checked. The fault log types are listed with FAULT_DATA1 below.

Fault log
---------

The fault log is a FIFO of 16 entries in both builds. An entry is pushed for
every case that has a type in the table above. When the FIFO is full, a new
entry is dropped and the lost count in FAULT_COUNT is incremented (it
saturates at 65,535). FAULT_DATA0 and FAULT_DATA1 show the oldest entry, and
writing one to FAULT_POP bit 0 removes it. While the log is empty both read
as zero, and a pop has no effect.

Up to two entries can arrive in one cycle. An entry raised by a request or
by a re-encryption job is pushed ahead of an entry raised by the metadata
engine in the same cycle. Room is judged on the fill at the start of the cycle, so an
entry that arrives while the log holds 16 entries is lost even if a pop
takes effect in the same cycle. Writing one to FAULT_POP bit 1 clears the
lost count. Entries lost in the cycle of the clear are counted after it.

An entry raised by a request is in the log, and IRQ_STATUS bit 1 is set,
no later than 18 cycles (40 ns) after the last R beat of its run or the B of
its burst is accepted. A read of FAULT_COUNT that starts after that shows
it.

An entry raised by the metadata engine or by a re-encryption job, rather
than by a request, has the internal bit set and its AXI ID and write bit
zero. Its address is the address of the metadata line or data line
concerned. An entry of type 2, 3 or 4 carries the address of the counter
block, tree node or tag line whose fetch or check failed, and an entry of
type 7 carries the address of the parent node whose fetch failed. Every
entry raised by the metadata engine carries the tree key slot number (64 or
16) in its key slot field, and a re-encryption job's entry for one of its
lines carries the page's key ID. A request's entry carries the key ID that
its lookup gave, under every policy.

Interrupt
---------

``ime_irq_o`` is high while any bit of IRQ_STATUS is set together with the
same bit of IRQ_ENABLE, and it follows both registers one cycle later. An
IRQ_STATUS bit is set by its event and cleared by writing one to it. A write
of one clears the bit at the end of its APB access phase, and an event in
that cycle keeps it set.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Bit
     - Source
     - Event
   * - 0
     - Health alarm
     - A health test fails (STATUS.health_alarm rises)
   * - 1
     - Fault logged
     - An entry is pushed into the fault log
   * - 2
     - Fault log overflow
     - An entry is lost because the fault log is full
   * - 3
     - Key command done
     - A LOAD command finishes, installed or aborted
   * - 4
     - Lockdown
     - A key ID is locked. A data tag mismatch on a key ID that is already
       locked does not lock it again and does not set the bit.
   * - 5
     - Tree failure
     - STATUS.tree_failed rises
   * - 6
     - Re-encryption done
     - A page's re-encryption job ends, committed or abandoned

Counters
--------

The traffic and miss counters are 32-bit, read-only, and wrap around. A
reset clears them. The traffic counters count line runs as defined under
`Line runs`_, so a WRAP burst that visits its first line twice counts two.
They are incremented when the run's response leaves (the last R beat of the
run, or the line's completion for a write). A run is counted at the latest
by the end of the cycle after the one in which that R beat or the burst's B is
accepted, so a counter read whose APB setup phase comes two or more cycles
later shows it. The hit and miss counters depend
on the metadata cache contents, which this specification does not fix, so a
test can check their sums but not their split.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Offset
     - Name
     - Counts
   * - 0x100
     - CNT_READ_LINES
     - Read runs answered
   * - 0x104
     - CNT_WRITE_LINES
     - Write runs answered
   * - 0x108
     - CNT_ERROR_LINES
     - Runs answered with SLVERR, reads and writes
   * - 0x10C
     - CNT_BYPASS_LINES
     - Runs answered under the bypass policy
   * - 0x110
     - CNT_XTS_LINES
     - Runs answered under the XTS policy
   * - 0x114
     - CNT_CTR_LINES
     - Runs answered under counter mode
   * - 0x118
     - CNT_CTR_HITS
     - Counter-block lookups served from the metadata cache without a walk
   * - 0x11C
     - CNT_CTR_MISSES
     - Counter-block lookups that started or joined a walk
   * - 0x120
     - CNT_META_FETCHES
     - Counter block and tree node reads issued to memory
   * - 0x124
     - CNT_TAG_FETCHES
     - Tag line reads issued to memory
   * - 0x128
     - CNT_META_WRITES
     - Counter block, tree node and tag line writes issued to memory
   * - 0x12C
     - CNT_KEY_MISSES
     - Page-key cache misses, each starting a derivation
   * - 0x130
     - CNT_OVERFLOWS
     - Re-encryption jobs committed

The three policy counters include runs answered with an error after a
successful lookup. Runs with an access fault or an error burst count only in
CNT_ERROR_LINES and the direction counters.


Performance
===========

The targets below are measured against a memory model with 100 ns latency
and the bandwidth of the build's channel (25.6 GB/s for the large build,
6.4 GB/s for the small build), shared by reads and writes.

Read latency is an absolute figure, not a difference from bypass. It is
counted in clock cycles from the last memory data beat of a line to the last
R beat of its run, and it is measured on reads that meet no other traffic,
with RREADY held high. Bypass has no latency target.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Measure
     - Target
   * - Bandwidth of streaming reads, streaming writes and an even mix,
       20,000 lines each
     - At least 90% of bypass in every mode and both builds
   * - Read latency, counter mode with a metadata cache hit
     - At most 8 cycles
   * - Read latency, XTS
     - At most 16 cycles

The counter-mode bandwidth target holds while counter blocks, tree nodes,
tag lines and page keys hit in their caches. It is measured after a warm-up
pass over a footprint of 16 pages (1,024 lines) in the large build and 4
pages (256 lines) in the small build. Two cases fall outside that condition.
A stream whose tag lines miss needs one tag line per eight data lines, so it
cannot exceed 8/9 (88.9%) of bypass. A write stream that enters a new page
every 64 lines needs a derivation per page, and it reaches 11.6% of bypass in
the large build and 31.0% in the small build (``make perf``, test
perf_ctr_new_page). A read stream into pages never written needs no key.


Register map
============

Every register is 32 bits wide at a 4-byte aligned offset on the APB port.
The register file can insert wait states, so an APB master must wait for
PREADY. An access answers PSLVERR and changes nothing in these cases:

* the offset is not in the tables below, or PADDR bits 1:0 are not zero,
* a write to a read-only register,
* a write that a register's own rules refuse.

A write changes only the bytes whose PSTRB bit is set, and a refusal rule
applies to the value the register would hold after the write. In a
write-only command register a byte whose PSTRB bit is clear is taken as
zero. Reads of write-only registers return zero. Bits not listed read as
zero and ignore writes. Access types are RO (read-only), RW (read and write), WO
(write-only) and W1C (write one to clear).

.. list-table::
   :header-rows: 1
   :widths: 14 26 10 20 30

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - CAP0
     - RO
     - see `Builds`_
     - Build sizes
   * - 0x004
     - CAP1
     - RO
     - see `Builds`_
     - Build widths
   * - 0x008
     - VERSION
     - RO
     - 0x00010000
     - Version 1.0
   * - 0x010
     - DEFAULT_POLICY
     - RW
     - 0
     - Policy and key ID of unmatched lines
   * - 0x014
     - STATUS
     - RO
     - 0
     - Engine state
   * - 0x018
     - IRQ_STATUS
     - W1C
     - 0
     - Interrupt events
   * - 0x01C
     - IRQ_ENABLE
     - RW
     - 0
     - Interrupt enables
   * - 0x020, 0x024
     - CTR_BASE_LO, CTR_BASE_HI
     - RW
     - 0
     - Counter area base and enable
   * - 0x028, 0x02C
     - TAG_BASE_LO, TAG_BASE_HI
     - RW
     - 0
     - Tag area base and enable
   * - 0x030, 0x034
     - TREE_BASE_LO, TREE_BASE_HI
     - RW
     - 0
     - Tree area base and enable
   * - 0x038, 0x03C
     - PROT_BASE_LO, PROT_BASE_HI
     - RW
     - 0
     - Protected window base and enable
   * - 0x040
     - KEY_WAIT_LIMIT
     - RW
     - 4096
     - Longest key wait in cycles
   * - 0x044
     - TREE_CMD
     - WO
     - 0
     - Tree initialization
   * - 0x050
     - KEY_CMD
     - WO
     - 0
     - Key load and zeroize
   * - 0x054
     - KEY_STATUS
     - RO
     - 0
     - Tree key and last load
   * - 0x058, 0x05C
     - LOCKDOWN_EN_LO, LOCKDOWN_EN_HI
     - RW
     - 0
     - Lockdown enable per key ID
   * - 0x060 to 0x07C
     - KEY_SHARE0_0 to KEY_SHARE0_7
     - WO
     - 0
     - Key share 0, eight words
   * - 0x080 to 0x09C
     - KEY_SHARE1_0 to KEY_SHARE1_7
     - WO
     - 0
     - Key share 1, eight words
   * - 0x0A0, 0x0A4
     - KEY_VALID_LO, KEY_VALID_HI
     - RO
     - 0
     - Working key present per key ID
   * - 0x0A8, 0x0AC
     - KEY_LOCKED_LO, KEY_LOCKED_HI
     - RO
     - 0
     - Locked per key ID
   * - 0x0B0, 0x0B4
     - KEY_BUSY_LO, KEY_BUSY_HI
     - RO
     - 0
     - Zeroize still draining per key ID
   * - 0x0B8, 0x0BC
     - KEY_CTR_VALID_LO, KEY_CTR_VALID_HI
     - RO
     - 0
     - Counter-mode working key present per key ID
   * - 0x0C0
     - ENTROPY_CFG
     - RW
     - 0x00000808
     - Sampling divider and min-entropy
   * - 0x0C4
     - RCT_CUTOFF
     - RW
     - 41
     - Repetition count test cutoff
   * - 0x0C8
     - APT_CUTOFF
     - RW
     - 793
     - Adaptive proportion test cutoff
   * - 0x0CC
     - RESEED_INTERVAL
     - RW
     - 1048576
     - DRBG output cycles between reseeds
   * - 0x0D0
     - HEALTH_STATUS
     - RO
     - 0x4
     - Health test state (the startup test runs from reset)
   * - 0x0D4
     - HEALTH_CTRL
     - WO
     - 0
     - Alarm clear
   * - 0x0E0
     - FAULT_COUNT
     - RO
     - 0
     - Fault log fill and lost count
   * - 0x0E4
     - FAULT_DATA0
     - RO
     - 0
     - Oldest fault, address
   * - 0x0E8
     - FAULT_DATA1
     - RO
     - 0
     - Oldest fault, details
   * - 0x0EC
     - FAULT_POP
     - WO
     - 0
     - Fault log pop and lost count clear
   * - 0x100 to 0x130
     - CNT_*
     - RO
     - 0
     - Traffic and miss counters (see `Counters`_)
   * - 0x400 + 16n
     - REGION_BASE(n)
     - RW
     - 0
     - First page of region n
   * - 0x404 + 16n
     - REGION_LIMIT(n)
     - RW
     - 0
     - Last page of region n, inclusive
   * - 0x408 + 16n
     - REGION_CFG(n)
     - RW
     - 0
     - Enable, policy and key ID of region n

Regions exist for n from 0 to 63 in the large build and 0 to 15 in the small
build. Offset 0x40C + 16n is unmapped, and so is every offset above the last
region.

Per-key-ID vectors
------------------

LOCKDOWN_EN, KEY_VALID, KEY_LOCKED, KEY_BUSY and KEY_CTR_VALID hold one bit
per data key ID. Bit k of the LO register is key ID k, and bit k of the HI
register is key ID 32 + k. Bits for key IDs at or above ``KEY_IDS`` read as
zero, so in the small build the HI registers and bits 31:16 of the LO
registers are always zero. The tree key slot is reported in KEY_STATUS.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Bit k is set while
   * - LOCKDOWN_EN
     - A data tag mismatch on key ID k locks the key ID.
   * - KEY_VALID
     - Key ID k holds a working key. Set when a LOAD finishes, cleared by a
       zeroize (or a LOAD that replaces the key), a lock and reset.
   * - KEY_CTR_VALID
     - Key ID k holds a counter-mode working key for the current tree epoch.
       Set when a LOAD finishes while the tree is ready, cleared like
       KEY_VALID and also by every tree initialization.
   * - KEY_LOCKED
     - Key ID k is locked. Cleared by a zeroize of key ID k and by reset.
   * - KEY_BUSY
     - Key ID k has been zeroized or locked, and some request, job or
       derivation still refers to the key it held.

Register fields
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Register
     - Bits
     - Field
   * - CAP0
     - 7:0
     - Trackers
   * -
     - 15:8
     - Key IDs (``KEY_IDS``)
   * -
     - 23:16
     - Regions
   * -
     - 27:24
     - Masking order d
   * -
     - 31:28
     - Tree levels in DRAM
   * - CAP1
     - 9:0
     - Data width in bits
   * -
     - 15:10
     - ``PAGES_LOG2``
   * -
     - 19:16
     - AES data lanes
   * -
     - 23:20
     - Walk slots
   * -
     - 31:24
     - AXI ID width
   * - DEFAULT_POLICY
     - 1:0
     - Policy: 0 bypass, 1 XTS, 2 counter mode, 3 reserved
   * -
     - 15:8
     - Key ID. A write with a key ID at or above ``KEY_IDS`` is refused.
   * - STATUS
     - 0
     - tree_ready: the tree has been initialized since reset
   * -
     - 1
     - tree_failed: a write-back chain was discarded or a counter block or
       node write-back failed, set until the next tree initialization
   * -
     - 2
     - health_alarm: a health test failed, set until cleared through
       HEALTH_CTRL
   * -
     - 3
     - startup_done: the startup test has passed and the DRBG is seeded,
       cleared by a health alarm
   * -
     - 4
     - key_busy: a LOAD command is running
   * -
     - 5
     - tree_init_busy: a tree initialization is running
   * - IRQ_STATUS, IRQ_ENABLE
     - 6:0
     - See `Interrupt`_
   * - \*_BASE_LO
     - 0
     - Enable of the area or window
   * -
     - 31:1
     - Base address bits 31:1. Bits below the area's alignment read as
       zero.
   * - \*_BASE_HI
     - 7:0
     - Base address bits 39:32
   * - KEY_WAIT_LIMIT
     - 31:0
     - Limit in clock cycles. A write of zero is refused.
   * - TREE_CMD
     - 0
     - Write one to start a tree initialization. Refused while one is
       running, while a LOAD is running, while STATUS.startup_done is
       clear, or while any of CTR_BASE, TAG_BASE, TREE_BASE and PROT_BASE
       is disabled. A write with bit 0 clear has no effect and is never
       refused.
   * - KEY_CMD
     - 7:0
     - Key slot: 0 to ``KEY_IDS`` - 1 for data key IDs, ``KEY_IDS`` for the
       tree key. A larger slot is refused.
   * -
     - 9:8
     - Operation: 1 LOAD, 2 ZEROIZE. Other values are refused. A LOAD of a
       key ID is refused from the cycle in which a data tag mismatch arrives
       that will lock it, before KEY_LOCKED is set.
   * - KEY_STATUS
     - 0
     - Tree key valid
   * -
     - 1
     - Tree key busy (its zeroize is still draining)
   * -
     - 2
     - The last LOAD was aborted
   * -
     - 15:8
     - Slot of the last LOAD
   * - KEY_SHARE0_i, KEY_SHARE1_i
     - 31:0
     - Key bytes 4i to 4i + 3 of the share, byte 4i in bits 7:0
   * - ENTROPY_CFG
     - 7:0
     - Sampling divider: one sample every N cycles. A write of zero is
       refused.
   * -
     - 15:8
     - Min-entropy per sample in 1/16 bit. A write of zero is refused.
   * - RCT_CUTOFF
     - 15:0
     - Repetition count test cutoff C
   * - APT_CUTOFF
     - 10:0
     - Adaptive proportion test cutoff C
   * - RESEED_INTERVAL
     - 31:0
     - DRBG output cycles between reseeds. A write of zero is refused. A
       new value takes effect at the next reseed.
   * - HEALTH_STATUS
     - 0
     - The repetition count test failed
   * -
     - 1
     - The adaptive proportion test failed
   * -
     - 2
     - The startup test is running
   * -
     - 3
     - The DRBG is seeded
   * - HEALTH_CTRL
     - 0
     - Write one to clear the health alarm
   * - FAULT_COUNT
     - 4:0
     - Entries in the fault log, 0 to 16
   * -
     - 31:16
     - Lost entries, saturating
   * - FAULT_DATA0
     - 31:6
     - Line address bits 31:6 (bits 5:0 read as zero)
   * - FAULT_DATA1
     - 7:0
     - Line address bits 39:32
   * -
     - 15:8
     - AXI ID
   * -
     - 22:16
     - Key slot (``KEY_IDS`` for the tree key)
   * -
     - 23
     - Write request
   * -
     - 27:24
     - Type: 1 data tag mismatch, 2 counter block verification, 3 tree
       node verification, 4 metadata or tag fetch error, 5 write-back
       error, 6 data memory error, 7 write-back chain discarded, 8 key wait
       limit
   * -
     - 30
     - Internal (raised by the metadata engine or a re-encryption job)
   * -
     - 31
     - Valid (the log is not empty)
   * - FAULT_POP
     - 0
     - Write one to remove the oldest entry
   * -
     - 1
     - Write one to clear the lost count
   * - REGION_BASE(n), REGION_LIMIT(n)
     - 27:0
     - Page number (address bits 39:12)
   * - REGION_CFG(n)
     - 0
     - Enable
   * -
     - 5:4
     - Policy
   * -
     - 15:8
     - Key ID. A write with a key ID at or above ``KEY_IDS`` is refused.

While a region is enabled, a write to its REGION_BASE or REGION_LIMIT, or a
write to its REGION_CFG that keeps the enable bit set, is refused. To change
a region, write REGION_CFG with the enable clear, change the region, then
enable it again. Writing REGION_CFG with the enable clear also takes the
policy and key ID written with it.

The four base register pairs are refused for writing while STATUS.tree_ready
is set, because moving a metadata area or the window would make the tree
unverifiable. They can be written any number of times until the first tree
initialization after a reset.


Testbench conventions
=====================

The DRAM model of every testbench starts with fixed contents, so that a
reference model can predict a read of a line that has not been written. The
64-bit little-endian word at byte address ``a`` (a multiple of 8) is
``splitmix64(a)``, computed in 64-bit arithmetic as follows:

.. code-block:: c

   uint64_t splitmix64(uint64_t a)
   {
       uint64_t z = a + 0x9E3779B97F4A7C15ull;
       z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
       z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
       return z ^ (z >> 31);
   }

For example, the words at addresses 0x0, 0x8 and 0x40 are
``0xE220A8397B1DCDAF``, ``0x9E5651B0EF953636`` and ``0xD6967248FBE68CC3``.
The metadata areas hold the same initial contents. The engine never relies
on them, because the tree starts pristine after every initialization.
