.. ===========================================================================
.. interface.rst : Henley-LLC interface specification
.. ===========================================================================

=====================================
Henley-LLC interface specification
=====================================

1 Design
========

Henley-LLC is a last-level cache of 4 MiB built from eight 512 KiB slices of
512 sets by 16 ways with 64-byte lines. Four AXI4 host ports and two
AXI4-Stream stash ports, one for each of two digitizers, send line requests
through a crossbar to the slice that owns each line. Four slices share each of the two AXI4 memory ports.
Registers, the window table, rings, maintenance and events are reached over
APB4. The whole block runs on one clock with one synchronous active-low
reset. The following diagram shows the units and the buses between them.
Every unit also reads its settings from hly_regs.

.. code-block:: text

                              +-------------------- uncached pieces ---------------------+
                              |                                                          |
                              |                                                          v
    host 0..3 AXI4 256b --> hly_host_port x4 --+--> hly_xbar <--> hly_slice x8 <--> hly_mem_port x2 --> AXI4 512b x2
                                               |                   ^        |
    stash AXIS 512b x2 ---> hly_stash x2 ------+             walks |        | events
                              ^                                    |        v
                         hly_ring_mgr                          hly_maint hly_events
                                                                   ^        |
                                                                   |        v
    APB4 -----------------> hly_regs (windows, partitions, rings, channels, error log) --> o_irq

The size of the block is set by two parameters of the top, hly_llc. The
following table gives the configurations that are built and tested.

=============  ======  ====  ==========================================
configuration  SLICES  SETS  use
=============  ======  ====  ==========================================
full           8       512   product, synthesis at full size, targets 1 and 4
test           8       64    most simulation tests
layout         2       64    place and route
=============  ======  ====  ==========================================

Line addresses are LA = PA[39:6] of the translated address. With
SB = log2(SLICES) and XB = log2(SETS), a line maps to slice
LA[SB-1:0] XOR F, where F is the SB-bit XOR fold of the tag LA[33:SB+XB]
(tag bit i goes to fold bit i mod SB). The set is LA[SB+XB-1:SB]. Consecutive
lines rotate through all slices.

2 Ports
=======

2.1 Clock and reset
-------------------

The following table lists the global signals.

==========  =====  =========================================================
signal      dir    description
==========  =====  =========================================================
i_clk       in     the one clock, 450 MHz
i_rst_n     in     synchronous active-low reset of the whole block
o_irq       out    interrupt, registered, active high (section 12)
==========  =====  =========================================================

2.2 Host ports
--------------

Each of the four host ports is an AXI4 subordinate with 256-bit data. Every
signal is a packed array indexed by host, for example
``i_host_araddr[h]``. The following table lists the signals of one port.

================  ===  =====  ===============================================
signal            dir  width  note
================  ===  =====  ===============================================
i_host_awvalid    in   1
o_host_awready    out  1
i_host_awid       in   6
i_host_awaddr     in   40
i_host_awlen      in   8
i_host_awsize     in   3      at most 5 (32 bytes)
i_host_awburst    in   2      FIXED, INCR and WRAP
i_host_awlock     in   1      exclusive is answered OKAY
i_host_awcache    in   4      ignored
i_host_awprot     in   3      ignored
i_host_awqos      in   4      ignored
i_host_awuser     in   2      non-temporal hint (table below)
i_host_wvalid     in   1
o_host_wready     out  1
i_host_wdata      in   256
i_host_wstrb      in   32
i_host_wlast      in   1
o_host_bvalid     out  1
i_host_bready     in   1
o_host_bid        out  6
o_host_bresp      out  2
i_host_ar*        in          as AW, with i_host_aruser
o_host_arready    out  1
o_host_rvalid     out  1
i_host_rready     in   1
o_host_rid        out  6
o_host_rdata      out  256
o_host_rresp      out  2
o_host_rlast      out  1
================  ===  =====  ===============================================

The host ports are the application cluster (0), the DSP array (1), the
PCIe endpoint's DMA (2) and the trigger processor (3). The following table
gives the AxUSER encoding.

=======  ==============================================
AxUSER   meaning
=======  ==============================================
0        use the window's non-temporal default
1        temporal
2        non-temporal
3        treated as 0
=======  ==============================================

2.3 Stash ports
---------------

Each of the two stash ports is an AXI4-Stream subordinate with 512-bit data.
Every signal is an array of STASH_PORTS (2) entries indexed by the port
number p, in the same way as the host ports. The header is sampled from TUSER
on the first beat of each burst. The following table lists the signals of one
port.

================  ===  =====  ===============================================
signal            dir  width  note
================  ===  =====  ===============================================
i_stash_tvalid    in   1
o_stash_tready    out  1
i_stash_tdata     in   512    byte 0 in bits 7:0
i_stash_tkeep     in   64     every beat must carry 64 bytes
i_stash_tlast     in   1
i_stash_tuser     in   160    burst header, first beat only
================  ===  =====  ===============================================

The following table gives the header layout.

=========  =========  ========================================================
bits       field      description
=========  =========  ========================================================
31:0       seq        sequence tag of the burst on its channel
95:32      timestamp  passed to the record
127:96     crc        CRC-32 of the payload
140:128    length     payload bytes, a multiple of 64 from 64 to 4096
143:141    channel    channel number c within the port
159:144    reserved   must be zero
=========  =========  ========================================================

Each port has eight channels of its own. Channel c of port p is channel
8p + c in the channel registers, the class counters and the records, so the
block has sixteen channels. The two ports share the cache, the rings and the
memory ports. A port never waits on the other port's faults, full rings,
record ring or register changes, except that their line requests share the
slices' stash queues (section 8).

2.4 Memory ports
----------------

Each of the two memory ports is an AXI4 manager with 512-bit data and 7-bit
IDs. The signals are packed arrays indexed by port, named ``o_mem_awvalid``,
``i_mem_awready``, ``o_mem_awid``, ``o_mem_awaddr`` (40), ``o_mem_awlen``,
``o_mem_awsize``, ``o_mem_awburst``, ``o_mem_wvalid``, ``i_mem_wready``,
``o_mem_wdata``, ``o_mem_wstrb``, ``o_mem_wlast``, ``i_mem_bvalid``,
``o_mem_bready``, ``i_mem_bid``, ``i_mem_bresp``, and likewise for AR and R.
AxLOCK, AxCACHE, AxPROT, AxQOS and AxUSER are not driven by the memory
ports. W beats can be presented before their AW is accepted, as AXI allows,
so the memory controller must accept them in that order.

Cached lines leave as whole-line write-backs (AxSIZE 6) with the line's byte
mask as strobes. Write-backs of lines of one aligned 256-byte block that reach
a memory port within COALESCE_WAIT cycles of the first are sent as INCR bursts
of up to 4 beats, one burst for each run of consecutive lines. A B response
acknowledges every line of its burst, and an error response is logged once for
each of those lines. Fills are single-beat reads with IDs 0 to 63, and the
uncached stream of host 2p+s uses ID 64+s on memory port p. Memory port 0
serves slices 0 to SLICES/2-1 and the uncached pieces of hosts 0 and 1. Memory
port 1 serves the other slices and hosts 2 and 3.

2.5 APB
-------

The register port is an APB4 completer with a 16-bit byte address and 32-bit
data. The following table lists the signals.

===============  ===  =====  ================================================
signal           dir  width  note
===============  ===  =====  ================================================
i_apb_psel       in   1
i_apb_penable    in   1
i_apb_pwrite     in   1
i_apb_paddr      in   16     bits 1:0 ignored
i_apb_pwdata     in   32
i_apb_pstrb      in   4      a write with a strobe low keeps those bytes
i_apb_pprot      in   3      ignored
o_apb_pready     out  1      low in the first access cycle, high in the second
o_apb_prdata     out  32
o_apb_pslverr    out  1      section 13
===============  ===  =====  ================================================

Every transfer has exactly one wait state. PADDR, PWRITE, PWDATA and PSTRB
are registered in the setup phase. The transfer is decoded and checked in the
first access cycle, in which a read samples its register and a write is
accepted or refused. PREADY, PRDATA and PSLVERR are driven from flops in the
second access cycle. The cycle of a write, named T in the sections below, is
its first access cycle, and an accepted write changes its register in cycle
T+1.

3 Windows and address decode
============================

Every host transaction and every ring address is decoded through a table of
sixteen windows, following the downstream memory windows of a HyperTransport
bridge (HyperTransport System Architecture, chapter 21, "DownStream HT to
Expansion Bus Memory Mapping"). Each window has the following fields.

=========  =====  ===========================================================
field      bits   meaning
=========  =====  ===========================================================
EN         1      window enabled
CACHEABLE  1      0 makes the window an uncached, strictly ordered pass-through
MODE       2      0 normal, 1 ring, 2 bypass (3 is refused)
ISO        1      requests through the window are isochronous
PART       3      partition of the lines allocated through the window
RING       3      ring that may stash into the window (ring mode)
NT         1      default non-temporal hint
DISCARD    1      whole-line reads consume the line
BASE       20     PA[39:20] of the first MiB
LIMIT      20     PA[39:20] of the last MiB, inclusive
REMAP      20     PA[39:20] that BASE translates to
=========  =====  ===========================================================

An address PA hits window w when EN is set and BASE <= PA[39:20] <= LIMIT.
The lowest-numbered window that hits wins. The translated address is
PA[39:20] - BASE + REMAP (modulo 2^20) with PA[19:0] unchanged. Every later
step (slice hash, tags, memory ports, maintenance ranges) uses the
translated address, so two windows with the same REMAP alias the same memory.
An address that hits no window is answered DECERR. A host transaction is
decoded once, at its first address, because a legal burst stays within one
4 KiB page and so within one window.

The following table gives the behaviour of each window kind.

=========  ======  ==========================================================
CACHEABLE  MODE    behaviour
=========  ======  ==========================================================
1          normal  read- and write-allocate in the window's partition
1          ring    as normal, and the window is a stash target for its RING
1          bypass  looked up in the owning slice, hits are served and updated
                   in place, misses are served from memory without allocation
0          any     uncached pass-through to the memory port, never looked up
=========  ======  ==========================================================

The non-temporal hint of a request is the window's NT bit unless AxUSER
overrides it. A non-temporal line is inserted at distant re-reference and a
non-temporal hit does not promote the line.

In a window with DISCARD set and MODE normal or ring, a read that covers all
64 bytes of a line in one line access (section 5.1) consumes that line. The
line is returned and then dropped from the cache without write-back, and its
value is undefined until it is written again. A read of part of a line never
consumes. In a window whose RING uses the overwrite or the capture policy, a
whole-line read is a plain read, because the producer can overwrite the line
between the read and its drop.

Uncached accesses do not see cached copies. Software must clean and
invalidate a range before its window is made non-cacheable. The result of an
uncached access to a line that the cache holds is undefined.

4 Window commit
===============

The window registers at offset 0x100 are a shadow copy. The decode uses the
active copy at offset 0x200. Software writes the shadow windows and then
writes 1 to COMMIT. The changed-window mask is the set of windows whose
shadow and active entries differ. From the COMMIT write until the swap, the
commit is pending (STATUS.COMMIT_PENDING).

While the commit is pending, each source accepts no new transaction that
hits a changed window under the active or the shadow table, and such a
transaction waits at its port. Transactions already accepted complete with
the attributes they decoded with. Each source counts its transactions in
flight per window, from acceptance to the last R beat or the B response (for
the stash, from the ring decision to the burst record, section 10.7). When
the counts of every changed window are zero in every source, the active
table takes the shadow in one cycle, the pending bit clears and the
COMMIT_DONE interrupt cause is set. A transaction accepted in the cycle of the
COMMIT write decodes under the active table, and one accepted in the cycle
after it may still do so. It is counted, so the swap waits for it. A commit
with no changed window completes in a few cycles.

A host port takes each address into a two-entry input register and decodes
it as it leaves. While the commit is pending, the port decodes a waiting
address under both tables from a copy registered one cycle after the address
appeared, which AXI keeps equal to the pins, and takes it one cycle later if
it hits no changed window. An address therefore waits at least two cycles at
its port while a commit is pending, and one of a changed window waits there
until the swap. An address taken while no commit is pending counts as in
flight in every window until it leaves the register, so the swap waits for
it and it decodes under the active table. An address taken under the pending
commit counts in no window while it is in the register, because it decodes
alike under both tables. If it is still there when a later commit starts, it
counts in every window for that commit.

A write that has been accepted counts in its window until its B response,
and its B needs its W data. A host that holds back the W data of such a write
to a changed window until a later read of a changed window returns therefore
stops the commit for good, because that read waits at the port for the swap.
Hosts must send the W data of their accepted writes without waiting for
reads issued after them while a commit may be pending.

A write to a shadow window register or to COMMIT while a commit is pending
is refused with PSLVERR. A commit that makes a window non-cacheable cleans
and invalidates the window's lines after the drain and before the swap
(section 11), so memory holds every line of the window when the swap is
seen and uncached accesses through it find no cached copy. The commit stays
pending, and transactions to changed windows keep waiting, until the last
of those cleans is done.

5 Host port transactions
========================

5.1 Reads and writes
--------------------

A host port accepts at least 64 read and 64 write transactions. How many more
it takes before it lowers ARREADY or AWREADY is free. It supports FIXED, INCR
and WRAP bursts of every size up to 32 bytes, with narrow transfers placed on
their byte lanes. Exclusive accesses are performed as normal accesses and
answered OKAY. QoS, cache and protection attributes are ignored.

A read is split into the lines it touches, and every line is read in full
from the owning slice. A WRAP read longer than a line that starts inside a
line reads its first line twice, once for the beats at each end of the burst,
and each is a line access of its own. Each beat returns the bytes of its
address from its line. A write gathers its beats into line writes with byte
masks, and bytes whose strobes are low are not written. A line write with
every byte enabled is a full-line write, which installs the line without
reading memory. A FIXED burst touches one address in every beat, so each beat
is its own line access.

The AR, AW and W inputs of a host port go straight into two-entry input
registers, and the ready outputs are driven from flops, so no decode or burst
check lies between a pin and its first flop or between a flop and a ready.

A read completes when its last beat has been sent. A write is complete when
every line of it has been performed by its slice (cacheable windows) or
acknowledged by memory (uncached windows), and only then is B returned.

5.2 Response order
------------------

The following rules hold at each host port.

* Beats of a transaction are returned in order.
* Read transactions of one ID return in AR order, and B responses of one ID
  in AW order.
* Read data of different IDs may interleave at line boundaries.
* Reads and writes are not ordered against each other, as AXI allows.
* Transactions answered DECERR or SLVERR without touching a slice take the
  same ordering path as the others.

5.3 Write data rules
--------------------

A write ends at its AWLEN or at an early WLAST, whichever comes first. When
WLAST comes early, the missing beats write nothing. When WLAST is late, the
beats after AWLEN are taken and discarded up to WLAST. Either case answers
SLVERR and logs ERR_WLAST. A W beat is never taken before the handshake of
its AW. W data may arrive in any relation to other transactions, and a host
may wait for read data before it sends W data of an earlier AW.

5.4 Uncached transactions
-------------------------

A transaction in a non-cacheable window is cut at 64-byte boundaries into
pieces. Each piece keeps the transaction's size and strobes, and is issued on
the host's memory port as one INCR burst (one beat for each beat of a FIXED
burst) with a fixed ID for that host. Pieces of one host are placed in a
single ordered stream. A read piece takes its place at its AR handshake.
A write piece takes its place in the cycle after its last W beat is taken,
so a write whose data waits on a read never blocks that read. The memory port issues no
read of a stream while an earlier write of that stream waits for its B, and
no write while an earlier read waits for its data. Uncached accesses of one
host are therefore performed in stream order.

A write piece whose last beat is taken in the cycle of an AR handshake is
therefore placed behind that read. The port takes no AR while a W beat from
an earlier cycle is still in its input register, so a write piece whose data
completed before the handshake is always ahead of the read. Each read beat carries the RRESP of its piece. BRESP is
the worst response of the write's pieces, DECERR above SLVERR above OKAY. A
write line whose strobes are all low is not sent.

6 Data and ordering
===================

6.1 What a read returns
-----------------------

Memory is the image of translated byte addresses. A cacheable read returns,
for each byte, the value of the latest write to that byte in the order in
which the owning slice performed them. For verification the following rules
follow from it.

* A write whose B response was received before a read's AR handshake is
  visible to that read, whatever the ports, windows and modes (cacheable
  windows).
* For bytes written by transactions that overlap the read in time, the read
  returns the value of one of those writes or the value before them, and
  which one is free.
* Two windows that alias one memory address are one line in the cache. When
  their ISO bits differ, requests of one source through the two windows may
  reach the slice in either order, so that order is free.
* Uncached reads see memory. A line that has been written back is seen by
  uncached reads only after the write-back, whose time is not visible at the
  ports, so tests keep uncached windows apart from cached data.

6.2 Requests that meet
----------------------

The following table gives the outcome wherever requests can meet on one
address or one resource.

=================================================  ===============================================
requests                                           outcome
=================================================  ===============================================
two lines of one source, same slice                issue order, arrival order within a set
same line, different sources                       performed in slice issue order, which is free
read and write of one host, same line              order free, as AXI allows
read during a fill of the same line                served from the fill, after the primary request
write during a fill of the same line               performed after the fill, so its bytes stand
write while the line's write-back is in flight     performed in the cache, later write-back follows
read of a line waiting in the write-back buffer    returns the buffer's bytes over memory
two write-backs of one line                        at most one in flight, the later one waits
uncached read and write of one host                stream order (section 5.4)
uncached requests of two hosts, same address       order free
commit and a transaction to a changed window       the transaction waits for the swap
commit and a transaction in flight                 the swap waits for the transaction
stash burst and a consumer read, same line         section 10.5
=================================================  ===============================================

6.3 Poison and memory errors
----------------------------

A line fill answered SLVERR or DECERR by memory installs the line poisoned.
A read of a poisoned line, and every read served from such a fill, answers
SLVERR. A full-line write clears the poison. A partial write that meets a
poisoned line drops the line and sends only its written bytes to memory as a
masked write, so memory keeps its own data in the other bytes. A poisoned
line is never written back. A bypass read that misses and is answered with an
error answers SLVERR without installing.

A write-back answered SLVERR or DECERR loses its bytes, and the error is
logged with the line's address. When the write-back was part of a coalesced
burst, every line of that burst is lost and logged. Reads of those bytes
afterwards return undefined values.

A partial write that hits a line with an uncorrectable data word is not
merged into the line. The line is poisoned and ERR_ECC_UNCORR is logged, as
for a read, and the write is answered OKAY. Its bytes are sent to memory as a
masked write, as for a partial write that meets a poisoned line, so memory
keeps its own data in the other bytes. When an older write-back of the line
is still in flight, the bytes of that write-back are placed under the
write's bytes in the same entry, so no byte that was still good is lost. The
line's own dirty bytes are lost (section 6.4), and reads of the line answer
SLVERR until a full-line write.

6.4 ECC
-------

Data lines carry SECDED per 64 bits, and tag and state entries carry SECDED
of their own. A single-bit error is corrected, the corrected entry is written
back in place, and the response is unchanged. An uncorrectable error in a
data word answers SLVERR, poisons the line and logs ERR_ECC_UNCORR. A
poisoned line is never written back, so a line that was dirty when its data
became uncorrectable loses its dirty bytes. An uncorrectable tag or state
entry invalidates the affected ways, and a dirty line lost that way is logged
as ERR_TAG_UNCORR. Scrub corrects single-bit errors in place. A scrub visit
checks one way. Visits go through the ways of each set and then the sets in
order, one starting at most every SCRUB_INTERVAL cycles, and an idle slice
completes a pass within SETS x 16 x (SCRUB_INTERVAL + 8) cycles. Every
single-bit error that is found is written back, however many are found close
together, and each is logged as ERR_ECC_CORR once.

7 Partitions and replacement
============================

Each line is allocated in the partition of its window, and only in the ways
of that partition's mask (PART_MASK). The mask that applies is the one in
force when the install (a fill or a full-line write miss) issues in the
slice, so a PART_MASK write governs the installs that issue after it. A
partition whose mask is empty allocates nothing, and its misses are served
from memory without allocation. A line is valid in at most one way.
Replacement is 2-bit RRIP over the masked ways. Hits and misses are not
visible at the ports and are compared only through counters (section 12).

8 Classes and arbitration
=========================

Requests belong to the host class (host ports) or the stash class (both
stash ports). The crossbar has an input queue and credits per slice and
class, so a full stash queue never blocks host requests. The requests of the
two stash ports to one slice share its stash queue and stash credits through
an arbiter with the rule below, and each response goes back to the port that
sent the request. Beside each input queue a write-data queue of two lines
holds the data and byte mask of writes, with credits of its own. Each input
queue hands its requests in order to the slice's issue window of the same
class (section 16.3). A read reaches the slice with every mask bit set and no
data. A request is isochronous when its window's ISO bit is set. Every
arbiter of the block uses one rule. Isochronous requests, and requests that have waited AGE_LIMIT cycles
or more, form the upper group, and the rest form the lower group. The upper
group is served round robin ahead of the lower, which is served round robin. A
request therefore waits at most a bounded time in every arbiter.

The class follows a request to memory. An MSHR keeps the partition and ISO
bit of the request that allocated it, and a re-armed MSHR takes those of its
new primary. A secondary miss changes neither. A write-back of an evicted,
cleaned or corrected line carries the partition of the line's tag entry with
ISO clear. A bypass write carries the partition and ISO bit of its request,
and an entry that a later write merges into keeps its own. An uncached piece carries its window's partition and ISO bit. The line
read and write-back requests of a slice and the uncached pieces carry both
fields to the memory port. The following table lists the arbiters and what
sets their upper group.

==================================  ============================================
arbiter                             isochronous input
==================================  ============================================
crossbar, host requests per slice   the request's ISO bit
crossbar, stash requests per slice  the request's ISO bit (the ring window's)
slice issue windows                 the candidate entry's ISO bit
slice MSHR fill and replay          the MSHR's ISO bit
slice MSHR send (line reads)        the MSHR's ISO bit
slice write-back buffer issue       the entry's ISO bit
memory port read, per slice         the line read's ISO bit
  and per uncached stream           the head read piece's ISO bit
memory port write and coalescing    the write-back's or write piece's ISO bit
crossbar responses                  none, every response is alike
==================================  ============================================

Correction writes, fills and replays keep their places above requests in the
slice issue order (section 16.3) whatever their ISO bits, except for a stash
candidate that has waited STASH_WAIT cycles (section 16.3), and the ISO bit
orders only requests of one arbiter. Requests of one source through one
window all carry the same bit, so the ISO bit never reorders them (section 6.1
gives the case of two windows that alias one address). The issue window can
reorder requests to different sets (section 16.3).

9 Errors
========

9.1 Responses
-------------

The following table lists every error response.

========================================================  =========  =========================
cause                                                     response   log cause
========================================================  =========  =========================
address in no enabled window                              DECERR     ERR_DECERR
burst crosses 4 KiB, WRAP length not 2, 4, 8 or 16,       SLVERR     ERR_BURST
WRAP address unaligned, or size above 32 bytes
write with early or late WLAST                            SLVERR     ERR_WLAST
read of a poisoned line or served by a failed fill        SLVERR     ERR_POISON_READ
fill answered SLVERR or DECERR by memory                  SLVERR     ERR_MEM_RD
uncorrectable data word                                   SLVERR     ERR_ECC_UNCORR
uncached piece answered with an error                     as memory  ERR_MEM_RD or ERR_MEM_WR
write-back answered with an error                         none       ERR_MEM_WR
uncorrectable tag or state entry losing a dirty line      none       ERR_TAG_UNCORR
single-bit error corrected                                none       ERR_ECC_CORR (cause only)
ring address in no ring window of its ring                record     ERR_STASH_NOWIN
consumer pointer write refused (section 10.8)             PSLVERR    ERR_CONS_REFUSED
stash protocol fault (partial beat, early or late TLAST)  record     ERR_STASH_PROTO
unmapped register, write to a read-only register          PSLVERR    none
refused register write (section 13)                       PSLVERR    none
refused trigger write (section 10.10)                     PSLVERR    none
========================================================  =========  =========================

A transaction that hits no window answers DECERR even when its burst is also
illegal. Burst type 3 is an illegal burst. A write is answered OKAY when its
bytes are placed, which includes a partial write that meets a poisoned line.
A transaction answered with an error for its burst or decode is not
performed. Its W beats are taken and discarded up to WLAST, and a read
returns the error on every beat. RDATA of a beat answered with an error is
undefined.

A read answered SLVERR for poison logs ERR_POISON_READ once for each line
access (section 5.1). A read served by a failed fill logs the fill's
ERR_MEM_RD as well.

9.2 Error log
-------------

The error log keeps the first error after it was cleared (cause, source and
address), a count of errors and an overflow bit that is set by any error
after the first. Corrected ECC errors set their cause bit and are not logged.
The source field is 0 to 3 for the host ports, 4 for stash port 0, 7 for
stash port 1, 5 for the registers, 6 for the maintenance engine and 8 plus
the slice number for the slices. The address is the one the source saw, which
is the host address for host-port errors, the translated address for slice
and memory errors, and the APB address of the pointer register for a refused
consumer-pointer write. An uncached piece answered with an error is logged
with its host port as the source and the translated address of the burst that
the memory port sent for it. Every write-back line that memory answers with
an error is logged on its own. Writing ERRLOG_COUNT clears the log.

No error is dropped on its way to the log, so the count is exact. A memory
port whose uncached write errors wait behind a run of read errors stops
taking write responses (BREADY low) until its queue of such errors has room.

10 Stash, tracker, rings and records
====================================

Each stash port has its own ingress (receiver, CRC, staging buffer, sequence
tracker, record path and retirement), its own eight channels and its own
record ring. The eight rings are shared, and each ring belongs to one port
(RING_CTRL.PORT), so a ring has exactly one producer. The ring manager makes
the ring decisions of both ports in one stage (section 10.9). Every rule of
this section holds for each port on its own, with "the record ring" meaning
the port's own record ring and "channel c" meaning channel c of the port.

10.1 Bursts
-----------

A burst is a run of beats ending in TLAST, with its header on the first beat.
Its payload is length/64 beats. A stash port takes beats while its record
ring is enabled (its REC_CTRL.EN), the slices have finished their
initialization walk, and its staging buffer has a free line. Beats that are not stored (beats
of a burst with an invalid header and beats past the declared length) are
taken without waiting for staging space. TREADY depends only on the port's own
state, so the first beat of every burst waits for a free staging line before
its header is seen, and every beat waits while the receiver holds eight closed
bursts that the ingress has not taken. A burst is corrupt in the following
cases.

* Its header is invalid (reserved bits set, length not a multiple of 64 or
  outside 64 to 4096, or its channel disabled when the first beat is taken).
* A beat has a TKEEP bit low.
* TLAST comes before the last payload beat (truncated) or after it
  (overlong). The beats after the length are discarded up to TLAST.
* The CRC-32 of the payload (IEEE 802.3, reflected, initial value all ones,
  final complement, bytes in address order) differs from the header.

When several faults meet in one burst, the record gives the first of header,
partial beat, truncated, overlong and CRC, in that order. The received length
is 64 times the number of beats up to and including TLAST, counting discarded
beats, and saturates at 65,535 beats. The computed CRC covers all 64 bytes of
every beat up to the declared length (up to 64 beats when the length field is
invalid), whatever TKEEP says, so a truncated burst's CRC covers the beats it
has. A partial beat or an early or late TLAST logs ERR_STASH_PROTO with
address 0, once per burst, also when the header is invalid. TKEEP is checked
on every beat up to TLAST, discarded beats included. A burst whose length
field is invalid has no early or late TLAST.

10.2 Sequence tracker
---------------------

Each channel keeps the lowest unresolved sequence E, a 64-bit map of the
bursts received in [E, E+63] and a 64-bit history of the bursts received in
[E-64, E-1]. Map bit i stands for E+i and history bit i for E-64+i. E is
loaded from CH_START_SEQ when the channel is enabled or resynchronized, with
the map and history cleared, and CH_EXPECT reads E. A resync of a disabled
channel loads E as well. While a channel is disabled, E changes only through
bursts whose first beat was taken while it was enabled. After reset every E
is 0. Differences are taken modulo 2^32 with d = S - E. A burst
with a valid header and sequence S is classified as follows.

=================================  ================================================
condition                          class and effect
=================================  ================================================
d < 64, not received               good, marked, then E advances over received bursts
d < 64, received                   duplicate
-64 <= d < 0, received in history  duplicate
-64 <= d < 0, not received         late
64 <= d < 2^31                     gap, E moves to S-63, the unreceived sequences
                                   passed over are lost and counted, S is marked,
                                   then E advances over received bursts
otherwise (older)                  late
=================================  ================================================

When E advances by k, the map and history move together as one 128-bit
vector (history in the low half) shifted right by k, so sequences that were
marked stay marked in the history and sequences passed over unreceived stay
clear. A later arrival of a lost sequence is therefore late, also when it was
once sent as a duplicate. Because map bit 0 is clear after every update, a gap
always loses at least one sequence, and its lost count is (d - 63) minus the
marked map bits that were passed over.

Good and gap bursts are stored. Late, duplicate and corrupt bursts are dropped
and counted. Corrupt bursts do not change the tracker. Section 10.7 gives the
bursts that a channel's enable or resync applies to. The tracker classifies
one burst every two cycles. It does not read CH_CTRL.EN when it classifies,
because the receiver already gives a burst of a disabled channel a header
fault.

10.3 Rings
----------

Each of the eight rings is a whole number of MiB at RING_BASE with producer
and consumer pointers in lines, each with a wrap bit. A burst of port p and
channel c is stored in the lowest-numbered enabled ring whose PORT is p and
whose CHANNEL_MAP has bit c, or dropped with reason no-ring when there is
none. The ring must lie in one
window. Its first and its last MiB must hit the same window under the active
table, and that window must be enabled, cacheable, in ring mode and have RING
equal to the ring's number, or the burst is dropped with reason no-window and
ERR_STASH_NOWIN is logged with the untranslated address of the ring line the
burst would have taken first. Ring lines are written with the window's
partition, ISO and NT bits, through its translation. Data lands at the
producer pointer in arrival order and wraps at the ring end. When a burst does
not fit the free space, the ring's policy applies. The following table gives
the policies.

===============  ===================================================================
policy           action when the burst does not fit
===============  ===================================================================
0 backpressure   the burst waits for space, later bursts wait behind it, and
                 the port stalls when staging is full
1 overwrite      the consumer pointer advances by the shortfall, added to RING_LOSS
2 drop-newest    the burst is dropped with reason ring full, and its lines are
                 added to RING_LOSS
3 capture        the ring is split into segments, and the burst is stored in the
                 active segment over its oldest lines (section 10.10)
===============  ===================================================================

A capture ring never lacks space, so it never holds its port and never drops
a burst for space, and it adds nothing to RING_LOSS. POLICY 3 selected
drop-newest in earlier versions of this specification, and a ring that needs
drop-newest must now use POLICY 2. Section 10.10 gives the placement and
pointers of a capture ring, and the rules of free space and of the consumer
pointer below apply to the other policies.

Free space is counted from the ring's reserved producer pointer, which moves
when space is granted. RING_PROD shows the visible producer pointer, which
moves when a stored burst retires (section 10.4). A ring is at least 16,384
lines and the staging buffer holds 256, so the consumer pointer moved by the
overwrite policy never passes the visible producer pointer. A
consumer-pointer write is accepted only when the new value lies between the
consumer and visible producer pointers in ring order (section 10.8).
Enabling a ring sets both pointers to 0, and a burst granted before that
enable retires without moving the new producer pointer.

A ring counts its granted bursts that have not retired. RING_CTRL.INFLIGHT
reads 1 while that count is nonzero, and a RING_CTRL write that changes PORT
is refused while it is 1, also when the ring is disabled. A ring therefore
changes port only when no burst of its old port can still retire into it,
and the retirements that pass after an enable without moving the producer
pointer (section 10.7) all come from one port.

A ring of size 0, or one whose last MiB would lie above PA[39:20] = 0xFFFFF,
lies in no window, and its bursts are dropped with reason no-window. RING_LOSS
counts from reset and is not cleared when the ring is enabled.

The ring decision is made in burst order for every burst, stored or
dropped, so that each gets a record slot. While a commit is pending, the
decision of a stored burst waits when its ring's first or last MiB hits a
changed window under the active or the shadow table. A stored burst counts
against its window from the decision to its retirement, so the commit's swap
waits for it.

10.4 Records
------------

Every accepted burst yields exactly one 64-byte record, written in the
port's burst order to the port's record ring at its REC_BASE (a translated address, in partition
REC_PART, never looked up in the window table). A record-ring slot is
reserved at the ring decision, before ring space is granted, so a full record
ring stops the stash at its ring decision and never holds a burst that is
counted against a window. A record is sent only after every data line of its
burst is acknowledged by its slice, and records are sent in burst order. A
burst retires when its record is acknowledged. REC_PROD then advances by one
and, for a stored burst, its ring's RING_PROD advances over its lines. Enabling the
record ring sets REC_PROD to 0, and a burst granted before that enable retires
without moving it. A record ring of size 0 is always full. The
following table gives the record layout in 32-bit words.

=====  ======================================================================
word   content
=====  ======================================================================
0      sequence
1      channel 8p + c in bits 3:0, class in bits 6:4, drop reason in
       bits 15:8, ring in bits 18:16
2, 3   timestamp
4      declared length in bytes (the header's length field)
5      received length in bytes
6      lost count
7      ring offset of the first line, in lines (0 when not stored)
8      received CRC
9      computed CRC
10     segment in bits 3:0, trigger burst in bit 8, end burst in bit 9
       (section 10.10)
11-15  zero
=====  ======================================================================

Classes are 0 good, 1 gap, 2 late, 3 duplicate and 4 corrupt. Drop reasons
are 0 none, 1 header, 2 partial beat, 3 truncated, 4 overlong, 5 CRC,
6 late, 7 duplicate, 8 no ring, 9 no window and 10 ring full. A good or gap
burst dropped at its ring decision keeps its class, and its tracker update
stands. The ring field is the chosen ring, or 0 for no-ring and for bursts
that are not good or gap. CH_CLASS counts every burst by its class. Word 10
is nonzero only for a burst stored in a capture ring, and for every other
burst it reads 0.

10.5 Stash and consumer on one line
-----------------------------------

The consumer reads only lines between its pointer and the producer pointer,
whose bursts are complete. A stash write to a line and a consumer read of it
therefore meet only when the producer has passed the consumer, in the
overwrite policy, or in the active segment of a capture ring, where the read
returns either burst's data. A range clean
that meets a stash into the same ring writes back the lines that are dirty
when its walker visits their set.

10.6 Staging and throughput
---------------------------

Payload is written into a staging buffer of 256 lines in four single-port
banks interleaved by line, in arrival order. A burst becomes ring data only
after its class and ring decision are known. Ring lines and records leave at
up to one line per cycle, so 4 KiB bursts (65 lines with the record) are
sustained at 64/65 of the port rate and target 1 at 25.6 GB/s passes without
backpressure. A record that is ready leaves ahead of ring lines. A stored
burst frees each staging line as it is read, and a dropped burst frees all
its lines at the decision. Staging lines are freed in arrival order, so a
dropped burst behind a stored burst that is still being read frees its lines
when that burst's last line is read. A burst of 64 bytes every two cycles is
classified without a stall. Such a stream loads the request port with exactly
one line per cycle (ring line and record), so a cycle in which the port is
idle is never made up, and a long run of it fills the queues ahead of the
ring decision until TREADY falls. With such streams on both ports, the requests of the
two ports to one slice also meet at its stash queue, which takes one request
a cycle, so TREADY falls far sooner than with one port.

Both ports together load the slices with up to 0.23 stash line per cycle
each at 25.6 GB/s per port. Both ports take 4 KiB bursts at 25.6 GB/s
without backpressure while their rings stay in the cache (an overwrite ring
held within its partition's ways, or a ring drained by consume-reads). When
both rings spill to memory, every stash line evicts a dirty line, and the
write-back buffers and memory ports then set the largest pair rate without
backpressure. That rate is a measured limit, not a figure of this
specification.

10.7 Register writes during traffic
-----------------------------------

A burst meets the register settings at four points, always in burst order.
The receiver reads CH_CTRL.EN when it takes the first beat, the tracker reads
the channel's E, map and history when it classifies, the ring manager reads
the rings, the record ring and the window table at the ring decision, and the
ring pointers move when the burst retires. A register write reaches each
point in one cycle. At each point the bursts handled under the old setting
therefore come before those handled under the new one, and no burst mixes
the two. The first beat is seen at the port, but classification and the ring
decision are not. For a write whose first APB access cycle is T, the
following table gives the setting that each burst is handled under.

=======================================  ==================================================
burst                                    setting
=======================================  ==================================================
first beat taken in cycle T or before    old CH_CTRL.EN at the receiver
first beat taken after cycle T           new CH_CTRL.EN at the receiver
already counted in REC_PROD by a read    old setting at the tracker and the ring decision
sampled before cycle T
last beat taken after cycle T            new setting at the tracker and the ring decision
any other burst                          either, but every burst after one that is handled
                                         under the new setting is also handled under it
=======================================  ==================================================

**Window commit.** From cycle T+1 of a COMMIT write until the swap, the ring
decision of a stored burst waits when its ring's first or last MiB hits a
changed window under the active or the shadow table, and every later burst
of the same port waits behind it (section 4). The other port's bursts are
decided as usual (section 10.9). The bursts of such a ring are split at one
burst. Those before it were granted by cycle T+1 and write every line with
the translation, partition, ISO and NT bits of the old table. Those from it
on are decided after the swap, under the new table. A burst that sits in
staging or waits for backpressure space when COMMIT is written waits in the
same way. It counts against no window while it waits, so the swap does not
wait for it. The swap does wait for the records of the bursts granted under
the old table into a changed window, so once STATUS.COMMIT_PENDING reads 0
they are counted in REC_PROD. A commit moves no ring pointer, and ring
offsets continue across the swap. When the new table does not hold the ring
in one ring window of its own ring, the bursts decided after the swap are
dropped with reason no-window and each logs ERR_STASH_NOWIN. Only the first
and last MiB of a ring are decoded. A lower-numbered window that covers MiBs
in the middle of a ring is seen by neither the wait nor the window check,
and ring lines keep the translation of the window of the ring's first MiB.
Records are never decoded, so a commit does not move them.

**Channel enable, disable and resync.** A CH_CTRL write that sets EN on a
disabled channel, or writes RESYNC, loads E from CH_START_SEQ and clears the
map and history in cycle T+1. A burst classified in that cycle or later is
classified against the loaded state, and the load replaces the update of
every burst classified before it. A burst classified before the load keeps
its class, which its record and CH_CLASS show. Clearing EN loads nothing. A
burst whose first beat saw the channel disabled is corrupt with reason
header and changes no tracker state. A burst whose first beat saw the
channel enabled is classified and stored as usual, also when the channel is
disabled, or disabled and enabled again, before it is classified. The ring
decision does not read CH_CTRL.

**Ring enable and disable.** A RING_CTRL write that clears EN stops grants
to the ring from cycle T+1. A burst granted before keeps the ring, offset
and translation of its grant, writes its lines and retires, and RING_PROD
advances over it at its retirement, in the ring size that the ring had at
the grant. A burst decided after the write goes to the lowest-numbered other
enabled ring that maps its channel, or is dropped with reason no-ring. A
burst that waits for backpressure space in the ring is decided again in the
same way, so disabling a ring releases the stash from a ring that is not
consumed. Enabling a ring sets RING_CONS and RING_PROD to 0 in cycle T+1, so
the next transfer reads and checks both at 0. The bursts decided from cycle
T+2 on see the ring. Every burst granted before the enable, also one granted
before an earlier disable, retires without moving the new RING_PROD, and its
lines are written at their old offsets through the old translation. Those
lines are issued ahead of the lines of every burst granted after the enable,
so a later burst that writes the same line overwrites them, and a consumer
that reads only from RING_CONS to RING_PROD never sees them. RING_LOSS keeps
counting across both edges. Section 10.10 gives the capture state that the
edges change.

**Record ring enable.** Clearing a port's REC_CTRL.EN lowers that port's
TREADY from cycle T+1 and stops that port's ring decisions, so its bursts
already taken wait. The other port is not affected. Bursts granted
before the write write their records at the slots of their grant and retire,
and REC_PROD advances over them in the record-ring size of the grant.
Setting EN sets REC_PROD and REC_CONS to 0 in cycle T+1. Records of bursts
granted before it go to their old slots without moving the new REC_PROD, and
the waiting bursts take the new slots from 0.

10.8 Consumer pointer writes
----------------------------

A RING_CONS write is checked in its first access cycle against RING_PROD and
the consumer pointer of that cycle, which includes every overwrite move of
the cycles before, and bytes not written by the strobes keep that pointer's
value. The write is accepted when the new value lies from the consumer
pointer to RING_PROD in ring order. The overwrite policy moves the consumer
pointer in the cycle in which it grants a burst with a shortfall, and a write
to the same ring whose first access cycle falls in that cycle is refused,
because the move and the write cannot both take effect. An accepted write
takes effect in the cycle after its first access cycle. A full-ring decision
that read the pointer before then is made again, so a move always starts
from the written value. Neither update is lost, and one of the following
outcomes results.

* The write is accepted, and RING_CONS holds its value until a later write
  or move.
* The write is refused, and RING_CONS holds the value that the move gave it.

A refused write leaves the pointer as it is, answers PSLVERR and logs
ERR_CONS_REFUSED with source 5 and the APB address of the register written.
A write whose value was in order when software last read RING_CONS and
RING_PROD is refused only when the overwrite policy has moved that ring's
consumer pointer since software read RING_CONS, so the ring's RING_LOSS has
grown. Software then reads RING_CONS again and retries. A REC_CONS write, or
a RING_CONS write to a ring with another policy, is refused only for its
value.

The log entry of a write refused in cycle T sets INT_CAUSE bit 10 in cycle
T+2 and is in ERRLOG_INFO, ERRLOG_ADDR_LO, ERRLOG_ADDR_HI and ERRLOG_COUNT
from cycle T+3. The next transfer has its first access cycle in T+3 at the
earliest, so every transfer after the refused write reads the entry, and a
later write to ERRLOG_COUNT clears it. Every refusal is counted once. When
another error reaches the log in the same cycle, the other error is the one
kept in ERRLOG_INFO.

10.9 Ring decisions of two ports
--------------------------------

The ring manager makes the decisions of both ports in one stage. It takes a
new decision request in round-robin order among the ports that have one
waiting, registers it and grants it in the next cycle. In the cycle of a
grant it can take the other port's request, so decisions of different ports
are granted in consecutive cycles, and decisions of one port are granted at
most every second cycle, as with one port. Two streams of 64-byte bursts, one
burst every two cycles on each port, are therefore decided without a stall.
Their line requests still meet at the slices, as section 10.6 states.

A decision that cannot be granted (a backpressure ring without space, a ring
window held by a commit, a full record ring, or a decision that is made
again) holds the later bursts of its own port only. It gives up the stage
after each try, and the other port's waiting request is taken next, so a
held burst never keeps the other port from being decided. The two ports
touch disjoint rings and record rings, so one port's decision never changes
the space, the pointers or the window of the other's. Retirements of both
ports can happen in one cycle. A window commit waits for the stored bursts
of both ports that count against a changed window.

The stage keeps the port it took last and takes the other port first when
both have a request. A request is therefore taken in its first or second
cycle and, when it can be granted, granted in the next cycle. In the cycle of
a grant that fails because its decision is made again, the stage takes the
other port's waiting request and takes the failed port's request again in
the next cycle. When the other port has no request, the failed port's
request is decided again in the cycle of the failed grant, as with one port.

10.10 Trigger capture
---------------------

A ring with POLICY 3 captures the bursts around a trigger. It is split into
2^K equal segments, where K is the ring's CAP_CTRL.LOG2_SEGS (1 to 4), and a
segment holds L = RING_SIZE x 16,384 / 2^K lines, so it is at least 1,024
lines (64 KiB). Segment s holds the ring offsets from s x L to (s + 1) x L - 1.
Each segment is in one of the following states.

========  ===============================================================
state     meaning
========  ===============================================================
active    takes the ring's stored bursts (exactly one segment)
reserved  chosen by the open trigger, becomes active at its end burst
closing   the previous active segment, from the end burst's grant to its
          retirement
locked    holds a finished capture and is never written until it is freed
free      none of the above
========  ===============================================================

**Placement.** Bursts are stored in the active segment in burst order. The
reserved producer pointer lies in the active segment, and a burst's lines go
to the offsets that follow it, wrapping from the segment's last line to its
first as a burst wraps at the ring end in the other policies. The active
segment therefore holds the latest L lines of the ring and overwrites its
oldest lines without waiting. Overwritten lines are the purpose of the policy
and are not added to RING_LOSS. The ring decision of a capture ring does not
read RING_CONS, which software can write as for a drop-newest ring to no
effect, and a capture ring never sets the RING_WMARK cause. A decision still
waits for a full record ring and for a window commit, and a burst is still
dropped with reason no-window as section 10.3 states.

RING_PROD moves when a stored burst retires, as in the other policies, to
the offset that follows the burst's last line in its segment. Its wrap bit
toggles when the burst wraps at its segment's end. When the retiring burst
lies in another segment than RING_PROD, which happens for the first burst
after a segment change, RING_PROD moves to that segment's first line plus the
burst's lines and keeps its wrap bit.

**Trigger.** Software starts a capture by writing 1 to the ring's
CAP_TRIGGER. A write whose first access cycle is T is accepted when all of the
following hold in cycle T.

* The ring's RING_CTRL.EN is 1 and its POLICY is 3.
* No trigger of the ring is open (CAP_STATUS.STATE is 0).
* A segment other than the active one is free.

An accepted write opens the trigger and reserves the first free segment after
the active one in ring order (active + 1, active + 2 and so on, modulo 2^K).
Any other write that sets bit 0 is refused. It answers PSLVERR, changes no
capture state, adds 1 to the ring's CAP_MISSED and sets INT_CAUSE bit 21
(CAP_MISS), and the active segment goes on capturing. Every transfer after the
refused write reads the new count and the cause. A CAP_TRIGGER write that
does not set bit 0, or whose PSTRB[0] is low, changes nothing and is accepted.

The trigger burst is the first burst stored in the ring whose grant falls in
cycle T+1 or later. A burst granted in cycle T or before is a pre-trigger
burst. The cycle of a grant is not seen at the ports, so the order against the
write is free within the bounds of section 10.7. The trigger burst is never a
burst already counted in REC_PROD by a read sampled before cycle T, and it is
never later than the ring's first stored burst whose last beat was taken after
cycle T. A burst that is not stored (dropped with reason no-window) neither
takes the trigger nor counts as a post-trigger line.

**Post-trigger lines and the end burst.** From the trigger burst on, the ring
counts the lines it stores, those of the trigger burst included. The burst
that brings the count to CAP_POST or more is the end burst, so when CAP_POST
is at most the trigger burst's lines, the trigger burst is also the end
burst. CAP_POST lies from 0 to L - 64, so the lines from the trigger burst's
first line to the end burst's last line never exceed L, and the trigger
burst is never overwritten by its own post-trigger data.

**Segment change and lock.** At the end burst's grant the reserved segment
becomes active and the reserved producer pointer moves to its first line, so
the next stored burst of the ring is stored there. The old active segment is
closing until the end burst retires. In the cycle after that retirement, which
is the cycle in which RING_PROD and REC_PROD first show the end burst, the
closing segment is locked, the trigger closes and CAP_STATUS shows both.
INT_CAUSE bit 22 (CAP_LOCK) is set in that cycle or the next. The lines of a
locked segment are complete in the cache or in memory, because every burst
stored in the segment retired before the end burst. A trigger stays open from
its acceptance until its segment locks, so a ring has at most one closing
segment, a closing segment is never reserved, and a trigger written while a
segment is closing is refused and counted.

The following table gives the trigger state that CAP_STATUS.STATE reads.

=====  ========  ============================================================
value  name      meaning
=====  ========  ============================================================
0      idle      no open trigger
1      armed     trigger accepted, trigger burst not yet granted
2      post      trigger burst granted, end burst not yet granted
3      closing   end burst granted and not yet retired
=====  ========  ============================================================

**Reading and freeing.** Software reads a locked segment through the ring's
window in any order. Whole-line reads of a capture ring's window are never
consumed, also in a window with DISCARD set (section 3), because the active
segment can overwrite a line between the read and its drop. Software frees
segments by writing their bits to CAP_FREE. A bit of a segment that is not
locked is ignored, as is a bit at or above 2^K. A CAP_FREE write whose first
access cycle is T frees the segments that are locked in cycle T+1, which
includes a closing segment whose end burst retired in cycle T or before, and
every later transfer sees them free. A CAP_FREE write is never refused.
Software frees only the segments that CAP_STATUS shows locked.

**Settings.** CAP_CTRL and CAP_POST are writable only while the ring is
disabled. A CAP_CTRL write whose LOG2_SEGS lies outside 1 to 4 is refused. A
CAP_POST write whose value exceeds L - 64, for the held RING_SIZE and
LOG2_SEGS, is refused. RING_SIZE and LOG2_SEGS can change after CAP_POST, so
a RING_CTRL write that sets EN with POLICY 3 is refused when CAP_POST exceeds
L - 64 for the held RING_SIZE and LOG2_SEGS, which includes every ring of
size 0. Each check uses the written word merged with the held word under
PSTRB. These refusals answer PSLVERR as in section 13 and are not counted in
CAP_MISSED.

**Enable and disable.** The RING_CTRL write that sets EN (cycle T, section
10.7) clears the locked mask and the closing segment, makes segment 0 active,
and closes any open trigger with its reserved segment, so every later
transfer reads CAP_STATUS as 0. Disabling the ring stops its grants from
cycle T+1 as section 10.7 states. An open trigger stays open while the ring is
disabled, and the bursts granted before the disable retire and move RING_PROD,
so an end burst among them locks its closing segment and sets CAP_LOCK as
usual. A retirement that passes after an enable without moving the producer
pointer changes no capture state. It never locks a segment or sets CAP_LOCK,
also when it is the end burst of a trigger that the enable closed. The
settings, the locked mask and CAP_MISSED are kept while the ring is disabled,
and CAP_FREE acts then as well.

**Records.** Every burst still yields exactly one record. A burst stored in a
capture ring gives in word 10 the segment that it was stored in, bit 8 for the
trigger burst and bit 9 for the end burst. A trigger burst that is also the
end burst sets both. Word 7 still gives the ring offset of the first line. A
capture therefore runs in the record ring from a trigger burst to the next
end burst, and the offsets and lengths of the records give which earlier
lines of the segment were overwritten.

**Races.** The following table gives the outcome of each event that can meet
a trigger write whose first access cycle is T.

==================================  ==========================================================
event                               outcome
==================================  ==========================================================
stored burst of the ring granted    a pre-trigger burst, and the trigger burst is granted in
in cycle T                          cycle T+1 or later
CAP_FREE write                      APB carries one transfer at a time, so a free and a trigger
                                    never share an access cycle, and a trigger written after a
                                    free sees the freed segments
end burst retires in cycle T        the trigger is refused and counted, because STATE reads 3
                                    in cycle T
RING_CTRL write that clears EN      a trigger written after it is refused and counted. A
                                    trigger accepted before it stays open, takes a trigger
                                    burst only when one is granted before the disable, and is
                                    closed by the next enable
window commit                       the commit changes no capture state. The trigger burst is
                                    the first stored burst granted after cycle T on either side
                                    of the swap, with the translation of its own grant. The swap
                                    waits for the records of the bursts granted into a changed
                                    window, so a segment whose end burst was granted into it is
                                    locked when STATUS.COMMIT_PENDING reads 0
every other segment locked          the trigger is refused and counted, and the active segment
                                    goes on capturing. A trigger after a CAP_FREE of a locked
                                    segment is accepted
record ring disabled or full        the trigger stays armed until a burst of the ring is granted
==================================  ==========================================================

**Reset.** A reset in a post-trigger phase ends the capture without a lock or
CAP_LOCK, and the data of every segment is lost with the cache contents
(section 14). After reset every ring is disabled, CAP_CTRL.LOG2_SEGS is 1,
CAP_POST is 0, and CAP_STATUS and CAP_MISSED read 0. A trigger written in the
first cycle after reset is refused because its ring is disabled, and
CAP_MISSED then reads 1.

11 Maintenance
==============

The maintenance engine runs clean, invalidate or clean-invalidate over a
range of translated line addresses, a partition or the whole cache, beside
traffic. A range operation matches the lines whose translated line address
lies from MAINT_START to MAINT_END inclusive, a partition operation matches
the lines whose tag entry holds PART, and a whole-cache operation matches
every valid line. Clean writes back dirty lines and keeps them clean.
Invalidate drops clean lines and keeps dirty ones, and MAINT_KEPT counts
them. Clean-invalidate writes back dirty lines and drops every matching line.
No operation discards dirty data. Lines that are dirty when the walker visits
their set are written back before the operation completes, and lines written
after that visit may stay dirty.

A range whose MAINT_START lies above its MAINT_END wraps through the top of
the translated address space and matches the lines from MAINT_START up and
from 0 to MAINT_END. A command with OP 0 or SCOPE 3 changes no line. It
completes a few cycles after the START write, sets MAINT_DONE and leaves
MAINT_KEPT at 0. Every user operation sets MAINT_KEPT when it completes. An
invalidate sets it to the number of matching lines that were dirty when the
walker first visited their set, and clean and clean-invalidate set it to 0.
Poisoned lines are never dirty, so invalidate and clean-invalidate drop them
and clean leaves them. A dropped line leaves its partition's occupancy count
(PART_OCC), and walks change no hit or miss counter and no replacement
state.

The walker reads every line it writes back, with the data ECC of section
6.4. A corrected word is logged as ERR_ECC_CORR, and clean writes the
corrected line back in place. An uncorrectable word is logged as
ERR_ECC_UNCORR with the line's translated address and loses the line's dirty
bytes, as for any poisoned line. Clean then keeps the line poisoned, and
clean-invalidate drops it.

The engine starts every slice's walker, which visits every set through the
slice's issue stage at background priority, promoted after AGE_LIMIT cycles of
waiting, so neither traffic nor the walk starves. A walker keeps four sets in
flight, and visits of one set are kept apart by the set interlock. On its
first visit of a set the walker records the matching dirty ways in a 16-bit
mask, and it revisits the set, one write-back per visit, until the mask is
empty, so a set takes at most 17 visits. A line that is held by an MSHR fill
in progress or locked for replays is visited again later. The operation
completes, MAINT_DONE is set and MAINT_STATUS.BUSY clears when every slice has
walked all its sets and every write-back that the walk caused has its B
response. A slice reports done when every write-back entry that its buffer
holds after the last visit has its B response, which includes the write-backs
of traffic in that buffer. A fully dirty full-size cache is cleaned within
50,000 cycles with no other traffic. A START written while the engine is busy
is refused. STATUS.MAINT_BUSY and MAINT_STATUS.BUSY read 1 from the cycle
after the START write until MAINT_DONE is set, and while a commit's clean
runs. The engine takes OP, SCOPE, PART and the range at the START write.
Writes to the range registers and MAINT_CMD writes without START are accepted
while it is busy and change only the registers, never the running operation.

A commit runs a clean-invalidate over the new translated range of every
changed window that is enabled and non-cacheable in the shadow table, from
REMAP to REMAP + LIMIT - BASE (modulo 2^20, so the range may wrap) in MiB,
after the drain and before the swap, while the hold is on. The windows are
cleaned one after another, lowest number first, and a window whose LIMIT lies
below its BASE hits no address and is skipped. The commit's clean waits for a
user operation that is running, and the engine is busy (STATUS.MAINT_BUSY)
while it runs. A START accepted in the cycle in which the engine takes a
commit's range runs after that range. MAINT_DONE and MAINT_KEPT belong to user
operations only. A commit that changes the base, limit or remap of a cacheable
window cleans nothing, because the cache holds translated addresses, so lines
stay valid for the memory they belong to.

12 Events and interrupts
========================

Per-partition occupancy, hit and miss counters, the per-partition line
counters of each memory port (section 17.5), per-channel class counters and
per-ring loss counters are 64 bits wide and are read through a snapshot taken
by writing EVT_SNAPSHOT. The class counters count from reset, and enabling a
channel does not clear them. INT_CAUSE bits are set by events and cleared by
writing 1. A cause whose condition still holds is set again in the next cycle.
o_irq is the registered OR of the causes enabled by INT_ENABLE. The following
table lists the cause bits.

=====  ================  ==================================================
bit    name              set by
=====  ================  ==================================================
0-11   error causes      the causes of section 9, by their number
16     COMMIT_DONE       window commit swap
17     MAINT_DONE        maintenance completion
18     RING_WMARK        an enabled ring's fill level at or above its watermark
19     REC_WMARK         stash port 0's enabled record ring at or above its watermark
20     REC_WMARK1        stash port 1's enabled record ring at or above its watermark
21     CAP_MISS          a refused CAP_TRIGGER write (section 10.10)
22     CAP_LOCK          a capture segment locked at its end burst's retirement
=====  ================  ==================================================

CAP_MISS and CAP_LOCK are set by an event, not by a condition, and the ring
is found in CAP_MISSED and CAP_STATUS. The missed-trigger counters are 32 bits
wide, saturate at 0xFFFFFFFF, count from reset and are read directly, without
the snapshot. Enabling a ring does not clear its counter.

13 Registers
============

All registers are 32 bits. Unmapped addresses, writes to read-only registers
and refused writes answer PSLVERR and change nothing. Reads of write-only
bits and of bits outside the listed fields return 0, and writes to those bits
are ignored. The following table gives the global registers.

=======  ================  ==========  ====  ===========================================
offset   name              reset       type  fields
=======  ================  ==========  ====  ===========================================
0x000    ID                0x484C5901  RO    block identifier
0x004    CONFIG            by build    RO    3:0 log2 SLICES, 7:4 log2 SETS, 15:8 ways
0x008    STATUS            0           RO    0 INIT_DONE, 1 COMMIT_PENDING, 2 MAINT_BUSY
0x00C    COMMIT            -           WO    0 write 1 to commit, refused while pending
0x010    AGE_LIMIT         64          RW    7:0 arbiter age limit in cycles
0x014    COALESCE_WAIT     8           RW    7:0 write-back coalescing wait in cycles
0x018    SCRUB_INTERVAL    0           RW    23:0 scrub visit interval in cycles, 0 off
0x020    INT_CAUSE         0           W1C   causes of section 12
0x024    INT_ENABLE        0           RW    enables of the same bits
0x030    ERRLOG_INFO       0           RO    4:0 cause, 11:8 source, 31 valid
0x034    ERRLOG_ADDR_LO    0           RO    address 31:0
0x038    ERRLOG_ADDR_HI    0           RO    7:0 address 39:32
0x03C    ERRLOG_COUNT      0           RW    30:0 count (saturating), 31 overflow, any write clears the log
0x040    PART_MASK[p]      0xFFFF      RW    15:0 way mask of partition p, at 0x040 + 4p
0x0C0    BW_CTRL[p]        0           RW    1:0 MODE, 13:2 RATE, 25:16 BURST of partition p,
                                             at 0x0C0 + 4p (section 17.1)
=======  ================  ==========  ====  ===========================================

The window registers repeat every 16 bytes, shadow copies at 0x100 + 16w
(RW) and active copies at 0x200 + 16w (RO). The following table gives one
window.

=======  ==========  ======  ===================================================================
offset   name        reset   fields
=======  ==========  ======  ===================================================================
+0x0     WIN_CTRL    0       0 EN, 1 CACHEABLE, 3:2 MODE, 4 ISO, 7:5 PART, 10:8 RING, 11 NT, 12 DISCARD
+0x4     WIN_BASE    0       19:0 PA[39:20]
+0x8     WIN_LIMIT   0       19:0 PA[39:20], inclusive
+0xC     WIN_REMAP   0       19:0 PA[39:20]
=======  ==========  ======  ===================================================================

A WIN_CTRL write with MODE 3 is refused. The ring registers repeat every 32
bytes at 0x400 + 32r. Registers other than RING_CONS and RING_WMARK are
writable only while the ring is disabled, except that a write that only clears
EN is accepted. Enabling a ring sets both pointers to 0. A write that
changes PORT is refused while INFLIGHT reads 1 (section 10.3). The write
changes PORT when bit 3 of its value, merged with the held word under PSTRB,
differs from the held PORT, and INFLIGHT is sampled in its first access cycle.
A write that sets EN with POLICY 3 is refused when the ring's CAP_POST is out
of range (section 10.10). Writes to INFLIGHT are ignored. CHANNEL_MAP bit c
selects channel c of the ring's port. The following table gives one ring.

=======  ============  ======  ====  =======================================================
offset   name          reset   type  fields
=======  ============  ======  ====  =======================================================
+0x00    RING_CTRL     0       RW    0 EN, 2:1 POLICY, 3 PORT, 15:8 CHANNEL_MAP,
                                     16 INFLIGHT (RO)
+0x04    RING_BASE     0       RW    19:0 PA[39:20]
+0x08    RING_SIZE     1       RW    7:0 size in MiB, 1 to 255
+0x0C    RING_PROD     0       RO    23:0 line offset, 31 wrap
+0x10    RING_CONS     0       RW    23:0 line offset, 31 wrap, refused outside the ring order
+0x14    RING_WMARK    0       RW    23:0 fill level in lines
+0x18    RING_LOSS_LO  0       RO    lines lost, bits 31:0
+0x1C    RING_LOSS_HI  0       RO    lines lost, bits 63:32
=======  ============  ======  ====  =======================================================

The capture registers of ring r are at 0x300 + 32r (section 10.10).
CAP_CTRL and CAP_POST are writable only while the ring is disabled, and
offsets +0x18 and +0x1C are unmapped. The following table gives the capture
registers of one ring.

=======  ============  ======  ====  =======================================================
offset   name          reset   type  fields
=======  ============  ======  ====  =======================================================
+0x00    CAP_CTRL      1       RW    2:0 LOG2_SEGS, 2^LOG2_SEGS segments, refused outside
                                     1 to 4
+0x04    CAP_POST      0       RW    23:0 post-trigger lines, refused above segment lines
                                     minus 64
+0x08    CAP_TRIGGER   -       WO    0 write 1 to trigger, refused when not accepted
+0x0C    CAP_FREE      -       WO    15:0 write 1 to free a locked segment
+0x10    CAP_STATUS    0       RO    15:0 LOCKED, 19:16 ACTIVE, 23:20 RESERVED,
                                     27:24 CLOSING, 29:28 STATE
+0x14    CAP_MISSED    0       RO    31:0 refused triggers (saturating)
=======  ============  ======  ====  =======================================================

LOCKED has bit s set for each locked segment s. RESERVED gives the reserved
segment while STATE is 1 or 2, CLOSING gives the closing segment while STATE
is 3, and each reads 0 otherwise.

Each stash port p has its own record ring, whose registers are at
0x500 + 32p. REC_CTRL, REC_BASE and REC_SIZE are writable only while that
REC_CTRL.EN is 0, except that a write that only clears EN is accepted. While
it is 0, port p holds its TREADY low. Offsets +0x18 and +0x1C of each record
ring and the addresses from 0x540 to 0x5FC are unmapped. The following table
lists the registers of one record ring.

=======  ============  ======  ====  =======================================================
offset   name          reset   type  fields
=======  ============  ======  ====  =======================================================
+0x00    REC_CTRL      0       RW    0 EN, 7:5 PART
+0x04    REC_BASE      0       RW    19:0 translated PA[39:20]
+0x08    REC_SIZE      1       RW    7:0 size in MiB
+0x0C    REC_PROD      0       RO    23:0 record offset, 31 wrap
+0x10    REC_CONS      0       RW    23:0 record offset, 31 wrap, refused outside the ring order
+0x14    REC_WMARK     0       RW    23:0 fill level in records
=======  ============  ======  ====  =======================================================

The channel registers repeat every 16 bytes at 0x600 + 16c for the sixteen
channels (c = 8p + channel of port p). The following table gives one
channel.

=======  =============  ======  ====  ===============================================
offset   name           reset   type  fields
=======  =============  ======  ====  ===============================================
+0x0     CH_CTRL        0       RW    0 EN, 1 RESYNC (write 1, reads 0)
+0x4     CH_START_SEQ   0       RW    31:0 sequence loaded into E on enable or resync
+0x8     CH_EXPECT      0       RO    31:0 current E
=======  =============  ======  ====  ===============================================

The maintenance registers are at 0x700. A MAINT_CMD write with START set while
the engine is busy is refused. The following table lists the registers.

=======  ===============  ======  ====  ===============================================
offset   name             reset   type  fields
=======  ===============  ======  ====  ===============================================
0x700    MAINT_CMD        0       RW    1:0 OP (1 clean, 2 invalidate, 3 clean-invalidate),
                                        3:2 SCOPE (0 range, 1 partition, 2 all), 6:4 PART,
                                        31 START (write 1, reads 0)
0x704    MAINT_START_LO   0       RW    31:6 translated address 31:6 of the first line
0x708    MAINT_START_HI   0       RW    7:0 address 39:32
0x70C    MAINT_END_LO     0       RW    31:6 translated address 31:6 of the last line
0x710    MAINT_END_HI     0       RW    7:0 address 39:32
0x714    MAINT_STATUS     0       RO    0 BUSY
0x718    MAINT_KEPT       0       RO    dirty lines kept by the last invalidate
=======  ===============  ======  ====  ===============================================

The event registers are at 0x800, and the counter registers read the
snapshot. The following table lists them.

==================  ==================  ====  ==========================================
offset              name                type  fields
==================  ==================  ====  ==========================================
0x800               EVT_SNAPSHOT        WO    0 write 1 to copy every counter
0x900 + 32p + 0x0   PART_OCC_LO/HI      RO    lines held by partition p (+0x4 high word)
0x900 + 32p + 0x8   PART_HIT_LO/HI      RO    lookups that hit (+0xC high word)
0x900 + 32p + 0x10  PART_MISS_LO/HI     RO    lookups that missed (+0x14 high word)
0xA00 + 64c + 8k    CH_CLASS_LO/HI      RO    bursts of class k (0 to 4) on channel c,
                                              for c from 0 to 7 (+0x4 high word)
0xE00 + 64c' + 8k   CH_CLASS_LO/HI      RO    the same for channel 8 + c' (c' from 0 to 7)
0xC00 + 64p + 32m   MEM_RD_LINES_LO/HI  RO    read lines of partition p at memory port m
                                              (+0x4 high word, section 17.5)
0xC08 + 64p + 32m   MEM_WR_LINES_LO/HI  RO    write lines of partition p at memory port m
                                              (+0x4 high word)
==================  ==================  ====  ==========================================

14 Reset and initialization
===========================

The block has one clock domain, so a reset resets the whole block. While
i_rst_n is low, and until every slice has finished its initialization walk
of SETS cycles after reset, no AXI or AXI-Stream port asserts a ready and no
memory port asserts a valid. STATUS.INIT_DONE is set when the walks finish.
APB completes transfers from the first cycle after reset. A reset in the
middle of traffic discards every transaction in flight, and the cache comes
out of it empty. The memory controller must be reset with the block, because
responses to transactions issued before the reset are not expected. Every
host manager and both stash sources must be reset with the block, as the
memory controller must.

15 Performance and limits
=========================

The following table gives the figures that the block must meet.

=======================================================  ==========================
figure                                                   value
=======================================================  ==========================
first R beat of an idle read hit after the AR handshake  16 cycles or fewer
read data per host port                                  one beat per cycle
stash input, each port, rings held in the cache          4 KiB bursts at 25.6 GB/s
                                                         without backpressure
memory transactions in flight per port                   64 reads and 64 writes
host completion under the target-3 fault mix             within 4,000 cycles
=======================================================  ==========================

16 Unit interfaces
==================

16.1 Units
----------

The units and the types they exchange are defined in hly_pkg. Every
valid/ready pair follows the AXI rule, under which a valid, once asserted,
stays with its payload until taken. A response path marked "no ready" is never
backpressured, because its sink reserved room before the request left.

A unit port carries the fields that the unit reads. The settings reach a
slice and a memory port as views of hly_cfg_t (hly_slice_cfg_t and
hly_mem_cfg_t), and a host port and the crossbar as the one field each reads.
The shadow table reaches the host ports and the ring manager as the enable
and address range of each window (hly_shadow_t), and the crossbar answers
each stash port with an acknowledgement without data (hly_ack_t).

=====================  ==========================================================================
unit                   ports (besides i_clk and i_rst_n)
=====================  ==========================================================================
hly_regs               * APB4, without PPROT and PADDR bits 1:0
                       * o_win_active (hly_win_table_t), o_win_shadow (hly_shadow_t, the
                         enable and address range of each window), o_win_changed,
                         o_commit_pending
                       * i_win_busy (OR of the sources' busy masks)
                       * o_cfg (hly_cfg_t)
                       * i_err_valid[N], i_err[N] (hly_err_t)
                       * i_init_done
                       * ring, record-ring, channel and maintenance settings out, and their
                         pointers and counters in
                       * o_evt_snapshot, i_part_count, i_mem_count (the snapshot of the
                         memory line counters)
                       * o_irq
                       * o_cc_valid, o_cc_first, o_cc_last, i_cc_ready, i_cc_done (the commit's
                         clean-invalidate ranges to hly_maint)
                       * o_cap, o_cap_trigger, o_cap_free, i_cap_status, i_cap_lock,
                         o_cap_miss, i_cap_missed (capture, tables below)
hly_events             * i_evt (one hly_slice_evt_t per slice), i_snapshot, o_part_count
                       * i_bw_evt (one hly_bw_evt_t per memory port), o_mem_count
                       * i_cap_miss, o_cap_missed
hly_host_port          * AXI4 subordinate s_*, without AxLOCK, AxCACHE, AxPROT and AxQOS
                       * i_win_active, i_win_shadow, i_win_changed, i_commit_pending,
                         o_win_busy
                       * i_enable (INIT_DONE), i_ring_overwrite
                       * o_req_valid, o_req (hly_req_t), i_req_ready
                       * i_rsp_valid, i_rsp (no ready)
                       * o_unc_valid, o_unc (hly_unc_req_t), i_unc_ready
                       * i_unc_rsp_valid, i_unc_rsp (no ready)
                       * o_err_valid, o_err
hly_xbar               * i_req_valid[SOURCES], i_req, o_req_ready
                       * o_host_valid[SLICES], o_host_req, i_host_ready
                       * o_stash_valid[SLICES], o_stash_req, i_stash_ready
                       * i_slc_rsp_valid[SLICES], i_slc_rsp, o_slc_rsp_ready
                       * o_rsp_valid[SOURCES], o_rsp[HOSTS], o_stash_rsp[STASH_PORTS]
                         (hly_ack_t) (no ready)
                       * i_age_limit
hly_slice              * i_host_valid, i_host_req, o_host_ready
                       * i_stash_valid, i_stash_req, o_stash_ready
                       * o_rsp_valid, o_rsp, i_rsp_ready
                       * o_mem_rd_valid, o_mem_rd (hly_mem_rd_t), i_mem_rd_ready
                       * i_fill_valid, i_fill (no ready)
                       * o_mem_wr_valid, o_mem_wr (hly_mem_wr_t), i_mem_wr_ready
                       * i_wr_ack_valid, i_wr_ack (no ready)
                       * i_cfg (hly_slice_cfg_t), o_init_done
                       * o_err_valid, o_err
                       * o_evt (hly_slice_evt_t)
hly_mem_port           * the memory ports of each served slice, mirrored
                       * i_unc_valid, i_unc, o_unc_ready, o_unc_rsp_valid, o_unc_rsp for each
                         uncached stream
                       * AXI4 manager m_*
                       * i_cfg (hly_mem_cfg_t)
                       * o_err_valid, o_err
=====================  ==========================================================================

The capture policy (section 10.10) adds signals between the register unit,
the ring manager and the event unit. Each is an array of RINGS entries, and
each pulse lasts one cycle. The following table lists the signals from the
register unit to the ring manager.

================  ================  ===================================================
hly_regs          hly_ring_mgr      content
================  ================  ===================================================
o_cap             i_cap             hly_cap_cfg_t of each ring (LOG2_SEGS and CAP_POST),
                                    changed only while the ring is disabled
o_cap_trigger     i_cap_trigger     pulse in cycle T+1 of an accepted CAP_TRIGGER write
o_cap_free        i_cap_free        hly_seg_mask_t, the written CAP_FREE bits in cycle
                                    T+1 and 0 otherwise
================  ================  ===================================================

The following table lists the signals from the ring manager to the register
unit. The register unit reads o_cap_status in cycle T to accept or refuse a
trigger write, and it holds INT_CAUSE.

================  ================  ===================================================
hly_ring_mgr      hly_regs          content
================  ================  ===================================================
o_cap_status      i_cap_status      hly_cap_status_t from flops (STATE, ACTIVE,
                                    RESERVED, CLOSING and LOCKED of CAP_STATUS)
o_cap_lock        i_cap_lock        pulse in the cycle after an end burst's retirement
                                    that locks a segment
================  ================  ===================================================

The following table lists the signals between the register unit and the
event unit, which holds the missed-trigger counters.

================  ================  ===================================================
from              to                content
================  ================  ===================================================
hly_regs          hly_events        o_cap_miss to i_cap_miss, pulse in cycle T+1 of a
                                    refused CAP_TRIGGER write
hly_events        hly_regs          o_cap_missed to i_cap_missed, the 32-bit counts read
                                    by CAP_MISSED
================  ================  ===================================================

The register unit sets cfg.ring_overwrite for a ring with POLICY 1 or 3, so a
host port never consumes a line of a capture ring (section 3). The space grant
and the retirement between the stash and the ring manager carry the capture
fields of section 16.5.

16.2 Latency budget
-------------------

The idle read-hit budget of 16 cycles is divided among the units as follows.
Each figure is from a handshake at the unit's input to valid at its output,
with empty queues. The host port's three cycles are the input register, the
decode and the split. The total is the figure that top_target2 (make test)
reports for every host port.

================================================  ======
step                                              cycles
================================================  ======
host port, AR handshake to o_req_valid            3
crossbar, i_req_valid to slice input valid        2
slice, request taken to o_rsp_valid (read hit)    7
crossbar, slice o_rsp_valid to o_rsp_valid        2
host port, i_rsp_valid to RVALID                  1
total                                             15
================================================  ======

16.3 Slice rules
----------------

Each class reaches the slice through an issue window of four entries
(hly_slice_window). The crossbar's input queue hands its requests to the
window in arrival order, and the window keeps its entries oldest first and
closes up behind an entry that issues. An entry holds the request without
its line (source, tag, op, line address, partition, NT, ISO and a flag for a
full byte mask), its age, and the number of its data slot. The age counts
the cycles since the entry arrived and saturates. Each window has four data
slots, and a slot holds the write data and byte mask of one entry. A slot is
taken when its entry is stored and freed when the entry issues, and it never
moves, so a request that passes another keeps its own data. While the window
is empty a request from the crossbar is offered to issue in the cycle it
arrives and is stored only if it does not issue, so the latency of
section 16.2 is unchanged.

The issue stage examines every valid entry of both windows in each cycle.
The following table gives the conditions under which an entry is eligible.

============  ================================================================
condition     met when
============  ================================================================
set free      no op in the interlock stages (issued in the previous seven
              cycles) and no queued correction has the entry's set
port slots    the reservation table has the tag read and the early data slot
              of a lookup free
reservations  a response slot, a pending entry and a correction-queue entry
              can be reserved, with a write-back entry for a write and an
              MSHR for a read or a partial write (host reads from the host
              pool first)
order         no older valid entry of the same window has the same set
============  ================================================================

The oldest eligible entry is the window's candidate. The following table
gives the issue order, highest first. Requests and visits wait while a fill
or replay is on offer, except a stash candidate of row 2. The host and stash
candidates of row 6 meet in the arbiter of section 8, where a candidate is in
the upper group when it is isochronous or its age has reached AGE_LIMIT.

===  ========================================================================
row  op
===  ========================================================================
1    correction write
2    stash candidate that has waited, while no fill or replay is owed
3    fill
4    replay
5    stash candidate that has waited, while a fill or replay is owed
6    maintenance or scrub visit that has waited AGE_LIMIT cycles
7    host and stash candidates through the arbiter of section 8
8    maintenance or scrub visit
===  ========================================================================

Stash share. A stash candidate has waited when its entry's age has reached
STASH_WAIT (8, a slice parameter), counted like AGE_LIMIT from the entry's
arrival in the window. Such a candidate issues ahead of a fill or replay on
offer and ahead of aged visits, never ahead of a correction. The precedence
alternates. When a stash candidate that has waited issues while a fill or
replay is on offer, a fill or replay is owed, and until a fill or replay
issues the waited stash candidate drops to row 5, below fills and replays
and, like any request, behind a fill or replay on offer. The fill or replay
on offer stays on offer until it issues or its set is taken, so the one that
a waited stash op passed normally pays the debt. When the waited stash op
took its set, another MSHR's fill or replay may pay it instead (section
16.3, offer rule).

While the stash window holds an entry that has waited and meets every
condition of eligibility but the port slots, and the slots of the next three
issue cycles are all taken by the tag and late data writes of ops already
issued, no op other than a correction issues with a tag write or a late data
write. No gate of its own is needed for this, because every op other than a
correction reads the tag array in its issue cycle and so needs the lookup
slot that the entry lacks. The slot four cycles on, which is the entry's
earliest, is then free for it, so such an entry issues within one template
length (four cycles) of its slots becoming its only wait, unless a
correction, an owed fill or replay, or a set interlock comes first. The
assertion a_slot_hold of hly_slice_issue checks the rule.

A fill or replay on offer, or a maintenance visit that writes back, that
cannot reserve a write-back entry raises a claim. While the claim is set, no
host or stash request that needs a write-back entry issues, so the next entry
freed by a B response goes to the claimant. The claim is registered, and it
clears in the cycle after a fill, replay or visit with a write-back entry
issues, or after no such op waits for an entry. A host read needs no
write-back entry and is not stopped by the claim. A host write that has
waited AGE_LIMIT cycles in its window and cannot reserve a write-back entry
raises a host claim in the same way. While the host claim is set, no stash
request that needs a write-back entry issues, so the next entry freed goes
to a host write, and waited stash writes cannot take every entry that B
responses free while host writes wait. It clears in the cycle after a host
write issues with its entry, or after no such host write waits.

The stash class is the one source whose load on a slice the block bounds
itself. Two stash ports at 28.8 GB/s with their records bring at most two
lines per cycle over eight slices, a quarter of a slice's issue cycles on
average and, because every stash write reads the tag in stage 1 and writes it
in stage 5, half of its tag-port cycles. The precedence enforces that share
at a loaded slice, because a waited stash op that passes a fill or replay
is followed by that fill or replay. The time that a fill or replay spends
behind stash ops is stated with the offer rule below.

The tag array and the data array are single-port RAMs. The following table
gives the stages, counted from the issue cycle, in which an op uses them.

=================  =====  =======================================================
access             stage  ops
=================  =====  =======================================================
tag read           1      lookups, replays, fills, scrub and maintenance visits
early data access  4      lookups, replays, installing fills, scrub and
                          maintenance visits, data corrections
tag write          5      installing fills, full-line writes, tag corrections
late data write    8      writes and installing fills
=================  =====  =======================================================

A tag write and a late data write both fall on the slots of the op issued
four cycles later, and the issue stage keeps a reservation table of the ops
of the last four cycles to hold those slots. A lookup needs both slots, so a
write or an installing fill takes its own issue cycle and one cycle in which
no lookup can issue. A fill that does not install takes one issue cycle.

The order rule keeps the requests to one set in arrival order, and with them
the accesses to every line and the requests that park on the pending entries
of one MSHR. Requests of one source to different sets can be answered out of
arrival order, which the host port's reorder buffer and the stash retirement
accept. Two ops of one set never issue in consecutive cycles, because the
interlock includes the op issued in the previous cycle. A full-line write
(every stash write, and a host write with a full byte mask) takes no MSHR. It
hits, installs the line in its own op, or parks with a pending entry on the
live MSHR of its line.

The testbench of top_bw_isolation_slice counts, per slice and class, the
cycles in which a window holds a request and none issues from it. A cycle is
charged to a higher-priority op or to the other class when the window had an
eligible candidate, and otherwise to the first reason in table order that
holds for its oldest entry. The counter does not see the owed fill or the
write-back claim, and a cycle that none of its reasons explains is counted as
other. The following table gives slice 0's counts over the 18,000 cycles
after partition A starts (section 17.4) in three designs of the slice. The
queue columns are those of the two-entry first-in, first-out queues that the
windows replaced, with which the tag array was written in stage 4. The window
columns are those of the windows before the stash share, and the share
columns those of the windows with it.

===================================  ======  ======  ======  ======  ======  ======
reason                               host                    stash
-----------------------------------  ----------------------  ----------------------
..                                   queue   window  share   queue   window  share
===================================  ======  ======  ======  ======  ======  ======
set interlock or correction hold     5,683   873     1,511   834     561     573
port slot                            5,624   4,652   4,612   3,698   2,626   2,619
MSHR or pending entry                0       3,328   2,771   0       0       0
write-back entry                     0       0       0       553     1,126   1,314
response slot                        6       34      15      11      41      16
correction-queue room                0       0       0       0       0       0
higher-priority op or fill on offer  2,471   3,431   3,967   1,490   1,915   1,423
lost to the other class              1,196   1,278   1,239   507     578     318
other                                0       0       0       0       0       424
all reasons                          14,980  13,596  14,115  7,093   6,847   6,687
===================================  ======  ======  ======  ======  ======  ======

With the host queue the set interlock was the largest reason, just ahead of
the port slots, and every request behind a head whose set was busy waited
with it. The window lets requests to other sets pass, and the port slots are
then the largest reason in both classes, as they were for the stash before.
Over the same cycles slice 0 issues an op in 9,047 cycles (3,620 of them
fills), the tag or data write of an earlier fill or write leaves no slot for a
lookup in 5,410, and 3,543 cycles remain. With the tag write in stage 4, a
write or an installing fill took two later issue cycles, and the slice issued
in 8,827 cycles and had no slot for a lookup in 8,033. With the cycles freed,
partition A holds slice 0 at its MSHR cap in most cycles, so host requests
also wait for an MSHR, and stash writes wait for a write-back entry in 1,126
cycles where they waited in 737.

With the stash share the slice issues in about as many cycles (9,160, of
them 3,564 fills), and the tag or data write of an earlier op leaves no slot
for a lookup in 5,573. The stash loses fewer cycles to higher-priority ops
and fills (1,423 against 1,915) and to the host class (318 against 578). The
port slots remain its largest reason and it waits for a write-back entry in
1,314 cycles, but a stash entry that has waited STASH_WAIT cycles now issues
ahead of fills, so no wait grows long enough to fill the staging buffer, and
the stash port is not backpressured (section 17.4). The 424 stash cycles
counted as other are cycles in which a waited entry could not issue for a
reason that the counter does not see (an owed fill on offer or a claim).
Write-back entries are not the stash's main wait, so no share of the
write-back drain was added.

The slice answers every request once, in any order across lines. A source may
have several requests with one tag open in a slice at a time (the line
accesses of a FIXED burst, for example), so the tag is not an identifier of
the request. A write is answered when its data is in the cache or in the
write-back buffer, where every later lookup sees it. The following rules
settle cases inside the slice that reach the ports.

* A superseded write-back entry stays visible to lookups until its B
  response, unless the newer entry covers the whole line. A read that hits
  several entries of a line takes memory's data, then the older entry's
  bytes, then the newer entry's bytes.
* When a fill returns for a request that does not install (bypass read,
  consume miss, empty partition mask), the parked reads that do not consume
  are answered from the fill data in arrival order, up to the first parked
  write or consume-read. Only the remaining requests re-arm the MSHR.
* A partial write that meets a poisoned line drops the line and leaves its
  written bytes as a masked write-back entry.
* A fill whose partition has every way locked by the replays of other lines
  installs nothing. Its primary request is answered from the fill data, as
  for a fill that does not install, and the parked requests follow the rule
  above, so a parked write re-arms the MSHR and fetches the line again.
* Stash requests never take the last HOST_RD_MSHRS (8) MSHRs.
* A line lost to an uncorrectable tag entry is taken off the occupancy count
  (PART_OCC) of the partition that the entry's PART field reads, in the same
  cycle as any line that the visit drops, consumes or evicts. A flipped bit
  in that field moves the decrement to another partition. Lines lost to an
  uncorrectable state entry stay in PART_OCC, because the set's valid bits
  are unknown.

The slice queues its correction writes in eight entries. Every op other than
a correction takes an entry when it issues and returns it unless it finds an
error, so an op waits at issue while no entry is free and no correction is
ever dropped. The write-back buffer sends one line every two cycles while
the memory port is ready and no lookup reads the buffer, which is well above
the stash write-back load of target 1 (about 0.11 line per cycle per slice).

A fill or replay is offered only for an MSHR whose set is free of ops in the
interlock stages and of queued corrections. The test is registered, so an op
issued or a correction queued in the previous cycle is seen a cycle late and
the offer is turned away once. Waiting MSHRs are offered in round-robin order,
and requests and visits wait while a fill or replay is on offer, so an op of
lower priority never takes the set of a waiting MSHR and an MSHR whose set
is held never holds back the others. At the reduced sizes of the MSHR proof
(make formal, two MSHRs and two lines) a ready fill or replay waits at most
16 cycles without corrections and visits when a waited stash op enters a
line at most once in 12 cycles. Without that limit a wait of 17 cycles
occurs. With corrections and visits but no stash ops it waits at most 14
cycles in the first 28 cycles from reset. With corrections, visits and
waited stash ops together no bound was found to a depth of 56, even with
one stash op per line in 200 cycles, because the correction that a stash
op pushes holds the line while another MSHR pays the debt.

A fill or replay is ready while its MSHR holds the fill or a parked request
and none of its ops is in the pipeline. When the set of a ready MSHR is free
of ops, and held by no correction in that cycle or the one before, its
blocked bit is clear, so a fill or replay is on offer and no request or visit
can issue, except a stash candidate that has waited STASH_WAIT cycles while
no fill or replay is owed (the stash share above). A host request or visit
therefore never enters the set of a ready fill or replay while no correction
is queued, and the time that such a fill or replay waits behind host
requests and visits is 0 cycles. Waited stash ops are the exception. One
may pass a fill or replay on offer and enter its set, which holds that set
for the interlock of seven cycles, and while it is held another MSHR's fill
or replay can pay the debt, so the next waited stash op may enter the same
set again when it frees. The rule alone therefore does not bound the time
that a fill or replay spends behind stash ops. The stash traffic bounds it:
the lines of one ring, and of one record ring, reach the sets of a slice in
order, so each of them enters a given set once in SETS of its lines at that
slice. The test build checks the bound behind host requests and visits under
a request storm over two sets with fills returned in bursts, and reports the
longest wait behind stash ops and the most passes of one wait (make test,
slice_offer_wait).

A returned fill waits in the fill buffer of hly_slice_mshr, a register file
with one line entry per MSHR, until its fill op reads it. The memory port
captures every R beat, because RREADY is a flop that is high in every cycle
after reset, and a fill is one beat, which reaches its slice in the next
cycle with a valid and no ready. The slice writes the line into its MSHR's
entry in that cycle and marks the MSHR filled. Each MSHR has an entry, so
the write cannot wait, and a fill that waits at issue, however long, does
not stop the read channel for the other slices of its port. The MSHR counts
toward the cap of section 17.4 until its fill op issues.

The line read of an MSHR carries the partition and ISO bit of the MSHR's
primary request (section 8). A write-back entry that holds a request's own
bytes carries that request's partition and ISO bit. Such entries come from a
bypass write, a write in a partition whose mask is empty, a partial write
over a poisoned line and a write hit whose merge meets an uncorrectable word.
An entry that holds a line of the data array (an eviction or a clean)
carries the partition of the line's tag entry with ISO clear.

The read hold of section 17.3 is decided per MSHR from the MSHR's partition
(that of its primary request). Each MSHR counts the requests parked on it that
exempt it, which are stash requests and requests of another partition. The
count is updated with the list, so an exemption starts in the cycle after the
exempting request parks and ends when that request leaves the list. A re-arm
leaves the rest of the list parked under a new primary, and the requests still
parked are then counted again against the new primary's partition. An MSHR of
a partition whose rd_low bit is set is ranked in the lowest group whether or
not it is exempt. The at-cap threshold is the slice parameter HOLD_LIMIT,
which defaults to HOLD_CAP.

16.4 Memory port
----------------

Write-backs reach the coalescing slots of a memory port through a two-entry
queue per served slice. Each port has eight slots, and a slot holds one
aligned 256-byte block. The slot state (free, open or closed), the block
address, the wait timer, a valid, a pending and an ISO bit per line, and each
line's slice and write-back buffer index are flops, so the search for the open
slot of a block and the choice of a free slot take one cycle. The line data and
byte masks are held in a register file with one entry per slot line. A line
enters a slot only at a position that is still empty, so a write-back is
written whole in the cycle it is taken and the register file needs no
read-modify-write.

A closed slot asks for AW with one burst per run of consecutive lines. Its
W beats are read from the register file one cycle before they enter the W
queue. A beat is fetched only while the queue, counted with the fetch in
flight, has room, so WREADY never reaches the register file and the queue
needs three entries to keep one beat per cycle. A burst therefore has no
idle cycle on W while WREADY is high. The beat position and a flag for the
last beat of the burst are registers, loaded from the next entry of the burst
queue, so the fetch and the pop of a finished burst start at flops. The first
beat of a burst enters the queue two cycles after its AW. An uncached write
piece takes the same path, with its data read from the stream, and leaves its
stream when its last beat enters the W queue.

Three arbiters of the port follow the rule of section 8. The read arbiter
chooses among the line reads of the served slices and the head read piece of
each uncached stream. The coalescing arbiter chooses among the heads of the
slice input queues. The write arbiter chooses among the closed slots and the
write pieces of the streams. A closed slot is isochronous while any line
that it has not yet sent came from an isochronous write-back.

The port's regulator (hly_mem_bw) keeps the buckets of section 17 in
hly_mem_bw_bucket, one read and one write bucket per partition. Each AR and
AW queue entry and each W queue entry carries a one-hot partition vector of
the line it charges, which is zero for write-back bursts at AW and for the
beats of uncached pieces. The handshake gates that vector into the bucket's
charge register, so a charge at a handshake in cycle t lowers the count in
cycle t + 2 and reaches the vectors in cycle t + 3. The charge registers are
also the event output o_bw_evt, one cycle after the handshake. A slice read
or uncached read piece is in the lowest group of the read arbiter while
rd_low is set for its partition. A write-back at the head of a slice input
queue, and an uncached write piece, are lowest while wr_low is set for
theirs. A closed slot is lowest only while every line that it has not yet
sent belongs to a partition with wr_low set, so a line within its budget is
never held back by the lines it shares a slot with.

Every input of the AXI4 manager ends at a flop or at the handshake logic of a
queue, and the fill ID lookup, the response decode and the routing to slices
and streams work from the capture registers. BREADY is computed from
registered counts only, so it is lowered as if a B were taken in every cycle
in which it is high. The following table gives the first flop of each input.

=========================  ====================================================
input                      first flop
=========================  ====================================================
RVALID                     R capture valid, through an AND with RREADY
RID, RDATA, RRESP, RLAST   R capture register, loaded on the handshake
BVALID                     B capture valid, through an AND with BREADY
BID, BRESP                 B capture register, loaded on the handshake
ARREADY                    read pointer and count of the two-entry AR queue,
                           and the read charge registers through an AND with
                           ARVALID and the head entry's partition vector
AWREADY                    the same for the two-entry AW queue and the write
                           charge registers
WREADY                     the same for the W queue and the write charge
                           registers
=========================  ====================================================

The following table lists the storage of one memory port that is larger
than a few registers.

====================================  =======  =====  ==============================
array                                 entries  bits   held in
====================================  =======  =====  ==============================
slot line data and byte mask          32       576    register file (hly_rf_1r1w)
slice input queues (4 slices)         2 each   618    flops
W queue                               3        585    flops
write burst context by write ID       64       62     flops
fill context by fill ID               64       41     flops
====================================  =======  =====  ==============================

16.5 Stash, ring and maintenance units
--------------------------------------

The stash ingress, the ring manager and the maintenance engine exchange the
types of hly_pkg named below. Every valid/ready pair follows the rule of
section 16.1. The top holds one hly_stash per stash port, with the
parameter PORT (0 or 1), and one hly_ring_mgr whose decision, retirement and
record-ring ports are arrays of STASH_PORTS entries. A stash instance sees
only its own eight channels (PORT_CHANNELS) and its own record ring. The
following table lists the ports of the three units and of the stash
ingress's own parts.

=====================  ==========================================================================
unit                   ports (besides i_clk and i_rst_n)
=====================  ==========================================================================
hly_stash              * parameter PORT, the port number
                       * AXI4-Stream s_*
                       * i_enable (INIT_DONE and the port's REC_CTRL.EN)
                       * i_chan (hly_chan_cfg_t of the port's eight channels), o_ch_expect
                       * i_snapshot, o_ch_class (snapshot)
                       * o_space_valid, o_space (hly_space_req_t), i_space_ready, i_space_gnt
                         (hly_space_gnt_t, valid with the handshake)
                       * o_retire_valid, o_retire (hly_retire_t, no ready)
                       * o_req_valid, o_req, i_req_ready
                       * i_rsp_valid, i_rsp (hly_ack_t, no ready)
                       * o_err_valid, o_err
hly_stash_rx           * parameter PORT, which sets the error source
                       * AXI4-Stream i_t*, o_tready
                       * i_enable, i_chan_en
                       * o_wr_valid, o_wr_line (stage_idx_t), o_wr_data (no ready, a write
                         always wins its bank)
                       * i_release (burst_lines_t, lines freed in order this cycle)
                       * o_burst_valid, o_burst (hly_burst_t), i_burst_ready
                       * o_err_valid, o_err
hly_stash_crc          * i_valid, i_first, i_last, i_data (one beat)
                       * o_valid, o_crc (final value of a burst, two cycles after its last
                         beat is given with i_last, held until two cycles after the next beat)
                       * placed inside hly_stash_rx
hly_stash_stage        * i_wr_valid, i_wr_line, i_wr_data
                       * i_rd_valid, i_rd_line, o_rd_ready (low when the line's bank is
                         written in that cycle)
                       * o_rd_valid, o_rd_data, STAGE_RD_LAT (2) cycles after a taken read,
                         in order
hly_stash_track        * i_chan (hly_chan_cfg_t)
                       * i_valid, i_req (hly_track_req_t), o_ready
                       * o_valid, o_res (hly_track_res_t), i_ready, in request order
                       * o_expect (E of every channel)
hly_stash_rec          * parameter PORT, which sets the request source and the record channel
                       * the burst stream from the tracker and the receiver
                       * the ring decision ports of hly_stash
                       * the stage read port
                       * the crossbar ports
                       * the retirement port
                       * i_release to the receiver
hly_ring_mgr           * i_ring (hly_ring_cfg_t), o_ring_prod, o_ring_cons_set, o_ring_cons,
                         o_ring_inflight (a ring's granted bursts not yet retired)
                       * i_snapshot, o_ring_loss (snapshot)
                       * i_win_active, i_win_shadow, i_win_changed, i_commit_pending,
                         o_win_busy
                       * i_space_valid[STASH_PORTS], i_space, o_space_ready, o_space_gnt
                       * i_retire_valid[STASH_PORTS], i_retire
                       * i_rec[STASH_PORTS] (hly_rec_ring_t), o_rec_prod[STASH_PORTS]
                       * i_cap, i_cap_trigger, i_cap_free, o_cap_status, o_cap_lock
                         (section 16.1)
                       * o_err_valid, o_err (source of the port whose decision logged)
hly_maint              * i_cmd (hly_maint_cmd_t), o_busy, o_done (one cycle), o_kept
                       * i_cc_valid, i_cc_first, i_cc_last, o_cc_ready, o_cc_done (the
                         commit's clean-invalidate, one range at a time)
                       * o_walk_start, o_walk (hly_walk_cmd_t, held until the walk ends)
                       * i_walk_done[SLICES], i_walk_kept[SLICES]
hly_slice (walker)     * i_walk_start (one cycle), i_walk
                       * o_walk_done (low from the start until the slice's walk and its
                         write-backs are finished)
                       * o_walk_kept (dirty lines kept by an invalidate walk)
=====================  ==========================================================================

A space grant gives the ring's translated line address of ring line 0
(ring_la), the ring offset of the burst's first line (off), the ring offset
of the first line of the burst's segment (seg_base) and the size in lines of
that segment (entries), so line k of the burst goes to ring_la + seg_base +
((off - seg_base + k) mod entries). For a ring with POLICY 0 to 2 the segment
is the whole ring, with seg_base 0 and entries the ring's size.
It also gives the record slot's line address (rec_la), the drop reason
(DROP_NONE, DROP_NO_RING, DROP_NO_WIN or DROP_FULL for a stored burst) and
the window, ISO, NT and partition that the ring lines use. For a burst stored
in a capture ring it also gives the segment number (seg) and the trigger-burst
and end-burst flags (trig_burst and end_burst), which are 0 for every other
grant. The stash writes them to record word 10 and returns seg and end_burst
with the burst's retirement (hly_retire_t). The ring manager moves RING_PROD
by seg and locks the closing segment on end_burst, except for a retirement
that passes after an enable. A request with store clear reserves a record
slot only and is granted with DROP_NONE. The following table lists the
capture fields of the grant and the retirement.

================  ===========  ==============================================================
struct            field        content
================  ===========  ==============================================================
hly_space_gnt_t   seg          segment of the burst (seg_t), 0 outside a capture ring
hly_space_gnt_t   seg_base     ring offset of the segment's first line, 0 outside a capture
                               ring
hly_space_gnt_t   trig_burst   the burst is the trigger burst
hly_space_gnt_t   end_burst    the burst is the end burst
hly_retire_t      seg          seg of the burst's grant
hly_retire_t      end_burst    end_burst of the burst's grant
================  ===========  ==============================================================

The ring manager registers each decision and grants it in the next cycle, so
o_space_ready of a port rises no sooner than the second cycle of its request,
and requests of one port presented back to back are granted every second
cycle. The stage takes the other port's request in the cycle of a grant
(section 10.9). A decision that meets a change of the enable of any ring of
its port or of the port's REC_CTRL.EN, or a full-ring decision that
meets a move of the ring's consumer pointer, is made again. The manager counts
each ring's stored bursts in flight when the ring is enabled and lets that
many retirements pass without moving the new producer pointer, so the epoch
bit of the grant and of the retirement serves only as a check. An overwrite
move is given on o_ring_cons_set in the grant cycle. A trigger pulse on
i_cap_trigger in the cycle of a grant arms the ring for that grant, so a
burst granted in cycle T+1 of the write is the trigger burst, and the
trigger-burst and end-burst flags are set from the capture state at the
grant. The segment base is registered when a segment becomes active, so the
decision stage selects it without computing it.

Stash requests are full-line OP_WRITE requests of source SRC_STASH + PORT
(4 for port 0, 5 for port 1), and the slice treats both sources as the
stash class: they never take the host-reserved MSHRs and they exempt an MSHR
from the read hold (section 16.3). The tag
holds the burst's retirement slot (STASH_SLOTS of them), and a burst's record
is sent with the same tag after its last data line is acknowledged, so the
next acknowledgement of that slot is the record's.

Ring lines wait for the request port in an eight-entry queue of 556-bit
entries (line data and request fields) held in a register file. The head of
the queue is the register file's read register, so a line can reach the
request port two cycles after its staging data arrives, and the queue passes
one line per cycle while the port is ready.

16.6 Test hooks
---------------

Simulation builds (SYNTHESIS not defined) give every slice three tasks that
flip one stored bit, so that tests can inject SRAM errors. They are
``inject_data_flip(set, way, bit)`` with bit 0 to 575,
``inject_tag_flip(set, way, bit)`` and ``inject_state_flip(set, bit)``. In
hly_llc the slices are reached as ``g_slice[s].u_slice``.

17 Memory bandwidth regulation
==============================

Each memory port regulates the memory reads and writes of every partition
with token buckets, so that a partition that misses heavily cannot take the
memory bandwidth that the other partitions need. Reads of a partition in hard
mode are held at their sources when its bucket is empty. Writes are never
held, only ranked, because a held write-back would hold the write-back
entries that every partition's fills and evictions need, and a regulator must
never backpressure the stash port.

17.1 Settings
-------------

Each partition has one BW_CTRL register, and both memory ports apply it, each
to its own traffic and separately to reads and to writes. The following table
gives its fields.

=====  =====  ======================================================================
bits   field  meaning
=====  =====  ======================================================================
1:0    MODE   0 off (count only), 1 soft (rank over budget lowest), 2 hard (hold
              reads over budget, rank writes lowest), 3 reserved
13:2   RATE   refill of each bucket in 1/4096 line per cycle, 0 to 4095
25:16  BURST  bucket size in lines, 1 to 1023
=====  =====  ======================================================================

A BW_CTRL write is checked as a whole and refused with PSLVERR, changing
nothing, when MODE is 3, when MODE is hard with RATE 0, or when BURST is 0
with MODE not off, because such a partition would never read again. The reset
value is 0. Settings may change at any time and act from the cycle after the
write. A new BURST clamps both buckets at their next update.

17.2 Buckets and charges
------------------------

Each port keeps a read bucket and a write bucket per partition. A bucket is a
signed count with 12 fraction bits (BW_COUNT_W = 24 bits in all). Every cycle
it adds RATE, saturates at BURST, subtracts the lines charged to it in the
previous cycle, and saturates at a floor of minus (BURST + BW_OVERSHOOT). A
count may therefore go negative and is repaid by later refill. Buckets count
in every mode, so a change from off to soft or hard starts from a full or a
partly used bucket. A partition is over its read (write) budget while its
read (write) count is zero or below. Reset sets every count to zero.

Charges carry the partition of the traffic they serve. The following table
gives them.

========================================  ======  =====================================
event at the port                         bucket  partition
========================================  ======  =====================================
AR handshake of a line fill               read    the request that allocated the MSHR
AR handshake of an uncached read piece    read    the piece's window
W beat of a write-back (a whole line)     write   the line's tag entry, or the bypass
                                                  write's request
AW handshake of an uncached write piece   write   the piece's window, one line whatever
                                                  its beats and strobes
========================================  ======  =====================================

Secondary misses merge into their MSHR without a charge. Stash writes
install into the cache and are not memory requests, and their later
write-backs are charged to the ring window's partition.

17.3 Holds and ranking
----------------------

Each port registers three vectors with one bit per partition and sends them
to the four slices it serves and to its two host ports. The following table
gives them.

==========  ==============================================================
vector      bit p is set while
==========  ==============================================================
rd_hold     p is in hard mode, over its read budget and no window commit
            is pending
rd_low      p is over its read budget, and either in soft mode or in hard
            mode while a window commit is pending
wr_low      p is over its write budget and in soft or hard mode
==========  ==============================================================

Reads are held at their sources, never at the port. A slice's MSHR send
arbiter does not select an MSHR while its partition's rd_hold bit is set and
every request on it, the primary and every parked request, is a host request
of that partition. An MSHR with a stash request or a request of another
partition parked on it is exempt, and is sent at once and charged. A host
port's uncached stream does not send a read piece while the piece's
partition's rd_hold bit is set, and the stream waits behind it, because
uncached pieces are strictly ordered. A hard hold outranks the ISO bit. While
a window commit is pending no read is held, so the commit drain never waits on
a regulator.

Every other arbiter on the way to memory ranks an over-budget request in a
lowest group, below the lower group of section 8. This covers rd_low in the
MSHR send arbiter and the port's read arbiter, and wr_low in the write-back
buffer's issue and the port's write and coalescing arbiters. A request in
the lowest group moves to the upper group when it has waited AGE_LIMIT
cycles, like any other, and an ISO bit does not lift it. Off mode only
counts.

A request already presented to the port is always taken. The vectors reach
the sources some cycles after the charge that empties a bucket, so a
partition can send up to BW_OVERSHOOT (24) lines more than its count allows,
which the count repays. The bound covers the charge and vector registers and
the reads that are already past their source's arbiter (the slices' send
registers, the port's input queues and the uncached piece registers).

17.4 MSHR cap
-------------

Held fills occupy MSHRs, and so do returned fills that wait at an
overloaded slice's issue stage. Each slice counts, per partition, its MSHRs
that are waiting to send and held, and its MSHRs that hold a returned fill not
yet issued, and raises a registered at-cap bit for a partition while that
count is HOLD_CAP (4) or more. Returned fills count in every mode, and in off
and soft mode they are the whole count, because no MSHR is held. A host port
sends no line request of that partition to that slice while the bit is set.
The port's later requests wait behind the held one, as the AXI order of the
port requires. Other ports and the stash are not held.

Requests already past a host port's check can still allocate MSHRs. The
following table gives where they wait, with one host port and with all four
host ports sending the partition to one slice.

==============================================  ========  ==========
place                                           one port  four ports
==============================================  ========  ==========
host port output register                       1         4
crossbar source queue of the host (SRC_DEPTH)   2         8
crossbar host queue of the slice (QUEUE_DEPTH)  4         4
host issue window of the slice                  4         4
lookup stages                                   4         4
total                                           15        24
==============================================  ========  ==========

The line reads of the partition that are on their way to memory when the
count reaches HOLD_CAP also return into the count. The count therefore stays
at or below HOLD_CAP + 15 = 19 with one host port and HOLD_CAP + 24 = 28
with four, plus those reads. The cap does not bound the reads in flight.
Memory latency and, in hard mode, the partition's read bucket do, and once
the bit is set no request of the partition reaches that slice other than
those in the table. Of the 32 MSHRs, 13 with one host port and 4 with four
are left to other partitions and the stash, less the partition's reads in
flight and its MSHRs that replay parked requests. Host reads take the eight
host-reserved MSHRs first, so the capped partition fills those before any
general MSHR, and the MSHRs left are general ones, shared by the host reads
of other partitions and the stash's reads and partial writes. When none is
left they wait at issue until a counted MSHR is freed. Stash full-line
writes, which take no MSHR, pass them in the stash window unless they share
a set.

At an overloaded slice the partition's fills wait at issue, its count
reaches HOLD_CAP, and its host ports stop its further requests to that
slice. The partition then reads below its RATE through that slice, which a
hard limit allows, while the reads of other partitions still find MSHRs.

The cap bounds MSHRs, not the slice's lookup bandwidth. A partition that
stays within its RATE but sends every miss to one slice still takes issue
cycles there. A miss costs its lookup and the fill, and the fill's tag and
data writes take one more cycle in which no lookup can issue (section 16.3).
The issue window lets other partitions' requests and stash writes pass the
partition's requests whose sets are busy, but not take cycles that the slice
does not have. In top_bw_isolation_slice, partition A reads at its RATE
through slice 0. With the stash share of section 16.3 it sends 1,518 lines
in 15,000 cycles and the stash port is never backpressured, as isolation
requires, but B's read throughput changes by -2.78% (0.800 to 0.778 lines
per cycle), which misses the 2% that isolation allows. The following table
compares these figures with those of the earlier designs of the slice,
which were measured with a host BFM that could reuse a freed read slot in
the cycle it was freed.

==================================================  =======  ========  =====================
slice                                               A lines  B change  stash stalled (cycles)
==================================================  =======  ========  =====================
first-in, first-out queues, tag write in stage 4    1,283    -15.25%   979
issue windows, tag write in stage 4                 1,550    -5.67%    2,570
issue windows, tag write in stage 5                 1,500    +0.59%    2,896
issue windows, tag write in stage 5, stash share    1,518    -2.78%    0
==================================================  =======  ========  =====================

In top_bw_share_cap, partition A stays in MODE off and reads one line at a
time into slice 0 from two host ports, beside the same B and stash traffic,
so only its returned fills can raise its at-cap bit there. The following
table gives the figures of the 15,000 cycles with A busy, without and with
the stash share and the count of returned fills. The column without them was
measured with the earlier host BFM.

===================================================  ==============  ===========
figure                                               without share   with share
===================================================  ==============  ===========
A lines sent at memory port 0                        2,177           2,048
cycles with A at the cap of slice 0                  0               2,763
most reads of A inside slice 0                       25              27
B read throughput change against A idle              -6.80%          -27.01%
stash stalled by the end of the phase (cycles)       3,040           0
===================================================  ==============  ===========

Returned fills now hold A at the cap and the stash port is not
backpressured, but B loses 27.01% of its read throughput where isolation
allows 2%. The cap bounds A's MSHRs, not its share of the slice's issue
cycles, and in MODE off nothing bounds A's reads in flight, so B's requests
at slice 0 wait behind higher-priority ops and fills on offer (5,707
cycles), for port slots (4,957) and for an MSHR (1,407).

With the stash share the stash is isolated from a partition whose misses go
to one slice, whether that partition is regulated or not. Other partitions
are isolated from it only while it is regulated, because the cap bounds MSHRs
and the regulator bounds memory reads, and neither bounds a partition's
share of one slice's issue cycles.

17.5 Counters
-------------

Per partition and memory port, the event unit counts the read lines and the
write lines charged at that port (MEM_RD_LINES and MEM_WR_LINES, 64 bits,
read through the snapshot of section 12). They count in every mode, exactly
the charges of section 17.2.

17.6 Progress
-------------

No write-back, full-line write, stash request, commit, maintenance operation
or scrub waits on a regulator. A partial write that misses waits for its
fill, which is held like a read (section 17.3). A held fill of partition p
waits at most (BURST + BW_OVERSHOOT + F + 1) x 4096 / RATE cycles plus the
arbiter bounds, where F is the number of held fills of p ahead of it at the
port, at most 28 (HOLD_CAP + 24, section 17.4) for each of the port's four
slices, 112 in all. Returned fills count toward the cap as well, but they
have left the port, and the reads in flight of section 17.4 return as such
fills, so neither is part of F. Host requests of a partition in hard mode,
and later requests of the same host port, can therefore exceed the
4,000-cycle completion bound of section 15, which applies while every
partition's mode is off or soft. The following table gives the bound for some
settings, with F at 112.

======  =====  ==================================
RATE    BURST  wait of a held fill, in cycles
======  =====  ==================================
41      16     15,286 and the arbiter bounds
410     64     2,009 and the arbiter bounds
2048    64     402 and the arbiter bounds
======  =====  ==================================

17.7 Unit ports
---------------

The following table lists the unit ports that carry the regulation.

==============  ===============================================  ===================================
unit            port                                             meaning
==============  ===============================================  ===================================
hly_mem_port    o_bw_vec (hly_bw_vec_t)                          the three vectors, registered
hly_mem_port    i_commit_pending                                 a window commit is pending
hly_mem_port    o_bw_evt (hly_bw_evt_t)                          lines of the previous cycle's
                                                                 handshakes
hly_slice       i_bw_vec (hly_bw_vec_t)                          vectors of the slice's memory port
hly_slice       o_at_cap [PARTS]                                 held and filled MSHRs at HOLD_CAP,
                                                                 registered
hly_host_port   i_at_cap [SLICES][PARTS]                         at-cap bits of every slice
hly_host_port   i_rd_hold [PARTS]                                rd_hold of the port's memory port
hly_events      i_bw_evt [MEM_PORTS] (hly_bw_evt_t)              charges of both memory ports
==============  ===============================================  ===================================

The settings reach each memory port in the bw field of hly_mem_cfg_t.
