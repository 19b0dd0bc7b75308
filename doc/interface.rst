.. ==========================================================================
.. interface.rst : ports, registers and memory formats
.. ==========================================================================

=======================================
Lobby-VDEC Interface Specification
=======================================

1 Overview
==========

Lobby-VDEC decodes H.264/AVC High Profile 4:2:0 8-bit progressive streams
(``frame_mbs_only_flag`` equal to 1). The host driver parses SPS and PPS,
manages the decoded picture buffer and queues one descriptor per picture. The
block decodes everything from the slice header down and writes each decoded
picture, tiled, to a picture buffer in memory.

Entropy decoders (ED) turn slices into syntax records, which they write to
record rings in memory. Reconstruction engines (RE) read the records and
rebuild the pictures. Two REs work on two pictures at once and wait on each
other through progress fences. In the full build a shared L2 holds compressed
reference data, which each RE decompresses into its own L1.

Field, code and offset names in capitals are the macros of ``lv_defs.vh``
without the ``LV_`` prefix. Software uses the same names, with the prefix,
from the C header ``lv_vdec_regs.h``. All multi-byte values in memory are
little-endian. Signed fields are two's complement.

1.1 Builds
----------

Two builds are made from one design. The table below lists what differs.

.. table:: Build parameters

   =============================== ============ ============
   Parameter                       Full         Edge
   =============================== ============ ============
   Top-level module                lv_vdec_full lv_vdec_edge
   Entropy decoders (NUM_ED)       4            1
   Reconstruction engines (NUM_RE) 2            1
   Stream contexts (NUM_CTX)       32           16
   L2 and recompression            present      absent
   m_axi data width (DW)           256          128
   Maximum width, MBs              480          120
   Maximum height, MBs             270          68
   =============================== ============ ============

In the edge build CTRL_L2_EN, CTRL_RC_EN, CTRL_RWS_EN and CC_RWS_EN read as
zero and ignore writes, R_RWS_THRESH has no effect, no compressed copy is ever
written, and
both dispatch modes behave alike because there is one RE. The picture buffer
layout is the same in both builds.

2 Ports, clock and reset
========================

2.1 Ports
---------

Both builds have the ports below. ``DW`` is 256 in the full build and 128 in
the edge build.

.. table:: Top-level ports

   ================================ ====== ====== ==================================
   Port                             Dir    Bits   Description
   ================================ ====== ====== ==================================
   clk                              in     1      Core and bus clock, 425 MHz
   rst_n                            in     1      Synchronous reset, active low
   s_axil_awvalid, s_axil_awready   in/out 1      Write address handshake
   s_axil_awaddr                    in     16     Write byte address
   s_axil_awprot                    in     3      Ignored
   s_axil_wvalid, s_axil_wready     in/out 1      Write data handshake
   s_axil_wdata                     in     32     Write data
   s_axil_wstrb                     in     4      Byte strobes
   s_axil_bvalid, s_axil_bready     out/in 1      Write response handshake
   s_axil_bresp                     out    2      OKAY or SLVERR
   s_axil_arvalid, s_axil_arready   in/out 1      Read address handshake
   s_axil_araddr                    in     16     Read byte address
   s_axil_arprot                    in     3      Ignored
   s_axil_rvalid, s_axil_rready     out/in 1      Read data handshake
   s_axil_rdata                     out    32     Read data
   s_axil_rresp                     out    2      OKAY or SLVERR
   irq                              out    1      Level interrupt, active high
   m_axi_awvalid, m_axi_awready     out/in 1      Write address handshake
   m_axi_awid                       out    6      Write ID
   m_axi_awaddr                     out    40     Write byte address
   m_axi_awlen                      out    8      Beats minus one
   m_axi_awsize                     out    3      5 (full) or 4 (edge)
   m_axi_awburst                    out    2      INCR (2'b01)
   m_axi_awlock                     out    1      Zero
   m_axi_awcache                    out    4      4'b0011
   m_axi_awprot                     out    3      Zero
   m_axi_wvalid, m_axi_wready       out/in 1      Write data handshake
   m_axi_wdata                      out    DW     Write data
   m_axi_wstrb                      out    DW/8   Byte strobes
   m_axi_wlast                      out    1      Last beat of a burst
   m_axi_bvalid, m_axi_bready       in/out 1      Write response handshake
   m_axi_bid                        in     6      Write response ID
   m_axi_bresp                      in     2      Write response
   m_axi_arvalid, m_axi_arready     out/in 1      Read address handshake
   m_axi_arid                       out    6      Read ID
   m_axi_araddr                     out    40     Read byte address
   m_axi_arlen                      out    8      Beats minus one
   m_axi_arsize                     out    3      5 (full) or 4 (edge)
   m_axi_arburst                    out    2      INCR (2'b01)
   m_axi_arlock                     out    1      Zero
   m_axi_arcache                    out    4      4'b0011
   m_axi_arprot                     out    3      Zero
   m_axi_rvalid, m_axi_rready       in/out 1      Read data handshake
   m_axi_rid                        in     6      Read data ID
   m_axi_rdata                      in     DW     Read data
   m_axi_rresp                      in     2      Read response
   m_axi_rlast                      in     1      Last beat of a burst
   ================================ ====== ====== ==================================

2.2 Clock and reset
-------------------

One clock, ``clk``, runs the core and both bus ports. There is one reset,
``rst_n``, which is synchronous and active low. The block has no other clock
or reset domain, and the AXI interconnect and memory on the other side of
``m_axi`` are reset by the same signal.

A reset returns every register to its reset value and abandons every
operation in flight: pictures being decoded, descriptor fetches, status writes
and every outstanding AXI transaction. Both sides of ``m_axi`` are reset together, so no response to an
abandoned transaction arrives afterwards. The AXI4-Lite master on ``s_axil``
is reset with ``rst_n`` as well, and an access in flight when ``rst_n`` falls
is abandoned. No status entry is written for an
abandoned picture. The buffer table is cleared, so every buffer slot is
invalid after reset. Memory contents are not touched.

While ``rst_n`` is low no port accepts a transfer: ``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``m_axi_bready`` and ``m_axi_rready``
are low, and ``s_axil_bvalid``, ``s_axil_rvalid``, ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_arvalid`` and ``irq`` are low.

A register access presented in the first cycle after ``rst_n`` rises is
accepted and completes normally. It sees the reset values of section 3, and a
write takes effect as in any later cycle. The block starts no memory
transaction until the global enable and at least one context are enabled and
a descriptor is queued.

2.3 AXI4-Lite slave
-------------------

The register port is AXI4-Lite with 32-bit data and 16-bit byte addresses.
Address bits 1:0 are ignored. The slave handles one read and one write at a
time, independently of each other. A write completes once both its address
and its data have been accepted, and its response follows. Read latency is
not specified.

Addresses in the global block (0x0000 to 0x00FF) and in the context blocks of
the contexts present (0x1000 plus 0x40 per context) respond OKAY. Offsets
inside these blocks that name no register read as zero and ignore writes.
Every other address, including the context blocks beyond NUM_CTX in the edge
build, responds SLVERR, reads as zero and ignores writes.

Byte strobes apply to every register. A byte whose strobe is low keeps its
current value, except in W1C registers, where it is treated as written with
zeros. A write with all strobes low has no effect.

A read and a write of one register accepted in the same cycle are ordered
read first: the read returns the value before the write.

2.4 AXI4 master
---------------

The memory port is AXI4 with 40-bit addresses, 6-bit IDs and INCR bursts of
full-width beats. Addresses are 32-byte aligned. Every burst lies inside one
256-byte aligned block, so a burst is at most 8 beats of 256 bits in the full
build and at most 16 beats of 128 bits in the edge build, and no burst crosses
a 4 KB boundary. Writes use byte strobes for partial beats.

The ID of a transaction is the requester index in bits 5:2 and the
requester's local ID in bits 1:0. The requesters are listed below. In the full
build every reference pixel read is issued by the L2, also when the L2 is
disabled. The reference fetch IDs are used only in the edge build.

.. table:: AXI requester indices (ID bits 5:2)

   ================ ========== ===========================================
   Macro            Value      Transactions
   ================ ========== ===========================================
   RID_SCHED        0          Descriptor reads
   RID_BSR0         1 to 4     Bitstream reads of ED 0 to 3
   RID_REC_RD0      5 to 6     Record reads of RE 0 and 1
   RID_COL0         7 to 8     Co-located motion reads of RE 0 and 1
   RID_REF0         9 to 10    Reference tile reads of RE 0 and 1 (edge)
   RID_L2           11         Reference reads of the L2 (full)
   WID_SCHED        0          Status entry writes
   WID_REC_WR0      1 to 4     Record writes of ED 0 to 3
   WID_WB0          5 to 6     Raw pixel and motion writes of RE 0 and 1
   WID_RC0          7 to 8     Compressed and size header writes of RE 0 and 1
   ================ ========== ===========================================

The following ordering rules apply at the port:

- Read data of one ID returns in request order. Bursts of different IDs may
  return in any order, but the beats of one burst must not be interleaved
  with beats of another.
- Write responses of one ID return in request order, and of different IDs in
  any order.
- Write data follows the order of the write addresses. The block may present
  a burst's data before, with or after its address.
- The block never relies on the order of a write and a later read. It reads
  data that it has written only after the write response has returned.

Every response other than OKAY (SLVERR, DECERR and the never expected EXOKAY)
is an error. A requester that receives an error uses zero data for the beats
concerned and continues. The outcome for each requester is given in
section 9.1.

2.5 Interrupt
-------------

``irq`` is a registered level output. It is high in the cycle after
R_IRQ_STATUS ANDed with R_IRQ_ENABLE is nonzero and stays high while that holds.

3 Registers
===========

All registers are 32 bits wide. The access types are RO (read only, writes
ignored), RW (read and write), W1C (write one to clear) and W1S (write one to
start, self-clearing). Unused bits read as zero.

3.1 Global registers
--------------------

The global registers are listed below with their reset values in the full
build. Fields are given by their macro names.

.. table:: Global registers

   ====== ================= ====== ============ ======================================
   Offset Name              Access Reset        Contents
   ====== ================= ====== ============ ======================================
   0x0000 R_ID              RO     0x4C564443   ID_VALUE
   0x0004 R_VERSION         RO     0x00010000   VERSION_VALUE
   0x0008 R_BUILD           RO     0x11002024   Build parameters
   0x000C R_MAX_SIZE        RO     0x010E01E0   MS_WIDTH 15:0 and MS_HEIGHT 31:16, in MBs
   0x0010 R_CTRL            RW     0x00000000   CTRL_ENABLE, CTRL_L2_EN, CTRL_RC_EN,
                                                CTRL_RWS_EN
   0x0014 R_RWS_THRESH      RW     0x00000002   RWS_THRESH_MBS 16:0, MB address gap
   0x0018 R_WD_LIMIT        RW     0x00002000   Watchdog limit, cycles per MB, 31:0
   0x001C R_IRQ_STATUS      RO     0x00000000   IRQ_CTX, IRQ_ERROR
   0x0020 R_IRQ_ENABLE      RW     0x00000000   IRQ_CTX, IRQ_ERROR
   0x0024 R_CTX_PENDING     W1C    0x00000000   Bit c: context c wrote a status entry
   0x0028 R_CTX_PENDING_EN  RW     0x00000000   Bit c enables bit c of R_CTX_PENDING
   0x002C R_ERROR           W1C    0x00000000   GERR_STATUS_AXI, GERR_DESC_AXI,
                                                GERR_RING_CFG
   0x0030 R_STATUS          RO     0x00000001   GS_IDLE
   0x0040 R_RING0_BASE_LO   RW     0x00000000   Record ring 0 base, address bits 31:0
   0x0044 R_RING0_BASE_HI   RW     0x00000000   Record ring 0 base, address bits 39:32 in 7:0
   0x0048 R_RING0_SIZE      RW     0x00000000   Record ring 0 size in bytes
   0x0050 R_RING1_*         RW     0x00000000   Ring 1, ring 2 at 0x0060, ring 3 at 0x0070
   0x0080 R_PERF_CTRL       RW     0x00000001   PC_ENABLE, PC_CLEAR (W1S)
   0x0084 R_PERF_*          RO     0x00000000   Performance counters, section 3.2
   ====== ================= ====== ============ ======================================

The build register holds the parameters of section 1.1. It reads 0x11002024 in
the full build and 0x00801011 in the edge build, and R_MAX_SIZE reads
0x00440078 in the edge build.

.. table:: R_BUILD fields

   ============= ===== ===============================================
   Field         Bits  Meaning
   ============= ===== ===============================================
   BLD_NUM_ED    3:0   Number of entropy decoders
   BLD_NUM_RE    7:4   Number of reconstruction engines
   BLD_NUM_CTX   15:8  Number of stream contexts
   BLD_AXI_DW    27:16 m_axi data width in bits
   BLD_HAS_L2    28    L2 and recompression present
   ============= ===== ===============================================

The fields of R_CTRL are described below.

.. table:: R_CTRL fields

   ============= === ===================================================
   Field         Bit Meaning
   ============= === ===================================================
   CTRL_ENABLE   0   Admission of new pictures from any context
   CTRL_L2_EN    1   L2 allocation, sampled at each RE start (full only)
   CTRL_RC_EN    2   Compressed copies written, sampled at admission
                     (full only)
   CTRL_RWS_EN   3   Reference-window synchronization, sampled at dispatch
                     (full only)
   ============= === ===================================================

Writing CTRL_ENABLE from 0 to 1 first checks the record ring of every ED
present: its size must be a power of two from RING_MIN_BYTES (4,096) to
2^RING_MAX_LOG2 (2^28) bytes and its base must be aligned to its size. If any
ring fails, CTRL_ENABLE stays 0 and GERR_RING_CFG is set. The other bits of
the same write take effect in either case. The rings start empty at every
enable. Writing CTRL_ENABLE to 0 stops admission at the next picture
boundary, and pictures already admitted complete.

The ring registers can be written only while CTRL_ENABLE is 0 and GS_IDLE is
1. A write at any other time is ignored and sets GERR_RING_CFG. Rings of EDs
that the build does not have read as zero and ignore writes.

GS_IDLE is 1 when no picture is admitted or in flight, no descriptor fetch is
outstanding and every status entry owed has been written.

The watchdog budget of a picture is R_WD_LIMIT times its size in MBs,
saturated at 2^32-1 counted cycles and sampled at admission. A limit of zero
makes every picture time out at once. R_RWS_THRESH may be changed at any
time and is used from the next cycle.

R_IRQ_STATUS bit IRQ_CTX is the OR of R_CTX_PENDING ANDed with
R_CTX_PENDING_EN, and bit IRQ_ERROR is the OR of R_ERROR. Bits of
R_CTX_PENDING and R_CTX_PENDING_EN for contexts that the build does not have
read as zero. The fields of
R_ERROR are listed below.

.. table:: R_ERROR fields

   ================= === ======================================================
   Field             Bit Set when
   ================= === ======================================================
   GERR_STATUS_AXI   0   A status entry write received an error response
   GERR_DESC_AXI     1   A descriptor read received an error response
   GERR_RING_CFG     2   A record ring write was refused, or an enable found a
                         record ring illegal
   ================= === ======================================================

3.2 Performance counters
------------------------

The counters below count while PC_ENABLE is 1. Writing PC_CLEAR sets every
counter to zero. A 64-bit counter is read low word first: reading the low
word latches the high word, and reading the high word returns the latched
value. Counters wrap.

.. table:: Performance counters

   ====== ====================== ==== ================================================
   Offset Name                   Bits Counts
   ====== ====================== ==== ================================================
   0x0084 R_PERF_CYCLES_LO/HI    64   Cycles
   0x008C R_PERF_MBS             32   MBs written back by all REs
   0x0090 R_PERF_PICS            32   Status entries written
   0x0094 R_PERF_BINS_LO/HI      64   CABAC bins decoded by all EDs
   0x009C R_PERF_REF_BYTES_LO/HI 64   Read data bytes returned to the L2 and to the
                                      reference fetch IDs, DW/8 per beat
   0x00A4 R_PERF_STALL_REC       32   Sum over REs of cycles waiting for records
   0x00A8 R_PERF_STALL_FENCE     32   Sum over REs of cycles waiting on a fence
   0x00AC R_PERF_STALL_RWS       32   Sum over REs of cycles blocked by RWS
   0x00B0 R_PERF_STALL_WRITE     32   Sum over REs of cycles stalled by write
                                      backpressure
   0x00B4 R_PERF_STALL_READ      32   Sum over REs of cycles waiting for read data
   0x00B8 R_PERF_RE_BUSY         32   Sum over REs of cycles with a picture started
   0x00BC R_PERF_L2_HITS         32   L2 lookups whose sectors were all valid
   0x00C0 R_PERF_L2_MISSES       32   L2 lookups that waited for a fill, issued one or
                                      were passed to the fabric
   0x00C4 R_PERF_L2_FILLS        32   L2 fill bursts issued
   ====== ====================== ==== ================================================

3.3 Context registers
---------------------

Context ``c`` has a block of 0x40 bytes at R_CTX_BASE + c * R_CTX_STRIDE
(0x1000 + 0x40c). Its registers are listed below. Every reset value is zero.

.. table:: Context registers (offsets in the block)

   ====== =================== ====== ==========================================
   Offset Name                Access Contents
   ====== =================== ====== ==========================================
   0x00   RC_CTRL             RW     CC_ENABLE, CC_FLUSH (W1S), CC_SYNC,
                                     CC_RWS_EN
   0x04   RC_STATE            RO     CS_ACTIVE, CS_FLUSHING, CS_CFG_ERROR (W1C)
   0x08   RC_DESC_BASE_LO     RW*    Descriptor ring base, address bits 31:0
   0x0C   RC_DESC_BASE_HI     RW*    Descriptor ring base, bits 39:32 in 7:0
   0x10   RC_DESC_SIZE        RW*    Descriptor ring size in entries
   0x14   RC_DESC_PROD        RW     Producer index (doorbell), 15:0
   0x18   RC_DESC_CONS        RO     Consumer index, 15:0
   0x1C   RC_STAT_BASE_LO     RW*    Status ring base, address bits 31:0
   0x20   RC_STAT_BASE_HI     RW*    Status ring base, bits 39:32 in 7:0
   0x24   RC_STAT_SIZE        RW*    Status ring size in entries
   0x28   RC_STAT_WR          RO     Status write index, 15:0
   0x2C   RC_STAT_RD          RW     Status read index, 15:0
   ====== =================== ====== ==========================================

Registers marked RW* can be written only while CC_ENABLE is 0 and CS_ACTIVE is
0. A write at any other time is ignored and sets CS_CFG_ERROR. An accepted
write of RC_DESC_SIZE sets RC_DESC_PROD and RC_DESC_CONS to zero, and an
accepted write of RC_STAT_SIZE sets RC_STAT_WR and RC_STAT_RD to zero, so a
ring always starts empty.

The fields of RC_CTRL and RC_STATE are described below.

.. table:: Context control and state fields

   ============== === =========================================================
   Field          Bit Meaning
   ============== === =========================================================
   CC_ENABLE      0   Admission of this context's descriptors
   CC_FLUSH       1   Write 1 to flush (section 4.7), reads 1 until done
   CC_SYNC        2   Synchronous dispatch, sampled at each admission
   CC_RWS_EN      3   RWS for this context's pairs, sampled at dispatch
   CS_ACTIVE      0   A descriptor of the context is being fetched, or a
                      picture of it is admitted and its status not yet written
   CS_FLUSHING    1   A flush is in progress
   CS_CFG_ERROR   2   A configuration write was refused (W1C)
   ============== === =========================================================

Writing CC_ENABLE from 0 to 1 checks both rings: each size must be a power of
two from 1 to CTX_RING_MAX (32,768) entries, and the base low bits must be
zero (9:0 for descriptors, 5:0 for status entries). If a check fails,
CC_ENABLE stays 0 and CS_CFG_ERROR is set. Writing CC_ENABLE to 0 stops
admission for the context after the admission unit in progress. Queued
descriptors stay queued. During a flush CC_ENABLE stays 1 (section 4.7).

The ring indices are free-running 16-bit counts (RING_INDEX_W). Descriptor
``i`` is at base + 1,024 * (i mod size) and status entry ``i`` at
base + 64 * (i mod size). A ring holds ``prod - cons`` entries, computed
modulo 2^16. The index registers obey the rules below.

- A write of RC_DESC_PROD is accepted when the new value is not behind the
  current one and not more than RC_DESC_SIZE entries ahead of RC_DESC_CONS,
  both computed modulo 2^16 from RC_DESC_CONS. Otherwise it is ignored and
  CS_CFG_ERROR is set.
- RC_DESC_CONS advances by one when a descriptor has been read in full, or
  when a queued descriptor is flushed. The block reads each entry once and
  keeps the words that decoding needs, so it never reads an entry that
  RC_DESC_CONS has passed, and software may then reuse the entry.
- RC_STAT_WR advances by one when a status entry write has received its
  response, and R_CTX_PENDING bit ``c`` is set in the same cycle. The delay
  after the B handshake is free.
- A write of RC_STAT_RD is accepted when the new value is not behind the
  current one and not ahead of RC_STAT_WR. Otherwise it is ignored and
  CS_CFG_ERROR is set.

3.4 Concurrent accesses
-----------------------

The table below gives the outcome wherever software and the block, or two
requests, meet on one register or resource in one cycle.

.. list-table:: Outcomes of meeting requests
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - AXI-Lite read and write of one register in one cycle
     - The read returns the value before the write.
   * - Software reads an index that the block updates in the same cycle
     - The read returns the value before the update, and the next read the updated value.
   * - The block sets a W1C bit while software clears it (R_CTX_PENDING, R_ERROR, CS_CFG_ERROR)
     - The bit stays set.
   * - RC_DESC_PROD write while the context fetches a descriptor
     - The fetch in progress continues. The new value is used from the next cycle, and its check uses RC_DESC_CONS before any advance in that cycle.
   * - RC_DESC_PROD write beyond the ring or backwards
     - Ignored, CS_CFG_ERROR set.
   * - RC_STAT_RD write while RC_STAT_WR advances
     - The check uses RC_STAT_WR before the advance.
   * - Context ring base or size write while the context is enabled, active or flushing
     - Ignored, CS_CFG_ERROR set, the ring unchanged.
   * - Record ring register write while CTRL_ENABLE is set or the block is busy
     - Ignored, GERR_RING_CFG set.
   * - CC_FLUSH during admission
     - A descriptor whose fetch has started is admitted or rejected normally, and the flush applies to the descriptors after it. A synchronous pair is admitted as one unit, so a flush never splits it.
   * - CC_FLUSH written while CC_ENABLE is 0, in a write that does not set CC_ENABLE or whose enable fails the ring check
     - The flush is ignored, CS_CFG_ERROR set, the context stays disabled.
   * - CC_ENABLE written 0 while CS_FLUSHING is 1
     - Ignored without error. CC_ENABLE stays 1 until the flush ends.
   * - CC_FLUSH to an enabled context while CTRL_ENABLE is 0
     - Taken. Its descriptors are flushed once CTRL_ENABLE is 1 again.
   * - Software writes RC_CTRL in the cycle a flush completes
     - The written value takes effect after the completion.
   * - PC_CLEAR in a cycle in which a counter counts
     - The counter reads zero afterwards, and the event of that cycle is not counted.
   * - Two contexts have a descriptor ready
     - Round-robin among contexts. Beyond that the order across contexts is free.
   * - Two REs request the L2 in one cycle
     - In an RWS pair the RE with the smaller current MB address first, otherwise round-robin.
   * - Two requesters present an AXI address in one cycle
     - Round-robin among requesters. The order is free.
   * - An RE resolves its fences in the cycle the other RE's picture completes
     - The completed picture counts as finished and fences nothing (section 8.3).
   * - L2 invalidation while a fill into the range is outstanding
     - The pass starts at once, and the fill is dropped when it lands (section 8.4).
   * - Both REs finish pictures of one context in one cycle
     - Their status entries are written in descriptor order. Across contexts the order is free.

4 Descriptors and status
========================

4.1 Flow
--------

Software writes descriptors into the context's descriptor ring and then
advances RC_DESC_PROD. The block fetches each queued descriptor when the
context and CTRL_ENABLE are set, the status ring has room, a decode tag is
free and an ED is free (two for a sync pair). The status ring has room when
RC_STAT_WR, plus the status entries owed for descriptors already consumed,
minus RC_STAT_RD is below RC_STAT_SIZE. The block reads the descriptor in four
bursts of 256 bytes with RID_SCHED and checks it (section 4.3). A descriptor
that passes is admitted: it gets a decode tag, a position in the global
admission order and an ED. A descriptor that fails is rejected.

Exactly one status entry is written for every descriptor consumed, whether the
picture was decoded, concealed, rejected, timed out or flushed. Status entries
of a context are written in descriptor order, so the entry of a picture that
finishes early waits for the entries of the context's earlier pictures.

4.2 Descriptor layout
---------------------

A descriptor is DESC_BYTES (1,024) bytes, made of 32-bit words. Its words are
listed below. Bytes not listed are reserved and ignored.

.. table:: Descriptor words

   ====== ============== =============================================================
   Offset Name           Contents
   ====== ============== =============================================================
   0x000  D_MAGIC        DESC_MAGIC_VALUE (0x3144564C)
   0x004  D_FLAGS        Flags word, see below
   0x008  D_GEOMETRY     DG_WIDTH 15:0 and DG_HEIGHT 31:16, picture size in MBs
   0x00C  D_SPS          SPS word, see below 
   0x010  D_PPS          DP_PPS_ID 7:0, DP_NREF0 12:8, DP_NREF1 17:13 (the
                         num_ref_idx_lX_default_active_minus1), DP_INIT_QP 23:18
                         (26 + pic_init_qp_minus26)
   0x014  D_QPOFS        DQ_CQP_OFFSET 4:0 (chroma_qp_index_offset) and
                         DQ_CQP_OFFSET2 12:8 (second_chroma_qp_index_offset), signed
   0x018  D_POC          PicOrderCnt of the current picture, signed 32 bits
   0x01C  D_FRAME_NUM    frame_num in 15:0
   0x020  D_OUT_SLOT     Output buffer slot, 0 to 31
   0x024  D_OUT_BASE_LO  Output buffer base, address bits 31:0
   0x028  D_OUT_BASE_HI  Output buffer base, address bits 39:32 in 7:0
   0x02C  D_CONCEAL      DC_REF 4:0, DPB entry of the concealment reference, or
                         DC_NONE (0x1F)
   0x030  D_BS_ADDR_LO   Bitstream address, bits 31:0
   0x034  D_BS_ADDR_HI   Bitstream address, bits 39:32 in 7:0
   0x038  D_BS_LEN       Bitstream length in bytes
   0x03C  D_NUM_DPB      Number of DPB entries, 0 to 16, in 4:0
   0x040  D_DPB0         DPB entry 0, two words. Entry i is at D_DPB0 + 8i
   0x100  D_SCALING      Scaling lists, 224 bytes
   ====== ============== =============================================================

The flags word holds the picture and PPS flags below.

.. table:: Descriptor flags word

   ================= ===== =====================================================
   Field             Bits  Meaning
   ================= ===== =====================================================
   DF_IDR            0     IDR picture
   DF_REFERENCE      1     Reference picture (nal_ref_idc not zero)
   DF_CABAC          2     entropy_coding_mode_flag
   DF_T8X8_MODE      3     transform_8x8_mode_flag
   DF_CIP            4     constrained_intra_pred_flag
   DF_DIRECT_8X8     5     direct_8x8_inference_flag
   DF_DBK_CTRL       6     deblocking_filter_control_present_flag
   DF_REDUNDANT_CNT  7     redundant_pic_cnt_present_flag
   DF_WP_FLAG        8     weighted_pred_flag
   DF_WBIPRED        10:9  weighted_bipred_idc, 0 to 2
   DF_BOTTOM_POC     11    bottom_field_pic_order_in_frame_present_flag
   DF_DELTA_POC_ZERO 12    delta_pic_order_always_zero_flag
   DF_FRAME_MBS_ONLY 13    frame_mbs_only_flag, must be 1
   DF_SCALING        14    The lists at D_SCALING are used, else flat 16
   ================= ===== =====================================================

The SPS word holds the sequence fields and the NAL unit fields of the
picture's slices.

.. table:: Descriptor SPS word

   ================ ===== ======================================================
   Field            Bits  Meaning
   ================ ===== ======================================================
   DS_LOG2_FN       3:0   log2_max_frame_num_minus4, 0 to 12
   DS_POC_TYPE      5:4   pic_order_cnt_type, 0 to 2
   DS_LOG2_POC      9:6   log2_max_pic_order_cnt_lsb_minus4, 0 to 12
   DS_CHROMA_FMT    11:10 chroma_format_idc, must be 1
   DS_BIT_DEPTH_L   14:12 bit_depth_luma_minus8, must be 0
   DS_BIT_DEPTH_C   17:15 bit_depth_chroma_minus8, must be 0
   DS_NAL_REF_IDC   19:18 nal_ref_idc of the slices
   DS_NAL_TYPE      24:20 nal_unit_type of the slices, 1 or 5
   ================ ===== ======================================================

A DPB entry is two words. Word 0 holds DE_SLOT 4:0 (the buffer slot), DE_MARK
6:5 (MARK_UNUSED, MARK_SHORT or MARK_LONG) and DE_FRAME_IDX 31:16 (FrameNum
for a short-term entry, LongTermFrameIdx for a long-term one). Word 1 holds
the entry's PicOrderCnt, signed. An unused entry is ignored by every check.
DPB entry indices are what the reference lists name. The host orders the
entries as it likes, and the block builds the initial lists from FrameNum,
LongTermFrameIdx and POC as the H.264 standard specifies.

The scaling lists are the final lists after the fall-back rules of the H.264
standard, which the host applies. They are six 4x4 lists of 16 bytes (intra
Y, Cb, Cr, then inter Y, Cb, Cr) followed by two 8x8 lists of 64 bytes (intra
Y, inter Y), each in zigzag order. Every entry must be 1 to 255.

4.3 Admission checks
--------------------

The block checks every descriptor in the order of the table below and rejects
it with the reason of the first check that fails. REJ_REF_SELF is given
when any used entry names the output slot, and REJ_REF_INVALID only when none
does. A rejected descriptor causes no memory access beyond its own read and
its status write. Its output
slot (D_OUT_SLOT bits 4:0) is marked invalid, except for REJ_MAGIC and
REJ_AXI, which change no slot. The buffer table is described in section 4.6.

.. table:: Admission checks and reject reasons

   ================== ==== =====================================================
   Reason             Code Rejected when
   ================== ==== =====================================================
   REJ_AXI            12   The descriptor read received an error response
                           (GERR_DESC_AXI is set too)
   REJ_MAGIC          1    D_MAGIC differs from DESC_MAGIC_VALUE
   REJ_GEOMETRY       2    Width or height is zero or above R_MAX_SIZE
   REJ_UNSUPPORTED    3    DF_FRAME_MBS_ONLY is 0, DS_CHROMA_FMT is not 1, a
                           bit depth is not 0, or DS_NAL_TYPE is not 1 or 5
   REJ_FIELD_RANGE    4    DS_LOG2_FN or DS_LOG2_POC above 12, DS_POC_TYPE 3,
                           DP_INIT_QP above 51, a chroma QP offset outside -12
                           to 12, DF_WBIPRED 3, D_FRAME_NUM not below
                           2^(DS_LOG2_FN+4), DF_IDR set with DS_NAL_TYPE 1 or
                           clear with 5, an IDR with D_FRAME_NUM not 0 or with
                           DS_NAL_REF_IDC 0, DF_REFERENCE set with
                           DS_NAL_REF_IDC 0 or clear with a nonzero one, a used
                           DPB entry with DE_MARK 3, or a scaling entry of 0
                           with DF_SCALING
   REJ_DPB_COUNT      9    D_NUM_DPB above 16
   REJ_OUT_SLOT       5    D_OUT_SLOT above 31
   REJ_OUT_ALIGN      6    The output base is not 4,096-byte aligned, or base
                           plus buffer size (section 5.1) exceeds 2^40
   REJ_BITSTREAM      10   D_BS_LEN is zero, or address plus length exceeds 2^40
   REJ_REF_SELF       8    A used DPB entry names the output slot
   REJ_REF_INVALID    7    A used DPB entry names an invalid slot, or a slot
                           whose buffer size differs from this picture's
   REJ_CONCEAL_REF    11   DC_REF is not DC_NONE and is not below D_NUM_DPB, or
                           names an unused entry
   ================== ==== =====================================================

A slot is valid only if a picture of the same context was admitted with it as
output and no later rejection invalidated it. A reference to a buffer that is
not earlier in decode order is therefore always rejected.

4.4 Status entry
----------------

A status entry is STATUS_BYTES (64) bytes of sixteen 32-bit words, written
with WID_SCHED in one burst. Its words are listed below.

.. table:: Status entry words

   ====== ========================= =======================================================
   Word   Field                     Contents
   ====== ========================= =======================================================
   0      ST_W0_DESC_INDEX 15:0     Ring index of the descriptor (RC_DESC_CONS at its fetch)
   0      ST_W0_RESULT 23:16        Result code
   0      ST_W0_REJECT 31:24        Reject reason, REJ_NONE unless rejected
   1      ST_WORD_FLAGS             Error flags ERRF_*, 15:0
   2      ST_WORD_DECODED           MBs reconstructed from their records
   3      ST_WORD_CONCEALED         MBs concealed or filled
   4      ST_WORD_ED_CYCLES         Counted cycles of the ED
   5      ST_WORD_RE_CYCLES         Counted cycles of the RE
   6-15   ST_WORD_MAP0              Error map, bit r (word 6 + r/32, bit r mod 32) set when
                                    MB row r has a concealed MB
   ====== ========================= =======================================================

For every admitted picture, decoded plus concealed MBs equal width times
height. For a rejected or flushed descriptor, words 1 to 15 are zero.

4.5 Result codes and error flags
--------------------------------

Each status entry carries one result code from the table below.

.. table:: Result codes

   ================== ==== ================================================================
   Result             Code Meaning
   ================== ==== ================================================================
   RESULT_DECODED     0    Every MB reconstructed from its records, no watchdog expiry
   RESULT_CONCEALED   1    At least one MB concealed, no watchdog expiry
   RESULT_REJECTED    2    The descriptor failed a check of section 4.3
   RESULT_TIMEOUT     3    The ED or the RE watchdog expired
   RESULT_FLUSHED     4    The descriptor was flushed without being read
   ================== ==== ================================================================

The error flags are reported in status word 1 and in the ERR and EOP records.
A picture may carry flags with any result.

.. table:: Error flags

   ================= === ===================================================
   Flag              Bit Meaning
   ================= === ===================================================
   ERRF_SLICE_HDR    0   A slice header field failed its check
   ERRF_ENTROPY      1   Slice data failed to decode
   ERRF_OVERRUN      2   Slice data read past the end of its NAL unit
   ERRF_MB_ORDER     3   A slice started at or before an MB already decoded
   ERRF_RECORD       4   A record failed a check in the RE
   ERRF_AXI          5   A read or write of the picture had an error response
   ERRF_WD_ED        6   The ED watchdog expired
   ERRF_WD_RE        7   The RE watchdog expired
   ERRF_WR_BOUNDS    8   A write outside the output buffer was dropped
   ERRF_DECOMP       9   A compressed tile failed header validation
   ERRF_REF_ERROR    10  A used DPB entry or the concealment reference
                         names a buffer that carries the error flag
   ERRF_MISSING_MB   11  MBs were covered by no slice and no error record
   ERRF_RING_LEN     12  An MB record exceeded REC_MAX_MB_WORDS
   ERRF_NO_SLICE     13  The bitstream held no slice NAL unit
   ERRF_PPS_ID       14  A slice named a PPS other than DP_PPS_ID
   ERRF_COLOCATED    15  Direct prediction met a co-located reference error
                         (section 9.1)
   ================= === ===================================================

4.6 Buffer table
----------------

Each context has a table of NUM_SLOTS (32) buffer slots. The block identifies
a buffer by its context and slot. The host must not give two slots, of one
context or of two, overlapping memory while a picture that uses either is in
flight, and the block does not check this. When a picture is
admitted, its output slot becomes valid with the output base, the buffer size
of section 5.1, a cleared error flag and the compressed-copy flag equal to
CTRL_RC_EN. When the picture's status is written, the slot's error flag is
set if the result is not RESULT_DECODED or any error flag is set, so errors
propagate to pictures decoded from it until the next IDR.

At admission the block copies each used DPB entry's base, size,
compressed-copy flag and error flag into the picture's own state. When the
picture that writes the entry is still in flight, its decode tag is copied in
place of the error flag. The RE uses these copies at its start, so later
changes to the table do not affect the picture. The error flag of a picture
in flight is kept with its decode tag, and the tag is not reused until every
picture that copied it has written its status. A picture reports
ERRF_REF_ERROR when any of its references carries the error flag at its
completion.

4.7 Flush
---------

A flush is taken only on a context that is enabled after the write of
CC_FLUSH, which means that CC_ENABLE is already 1, or that the same write sets
it and both rings pass the checks of section 3.3. Any other write of CC_FLUSH
is ignored and sets CS_CFG_ERROR. A flush that is taken stops admission for
the context and sets CS_FLUSHING. CC_ENABLE then stays 1 until the flush
ends, and a write of 0 to it is ignored, so the ring registers stay refused
and the rings of a flushing context stay fixed and legal.

Every descriptor between RC_DESC_CONS and RC_DESC_PROD is then given a
RESULT_FLUSHED status without being read, as status ring room permits, and
RC_DESC_CONS advances past it. Flushed descriptors pass through admission,
so they are taken only while CTRL_ENABLE is 1, and a flush waiting for it
does not hold GS_IDLE at 0. Producer writes during the flush are accepted and
their descriptors are flushed too. Pictures already admitted complete
normally. The flush ends when RC_DESC_CONS equals RC_DESC_PROD and every
status owed has been written. CC_FLUSH, CS_FLUSHING and CC_ENABLE are then
cleared, so the rings can be reprogrammed.

5 Picture buffer
================

5.1 Layout and size
-------------------

A picture buffer holds the raw planes, their compressed copy, the size
headers of the compressed copy and the motion records. Its base is aligned to
4,096 bytes (BUF_BASE_ALIGN). With W and H the picture width and height in
MBs, the formulas use

- P = ceil(W/4) * 256, the pitch of a raw tile row and of a compressed tile
  row,
- Q = roundup(4W, 128), the pitch of a size header row,
- A(x) = roundup(x, 4096).

The sections follow one another in the order of the table below, each
starting at a 4,096-byte boundary.

.. table:: Picture buffer sections

   ==================== ================ ==================================
   Section              Size before A()  Contents
   ==================== ================ ==================================
   Raw luma             4H * P           4H tile rows of W tiles
   Raw CbCr             2H * P           2H tile rows of W tiles
   Compressed luma      4H * P           4H rows of ceil(W/4) slots
   Compressed CbCr      2H * P           2H rows of ceil(W/4) slots
   Luma size headers    4H * Q           4H rows of W headers of 4 bytes
   CbCr size headers    2H * Q           2H rows of W headers of 4 bytes
   Motion               128 * W * H      W*H records in MB raster order
   ==================== ================ ==================================

The buffer size is the sum of the seven section sizes, each rounded up by
A(). The layout and the size do not depend on the build or on CTRL_RC_EN. The
RE writes each byte of the buffer at most once per picture, the abort fill
included (section 9.4).
Examples are given below.

.. table:: Buffer size examples

   ================ ========= ====== ===== ===========
   Picture          W x H     P      Q     Size, bytes
   ================ ========= ====== ===== ===========
   64 x 48 (proofs) 4 x 3     256    128   28,672
   1920 x 1088      120 x 68  7,680  512   7,520,256
   7680 x 4320      480 x 270 30,720 1,920 119,238,656
   ================ ========= ====== ===== ===========

5.2 Tiles
---------

A tile is 64 bytes (TILE_BYTES): 16 by 4 luma samples, or 8 by 4 CbCr pairs
with Cb in the even bytes. Its four rows of 16 bytes are stored in order, so
byte ``b`` of row ``r`` is at offset 16r + b. Tile column ``x`` of tile row
``t`` is at section base + t * P + 64x. Luma tile ``(x, t)`` holds samples
16x to 16x+15 of picture rows 4t to 4t+3, and CbCr tile ``(x, t)`` holds the
pairs 8x to 8x+7 of chroma rows 4t to 4t+3. Bytes of a tile row past 64W are
padding and are never written.

5.3 Motion records
------------------

The motion record of the MB at (x, y) is 128 bytes (MOTION_MB_BYTES) at
motion base + 128 * (y * W + x). One is written for every MB, intra and
concealed MBs included, and later pictures read it as co-located motion for
direct prediction. It is written from the motion record stream of the unit
interfaces document (Lobby-VDEC Unit Interfaces), section 3.6. Software does
not read motion records.

The record has one part of 32 bytes (MOT_QUAD_BYTES) per 8x8 quadrant, in
raster order. A part describes the motion of one list: list 0 when the
quadrant uses list 0, otherwise list 1. Its fields are listed below, as bit
positions within the 256-bit part. A part of an intra or concealed MB is all
zero.

.. table:: Motion record part of one quadrant

   ============== ======= ========================================================
   Field          Bits    Contents
   ============== ======= ========================================================
   Vectors        127:0   The vectors of the quadrant's four 4x4 blocks in raster
                          order, block i at bits 32i+31:32i, x in the low and y in
                          the high 16 bits, signed quarter samples
   MOT_POC        159:128 POC of the reference picture
   MOT_REF        164:160 ref_idx in its list, 0 to 15
   MOT_LONG       165     The reference is long-term
   MOT_LIST       166     0 for list 0, 1 for list 1
   MOT_INTER      167     The quadrant is inter predicted
   ============== ======= ========================================================

Bits 255:168 of a part are zero.

6 Compressed reference format
=============================

With CTRL_RC_EN set, the RE writes a compressed copy of each picture beside
the raw planes, and later pictures read their references from it. The format
is lossless and is given here in full.

CTRL_RC_EN is sampled once per picture, at its admission, and the decision
is carried with the picture to its RE. The RE writes the compressed copy
exactly when the output slot was marked compressed at admission, whatever
CTRL_RC_EN holds when the RE starts. A change of CTRL_RC_EN therefore applies
to pictures admitted after the write, and pictures already admitted keep a
slot flag that matches the copies written.

6.1 Row code
------------

Each tile is coded as four independent rows of 16 bytes, in the byte order of
section 5.2 for both planes. A row is coded as follows.

1. The parameter ``k`` (0 to 7) is written in 3 bits (CMP_K_W).
2. The first byte ``s0`` is written raw in 8 bits.
3. For ``i`` from 1 to 15 the difference ``d = si - s(i-1)``, a value from
   -255 to 255, is mapped to ``u = 2d`` when ``d >= 0`` and ``u = -2d - 1``
   when ``d < 0``, so ``u`` is 0 to 510. ``u`` is written as a Golomb-Rice
   code with parameter ``k``: with ``q = u >> k``, a ``q`` below 16 is
   written as ``q`` ones, a zero and the ``k`` low bits of ``u``. A ``q`` of
   16 or more is written as 16 ones (CMP_ESC_ONES) followed by ``u`` in
   9 bits (CMP_ESC_BITS).

Every field is written most significant bit first, and bits are packed into
bytes from bit 7 down. The encoder chooses the ``k`` that gives the shortest
row, the smallest on a tie. A code is ``q + 1 + k`` bits or 25 bits for an
escape, so a row is 11 bits plus its 15 codes. The shortest row is 26 bits
(CMP_ROW_MIN_BITS). With ``k`` equal to 7 every code is at most 11 bits, so
the chosen row is at most 11 + 15 * 11 = 176 bits.

6.2 Tiles and segments
----------------------

A tile is coded when every row is at most 128 bits (CMP_ROW_MAX_BITS) and the
four rows together are shorter than 512 bits (CMP_TILE_RAW_BITS). Otherwise
it is stored raw. A coded tile holds its rows back to back, row ``r``
starting at the bit offset equal to the sum of the lengths of rows 0 to
r-1, and occupies ceil(total / 8) bytes, the bits after the last row being
zero. A raw tile is its 64 bytes as in section 5.2.

The tiles of a tile row are grouped in segments of four (SEG_TILES), segment
``s`` holding tile columns 4s to 4s+3 (fewer at the right edge). Segment
``s`` of tile row ``t`` has a slot of 256 bytes (SEG_BYTES) at compressed
section base + t * P + 256s. The tiles of a segment are packed in column
order at byte granularity: tile ``j`` starts at the sum of the byte sizes of
tiles 0 to j-1 of its segment. Slot bytes after the last tile are not written.

6.3 Size headers
----------------

Each tile has a 4-byte size header (CMP_HDR_BYTES) at header section base +
t * Q + 4x. Byte ``r`` holds the length in bits of row ``r`` of a coded tile.
A raw tile has all four bytes zero. A coded tile's row lengths are each 26 to
128, so no coded header byte is zero. Bytes of a header row past 4W are
padding, which the block may write.

6.4 Bounds
----------

A coded tile is at most 511 bits, so it occupies at most 64 bytes, and a raw
tile is exactly 64 bytes. A segment therefore occupies at most 4 * 64 = 256
bytes and never leaves its slot, and no tile of a segment starts beyond byte
192. The smallest coded tile is 4 * 26 = 104 bits, or 13 bytes.

6.5 Header validation
---------------------

The decompressor accepts a header whose four bytes are all zero (a raw tile)
or all in 26 to 128 (a coded tile). The running sum of the tile sizes of a
slot is then at most 256 bytes without a further check, because each tile is
at most 64 bytes. A tile is also bad when a row's code does not end exactly
at its stated length or a decoded sample falls outside 0 to 255.

The decompressor returns a bad tile as 64 bytes of value 128 (CMP_GRAY) and
sets ERRF_DECOMP for the reading picture. A rejected header also makes every
later tile of the segment bad, because their offsets depend on it. The
decompressor reads no byte outside the slot in any case.

6.6 L2 fills
------------

The L2 keeps a valid bit and a requested bit per sector on 128-byte lines of
32-byte sectors. On a miss it fetches, in one burst, every sector from the
read's first sector to the fill end given with the read that is neither valid
nor requested. Sectors inside that range that are valid or already requested
are read again and their data dropped. The decompressor gives a compressed
tile's read the end of its segment's data, so the later tiles of the segment
hit or join the same fill, and one cached header sector serves the tiles of
two segments. A raw tile read gives the last sector of its 256-byte block, so
a miss on one raw tile also brings in its neighbours.

A later read whose missing sectors are all requested joins the fill that
completes last among them rather than issuing another, and a read with other
missing sectors issues a burst for those. A block can have several fills
outstanding, which return in the order they were issued. A burst that
receives an error response sets no valid bit, every read waiting on it is
answered with SLVERR, and a later read of the sectors fetches them again.
Each bank's compare stage sees the tag write of the request ahead of it and
every fill written since its own tag read, so two back-to-back misses to one
line issue one burst (section 8.8).

7 Record rings
==============

7.1 Ring flow control
---------------------

Each ED writes its records into its own record ring, given by the ring
registers of section 3.1, and the REs read them. Ring positions are the
free-running 32-bit byte counts of the unit interfaces document (Lobby-VDEC
Unit Interfaces), section 1.2. Records are sequences of 64-bit words packed
back to back. A record may wrap from the end of the ring to its start.

The ED publishes the position below which every record write has been
acknowledged, and an RE reads only below it. Each RE has one read position.
The released position of a ring is the read position of the RE that holds
the ring's oldest unfinished picture, or, when no RE holds a picture of the
ring, the position after the last end-of-picture record consumed. Space is
therefore released strictly in ring order: an RE consuming a later picture of
a ring releases nothing until the earlier picture's end-of-picture record has
been consumed. The ED writes only below the released position plus the ring
size.

A ring must hold two of the largest MB records (2 * 256 words of 8 bytes), so
its minimum size is 4,096 bytes. An RE can start a picture as soon as its ED
has started it and the position of its picture record is known, so a picture
larger than its ring streams through.

7.2 Record header
-----------------

Every record starts with a header word. Its type is in bits 63:60 (REC_TYPE)
and its length in words, header included, in bits 59:51 (REC_LEN). The
record types are listed below. Bits that a record does not define are zero.

.. table:: Record types

   ============ ==== =============================== ================
   Type         Code Content                         Length, words
   ============ ==== =============================== ================
   REC_PIC      1    Picture parameters              46
   REC_SLICE    2    Slice parameters                5 to 37
   REC_MB       3    One MB                          3 to 256
   REC_ERR      4    Error ending a slice            1
   REC_EOP      5    End of picture                  1
   REC_PAD      0    A zero word after the EOP       1
   ============ ==== =============================== ================

A picture's records are one picture record, then for each slice one slice
record, its MB records in increasing address order and at most one error
record, and finally one end-of-picture record. A slice whose header fails its
checks is written as its error record alone. Zero to three pad words follow
it, up to the next 32-byte boundary, so every picture record starts on a
32-byte boundary of the ring. A pad word is all zero and counts as a
one-word record although its length field is zero.

7.3 Picture record
------------------

The picture record copies the descriptor fields that the RE needs. Word 0
holds the fields below.

.. table:: Picture record, word 0

   ================== ===== ==================================================
   Field              Bits  Contents
   ================== ===== ==================================================
   PIC_TAG            50:47 Decode tag
   PIC_WIDTH          46:38 Width in MBs, 1 to 480
   PIC_HEIGHT         37:29 Height in MBs, 1 to 270
   PIC_IDR            28    DF_IDR
   PIC_REFERENCE      27    DF_REFERENCE
   PIC_CABAC          26    DF_CABAC
   PIC_T8X8_MODE      25    DF_T8X8_MODE
   PIC_CIP            24    DF_CIP
   PIC_DIRECT_8X8     23    DF_DIRECT_8X8
   PIC_WP_FLAG        22    DF_WP_FLAG
   PIC_WBIPRED        21:20 DF_WBIPRED, 0 to 2
   PIC_NUM_DPB        19:15 D_NUM_DPB, 0 to 16
   PIC_CQP_OFFSET     14:10 DQ_CQP_OFFSET, -12 to 12
   PIC_CQP_OFFSET2    9:5   DQ_CQP_OFFSET2, -12 to 12
   PIC_SCALING        4     DF_SCALING
   ================== ===== ==================================================

Word 1 holds the current POC in PIC_W1_POC (31:0). Words 2 to 17
(PIC_DPB_WORD0 + i) describe DPB entry ``i``: its POC in PIC_DPB_POC (31:0),
PIC_DPB_VALID (32) for a used entry and PIC_DPB_LONG (33) for a long-term
one. PIC_DPB_ERROR (34) is written as zero, because the RE takes reference
error flags from its reference table. Words 18 to 45 (PIC_SL_WORD0) hold the
224 bytes of scaling lists in descriptor order, byte 0 of a list in bits 7:0
of its first word. They are flat 16 when PIC_SCALING is 0.

7.4 Slice record
----------------

Word 0 of a slice record holds the slice header fields below.

.. table:: Slice record, word 0

   ==================== ===== ==================================================
   Field                Bits  Contents
   ==================== ===== ==================================================
   SLC_FIRST_MB         50:34 first_mb_in_slice, below W*H
   SLC_TYPE             33:32 SLICE_P (0), SLICE_B (1) or SLICE_I (2)
   SLC_DBK_IDC          31:30 disable_deblocking_filter_idc, 0 to 2
   SLC_ALPHA            29:26 slice_alpha_c0_offset_div2, -6 to 6
   SLC_BETA             25:22 slice_beta_offset_div2, -6 to 6
   SLC_DIRECT_SPATIAL   21    direct_spatial_mv_pred_flag (B only)
   SLC_NREF0            20:16 num_ref_idx_l0_active_minus1, 0 to 15
   SLC_NREF1            15:11 num_ref_idx_l1_active_minus1, 0 to 15 (B only)
   SLC_WMODE            10:9  WMODE_DEFAULT, WMODE_EXPLICIT or WMODE_IMPLICIT
   SLC_LUMA_DENOM       8:6   luma_log2_weight_denom, 0 to 7
   SLC_CHROMA_DENOM     5:3   chroma_log2_weight_denom, 0 to 7
   ==================== ===== ==================================================

Words 1 and 2 hold the final list 0 and words 3 and 4 the final list 1, after
initialization and modification. Entry ``i`` is a 4-bit DPB entry index in
bits 4i+3:4i of the 128-bit pair, word 1 (or 3) being the low half. Entries
above NREF are zero. An entry that names no reference picture holds the index
of entry 0 of its list. Lists that a slice type does not use are zero.

The weight mode is explicit for a P slice with DF_WP_FLAG and for a B slice
with DF_WBIPRED 1, implicit for a B slice with DF_WBIPRED 2 and default
otherwise. In explicit mode a weight word follows for each list 0 entry, 0 to
NREF0, then for a B slice each list 1 entry, so the record has
5 + (NREF0 + 1) + (NREF1 + 1) words, at most 5 + 16 + 16 = 37. An entry whose weight flag is 0
carries weight 2^denom and offset 0, which is why a weight can be 128. The RE
computes implicit weights from the POCs of the picture record.

.. table:: Weight word

   ============= ===== ==================================
   Field         Bits  Contents, signed
   ============= ===== ==================================
   WT_LUMA_W     8:0   Luma weight, -128 to 128
   WT_LUMA_O     16:9  Luma offset, -128 to 127
   WT_CB_W       25:17 Cb weight, -128 to 128
   WT_CB_O       33:26 Cb offset, -128 to 127
   WT_CR_W       42:34 Cr weight, -128 to 128
   WT_CR_O       50:43 Cr offset, -128 to 127
   ============= ===== ==================================

7.5 MB record
-------------

The ED writes one MB record for every MB that a slice decodes, skipped MBs
included. Every MB record has the three fixed words (MB_FIXED_WORDS) with
unused fields zero. Word 0 holds the fields below.

.. table:: MB record, word 0

   ================== ===== ==========================================================
   Field              Bits  Contents
   ================== ===== ==========================================================
   MB_ADDR            50:34 MB address, below W*H
   MB_KIND            33:30 KIND_*, see below
   MB_PART            29:28 PART_16X16, PART_16X8, PART_8X16 or PART_8X8 (P and B)
   MB_PRED0           27:26 PRED_L0, PRED_L1 or PRED_BI of partition 0 (P and B)
   MB_PRED1           25:24 The same for partition 1 of a 16x8 or 8x16 MB
   MB_T8X8            23    transform_size_8x8_flag, 0 when absent
   MB_CBP_CHROMA      22:21 Chroma coded block pattern, 0 to 2
   MB_CBP_LUMA        20:17 Luma coded block pattern, bit i for 8x8 block i (I16: 0 or 15)
   MB_QP              16:11 QPY of the MB, 0 to 51, QPY,PRED when mb_qp_delta is absent
   MB_I16_MODE        10:9  Intra 16x16 prediction mode, 0 to 3
   MB_CHROMA_MODE     8:7   intra_chroma_pred_mode, 0 to 3 (intra kinds)
   MB_NMVD            6:1   Motion vector differences that follow, 0 to 32
   ================== ===== ==========================================================

The MB kinds are listed below.

.. table:: MB kinds

   ============== ==== ==========================================================
   Kind           Code MB types
   ============== ==== ==========================================================
   KIND_I_NXN     0    I_NxN, with MB_T8X8 for 8x8 prediction
   KIND_I_16X16   1    I_16x16 types, mode and pattern in their fields
   KIND_I_PCM     2    I_PCM
   KIND_P         3    P_L0_16x16 to P_8x8ref0
   KIND_B         4    B_L0_16x16 to B_8x8
   KIND_P_SKIP    5    P_Skip
   KIND_B_SKIP    6    B_Skip
   KIND_B_DIRECT  7    B_Direct_16x16
   ============== ==== ==========================================================

Word 1 holds the reference indices and sub-MB types. MB_REFk_L0 and
MB_REFk_L1 (5 bits each, bits 39:0) are the ref_idx of partition ``k``, or of
sub-MB ``k`` in a PART_8X8 MB, for lists 0 and 1. They range from 0 to the
slice's NREF of the list and are zero where the list is not used (P_8x8ref0
gives zeros). MB_SUBk (bits 51:48 for sub-MB 0 up to 63:60 for sub-MB 3) is
the sub-MB type of sub-MB ``k`` as {SUB_SHAPE, SUB_PRED}: the shape
SHAPE_8X8, SHAPE_8X4, SHAPE_4X8 or SHAPE_4X4 and the prediction PRED_DIRECT
(B_Direct_8x8, shape 8x8), PRED_L0, PRED_L1 or PRED_BI.

Word 2 holds the intra prediction syntax of KIND_I_NXN: entry ``i`` in bits
4i+3:4i is {prev_intra_pred_mode_flag, rem_intra_pred_mode} of 4x4 block
``i`` in decoding order, or of 8x8 block ``i`` (entries 0 to 3) when MB_T8X8
is set.

From word 3 come the MB_NMVD motion vector differences, two per word, the
first of a pair in bits 31:0. Each holds x in bits 15:0 and y in bits 31:16,
signed, in quarter samples (-32,768 to 32,767). They are in syntax order: all
list 0 differences by partition, sub-MB and sub-partition, then all list 1
differences. B_Skip, B_Direct_16x16, P_Skip and direct sub-MBs have none. A
B_8x8 MB of four bi-predicted 4x4 sub-MBs has the most, 32.

Residual blocks follow the differences, and an I_PCM MB has its samples
instead (section 7.6). The record length is therefore 3 + ceil(NMVD/2) plus
the words of its blocks. The largest possible MB record is a B_8x8 MB with 32
differences and every 4x4 and chroma block full: 3 + 16 + 16 * 9 + 2 * 3 +
8 * 9 = 241 words, within REC_MAX_MB_WORDS (256). The record writer sets
ERRF_RING_LEN and ends the slice if a record would exceed 256 words. It drops
that record and the later MB records of the slice, whose MBs are then
concealed.

The MB_QP of an I_PCM MB is QPY,PRED. The RE uses QP 0 for it in
deblocking, as the H.264 standard requires.

7.6 Residual blocks and PCM samples
-----------------------------------

A residual block appears only when it has at least one nonzero coefficient.
Blocks follow the syntax order: luma DC, luma blocks, Cb DC, Cr DC, Cb AC,
Cr AC. A block is a header word followed by ceil(NCOEF/2) coefficient words.

.. table:: Residual block header word

   ============ ===== ============================================================
   Field        Bits  Contents
   ============ ===== ============================================================
   BLK_CAT      63:60 Category CAT_*, table below
   BLK_IDX      59:56 Block index within the category
   BLK_NCOEF    55:49 Nonzero coefficients that follow, 1 to the block maximum
   ============ ===== ============================================================

Each coefficient is a 32-bit entry, two per word, the first in bits 31:0. It
holds the scan position in COEF_POS (5:0) and the signed level in COEF_LEVEL
(21:6), -32,768 to 32,767, never zero. Positions increase strictly within a
block. The categories are listed below.

.. table:: Residual categories

   ================ ==== ======== =========== ===============================
   Category         Code Indices  Positions   Block
   ================ ==== ======== =========== ===============================
   CAT_LUMA_DC      0    0        0 to 15     Intra 16x16 DC
   CAT_LUMA_AC      1    0 to 15  1 to 15     Intra 16x16 AC, zigzag positions
   CAT_LUMA_4X4     2    0 to 15  0 to 15     Luma 4x4
   CAT_LUMA_8X8     3    0 to 3   0 to 63     Luma 8x8
   CAT_CB_DC        4    0        0 to 3      Cb DC
   CAT_CR_DC        5    0        0 to 3      Cr DC
   CAT_CB_AC        6    0 to 3   1 to 15     Cb AC, zigzag positions
   CAT_CR_AC        7    0 to 3   1 to 15     Cr AC, zigzag positions
   ================ ==== ======== =========== ===============================

Positions are frame zigzag scan positions. A CAVLC 8x8 block, coded as four
interleaved 4x4 blocks, is written as one CAT_LUMA_8X8 block in which
coefficient ``i`` of interleaved block ``k`` is at position 4i + k. CABAC
writes 8x8 blocks directly.

An I_PCM MB has no blocks. Its 384 samples follow word 2 as 48 words, eight
samples per word, sample ``j`` of a word in bits 8j+7:8j: 256 luma samples in
raster order, then 64 Cb and 64 Cr samples, so the record is 51 words.
CAT_PCM, CAT_CHROMA_DC and CAT_NONE are used only on the RE's internal
coefficient stream.

7.7 Error and end-of-picture records
------------------------------------

An error record ends a slice that failed. ERR_MB_ADDR (50:34) is the address
of the first MB that the slice did not write, and ERR_CODE (15:0) has the
ERRF bit of the failure set. The RE conceals MBs from that address up to the
first MB of the next slice. When the record that begins the next slice fails
its checks, that MB is not known, and the error record covers the MB at
ERR_MB_ADDR alone.

The end-of-picture record holds EOP_TAG (50:47), the decode tag, EOP_MB_COUNT
(46:30), the number of MB records written for the picture, and EOP_FLAGS
(15:0), the ED's error flags for the picture.

7.8 Entropy decoder checks
--------------------------

The ED reads the bitstream buffer as an Annex B byte stream and reads no
32-byte block that holds none of the D_BS_LEN bytes that start at the bitstream
address. It decodes NAL
units of types 1 and 5 only. Other NAL units are skipped, and slices with a
nonzero redundant_pic_cnt are skipped without error. The slice header parser
checks every field and discards a slice that fails, with ERRF_SLICE_HDR unless
stated otherwise. The checks are listed below.

.. table:: Slice header checks

   ================================== ================================================
   Field                              Check
   ================================== ================================================
   nal_unit_type                      Equal to DS_NAL_TYPE
   first_mb_in_slice                  Below W*H, and above the last MB decoded
                                      (else ERRF_MB_ORDER)
   slice_type                         0 to 9, not SP or SI, I for an IDR picture
   pic_parameter_set_id               Equal to DP_PPS_ID (else ERRF_PPS_ID as well)
   frame_num                          Equal to D_FRAME_NUM
   idr_pic_id                         0 to 65,535
   pic_order_cnt_lsb                  Below 2^(DS_LOG2_POC+4). POC fields are
                                      checked and not used, the POC is D_POC
   num_ref_idx_lX_active_minus1       0 to 15
   ref_pic_list_modification          Operation 0 to 3, at most NREF+1 operations,
                                      each naming a used DPB entry of its kind
   pred_weight_table                  Denominators 0 to 7, weights and offsets
                                      -128 to 127
   dec_ref_pic_marking                Parsed and discarded, operations 0 to 6
   cabac_init_idc                     0 to 2
   slice_qp_delta                     DP_INIT_QP plus delta in 0 to 51
   disable_deblocking_filter_idc      0 to 2
   slice_alpha and beta offsets       -6 to 6
   P or B slice                       Its initial list 0 is not empty
   ================================== ================================================

The parser consumes the cabac_alignment_one_bits, so CABAC slice data starts
byte-aligned. In slice data every syntax element is range-checked (mb_type,
sub_mb_type, ref_idx against NREF, mb_qp_delta in -26 to 25, chroma mode,
coded_block_pattern, coefficient counts and levels, differences within 16
bits). A failure ends the slice with an error record and ERRF_ENTROPY, and a
read past the end of the NAL unit ends it with ERRF_OVERRUN. The MB in
progress is not written. A bitstream without any slice sets ERRF_NO_SLICE.

8 Frame-parallel decoding
=========================

8.1 Order and decode tags
-------------------------

Pictures are admitted in one global order, and each context's pictures in
descriptor order. Each admitted picture gets a 4-bit decode tag (TAG_W),
unique among pictures in flight, so at most 16 pictures are in flight. REs
start pictures in admission order. With two REs, every picture admitted
before an RE's current picture has therefore finished or is on the other RE.

8.2 Progress
------------

Each RE publishes its progress ``p``, the number of luma tile rows of its
current picture for which the raw, compressed, size header and motion writes
have all been acknowledged, as defined in the unit interfaces document
(Lobby-VDEC Unit Interfaces), section 3.5. A luma read of tile row ``r``
needs ``p > r``, a chroma read of tile row ``c`` needs ``p > 2c+1`` and a
co-located read of MB row ``y`` needs ``p > 4y+3``. Progress returns to zero
when the scheduler assigns the RE its next picture, before the buffer hold and
the invalidation of section 8.4, and not at the picture start. Otherwise a
fence resolved by the other RE during the hold would compare against the rows
of the previous picture. Progress reaches 4H when the picture ends, whatever
its result, and only after every row of its buffer has been written.

8.3 Fences
----------

Fences are resolved once, when an RE starts a picture. A used DPB entry, or
the concealment reference, whose buffer (context and slot) is the current
output of the other RE is marked fenced, provided the other RE's picture is
earlier in decode order, and the RE's fence-active flag is set if any entry is
fenced. A later picture assigned to the other RE and held there may already
own a slot that this picture still reads, and fencing on it would wait on a
picture that itself waits for this one. The flag is cleared when the other RE's picture
completes. Every other entry was written by a finished picture.

While the flag is set, every tile request on a fenced entry, hit or miss, and
every co-located read on it waits until the other RE's progress passes the
requested row (section 8.2). No stored tag is compared at fetch time, so a
fence only ever waits on the other RE's current picture, which is earlier in
decode order.

A picture that completes in the cycle in which the other RE resolves its
fences is treated as finished, and its buffer is not fenced. An RE publishes
no progress for a new picture before the fence-active flag of the other RE
that names its previous picture has been cleared.

8.4 Buffer reuse
----------------

Before an RE starts a picture, the scheduler holds it while its output buffer
is a used DPB entry or the concealment reference of the picture on the other
RE, or is that picture's own output, provided that picture is earlier in
decode order. A later picture never holds an earlier one, because two
consecutive pictures with one output buffer would otherwise hold each other. When the hold ends, the L2 invalidates
every line inside the output buffer's address range, whatever CTRL_L2_EN, and
the RE starts only after the invalidation has completed. The invalidation
makes one pass over the 64 sets of each bank at once, and a fill outstanding
into the range is dropped when it lands, so no fill can validate a line of
the range afterwards. Lookups of the other RE may stall during the
pass. In the edge build there is no L2 and no hold.

8.5 Dispatch modes
------------------

In asynchronous mode a free RE takes the next admitted picture. In
synchronous mode (CC_SYNC) a context's next two descriptors are admitted as
one unit at consecutive global positions, on two EDs, and dispatched together
to both REs. Neither RE then takes new work until both have finished. The
first picture is admitted and dispatched alone when the second descriptor is
not queued at admission, is rejected, has as output buffer a reference or the
output of the first, or would not fit in the status ring. The second then
starts the next unit. With one RE both modes behave alike.

8.6 Reference-window synchronization
------------------------------------

RWS applies to a synchronous pair when CTRL_RWS_EN, CTRL_L2_EN and the
context's CC_RWS_EN are set and neither picture lists the other's output
slot as a used DPB entry or concealment reference. The scheduler decides this
at dispatch.

For such a pair the L2 grants the RE with the smaller current MB address
first. Each RE's current MB address is that of the MB whose reference reads
it is issuing. When the two addresses differ by more than R_RWS_THRESH
(default 2 MBs), every L2 request of the RE with the larger address is
blocked. The block is lifted at once while the other RE is stalled by
anything but its own L2 grants: an empty record ring, write backpressure on
the picture or on its compressed copy, a fence on a reference read or on a
co-located read of the MV unit, or the end of its picture. A fence stall
cannot arise inside an eligible pair, but the rule covers it.

8.7 Stall bound
---------------

Every wait is on an earlier picture, or between the ED and the RE of one
picture, and every unit counts its own watchdog cycles while it can move
(section 9.3). In every cycle before picture X completes, a unit of X, of its
synchronous partner or of a picture admitted before X is therefore counting
or filling an aborted buffer. With L the value of R_WD_LIMIT and N_j the size
in MBs of picture j, picture X completes within

::

   T(X) = sum over j in S(X) of (2 * L * N_j + F_j + C)  cycles

after its admission. S(X) holds X, its partner and the pictures in flight
when X was admitted, at most 16 in all. ``2 * L * N_j`` is the ED and RE
budgets of picture j. F_j is the length of an abort of j: the wait for its
outstanding responses plus the fill, which writes at most S_j / 32 beats for
a buffer of S_j bytes (section 5.1). C is the fixed cost of a picture start:
the L2 invalidation of section 8.4 and the reference table write. The bound
assumes that the memory answers every transaction in finite time. A fence or
RWS wait of X ends within T(X).

8.8 Protocol models
-------------------

The progress, fence, hold, invalidation and RWS protocol and the L2 bank
pipeline are model-checked in Murphi by ``make model`` (outside CI). The
message model (``dv/murphi/lv_fp.m``) has two REs, three pictures in decode
order with nondeterministic output slots and reference sets over three slots,
two tile rows per picture, asynchronous and synchronous dispatch, RWS with a
threshold of zero rows, one record-ring stall and one watchdog abort per
picture, write acceptance and write responses as separate steps, and an L2
that fills on a miss and drops a buffer's lines on invalidation. It checks one
writer per buffer, no write into a buffer that the partner reads, fences that
wait only on earlier pictures, progress that never passes acknowledged rows,
that every reference read returns the picture named at admission, and
deadlock. It leaves out the entropy decoders and rings, rejection, flush,
more than two rows and contexts. With four pictures it was run once, 42
million states without error.

The pipeline model (``dv/murphi/lv_l2pipe.m``) is one set of one way with two
line addresses and two sectors, two miss entries and two requests from each of
two REs, cycle by cycle through the tag read, compare and tag write stages,
with fills that take the one-port tag RAM only when the write stage leaves it
free and invalidations of lines that no request touches. It checks that a hit
returns current data, that no two misses are outstanding for one sector, that
a pending line is never evicted, that every request is answered exactly once,
and deadlock.

The models found the faults below, each now a rule of this section and a
listed test.

.. table:: Model findings

   ==================================================== ============================
   Counterexample                                       Rule
   ==================================================== ============================
   Two consecutive pictures with one output slot, on    8.4: a later picture never
   the two REs, each held for the other (deadlock).      holds an earlier one.
   P1 reads slot 0; P2, held on the other RE, writes    8.3: fences name only an
   slot 0. P1 fenced on P2 while P2 waits for P1.       earlier picture.
   P2 fenced on P1 during P1's hold read P0's rows      8.2: progress returns to
   through the progress P0 left behind.                 zero at assignment.
   Two back-to-back misses to one line without the      Compare sees the tag write
   write-to-compare bypass issued the line twice.       of the previous compare.
   ==================================================== ============================

9 Errors, concealment and watchdog
==================================

9.1 Error handling
------------------

No input makes the block hang, write outside a buffer or carry bad data into
a later picture without an error flag. Reads stay inside the picture's own
descriptor, bitstream, record ring and reference buffers: reference
coordinates are clamped to the picture before a tile address is formed, which
also provides the edge padding, so any vector, however wild, reads inside the
reference buffer. The table below gives the action for
each condition.

.. table:: Error handling

   ================================== ================= ======================================
   Condition                          Detected by       Action
   ================================== ================= ======================================
   Descriptor check fails             Scheduler         Rejected, section 4.3
   Slice header field fails           ED                Slice discarded, its MBs concealed
   Slice data fails or overruns       ED                Error record, rest of slice concealed
   MB record over REC_MAX_MB_WORDS    ED                Rest of slice concealed, ERRF_RING_LEN
   Record check fails                 RE                Records skipped to the next slice,
                                                        MBs concealed, ERRF_RECORD
   Error on a descriptor read         Scheduler         REJ_AXI, GERR_DESC_AXI
   Error on a status write            Scheduler         GERR_STATUS_AXI, RC_STAT_WR advances
   Error on a bitstream read          ED                Zero data, ERRF_AXI
   Error on a record write            ED                ERRF_AXI, the RE's record checks see
                                                        the damage
   Error on a record read             RE                Zero data, rest of picture concealed,
                                                        ERRF_AXI
   Error on a co-located read         RE                Zero motion used, ERRF_AXI
   Co-located picture absent          RE                Not read; its MBs count as intra
                                                        (zero motion), ERRF_COLOCATED
   Co-located picture in error        RE                Read as written, ERRF_REF_ERROR
   Co-located reference not in list 0 RE                refIdxL0 = 0, ERRF_COLOCATED
   Error on a reference read          RE or L2          Zero data, not allocated, ERRF_AXI
   Error on a pixel or motion write   RE                ERRF_AXI, progress still published
   Bad compressed size header         Decompressor      Mid-gray tile, ERRF_DECOMP
   Write address outside the buffer   Write-back        Write dropped, ERRF_WR_BOUNDS
   Watchdog expiry                    ED or RE          Section 9.4
   ================================== ================= ======================================

The RE checks every record: a known type, the length of its type (for an MB
record the length its fields imply), the decode tag of picture and
end-of-picture records, MB addresses increasing and below W*H, reference
indices within NREF, list entries below D_NUM_DPB and naming used entries,
and an MB count equal to EOP_MB_COUNT. MBs that no valid MB record covers are
concealed, and those not covered by an error record either set
ERRF_MISSING_MB. An error record covers only when it follows a valid picture
record, is one word long and its ERR_MB_ADDR lies between the next expected MB
and W*H. When the picture record fails, every MB of the picture is concealed.
A header whose length lies outside the range of its type, or whose type has
no body, is skipped as one word, and an end-of-picture word ends the picture
even when it fails its checks.

Direct prediction in a B slice reads the motion records of RefPicList1[0],
the co-located picture. When that DPB entry names no buffer, its records are
not read: every co-located MB counts as intra, so spatial direct never
applies the colZeroFlag rule and temporal direct uses refIdxL0 = 0 with zero
vectors, and the picture reports ERRF_COLOCATED once a direct MB uses it. A
co-located picture that carries the error flag (concealed, timed out, or the
output of a rejected descriptor) is read as written, whether its flag is
known at the start or only later: its concealed MBs have all-zero records
and count as intra, and the picture reports ERRF_REF_ERROR as for any
reference. When temporal direct finds no list 0
entry whose picture has the POC and long-term flag of a co-located block's
reference, it uses refIdxL0 = 0 for that 8x8 quadrant and reports
ERRF_COLOCATED. Decoding goes on in every case, and the MBs count as
decoded.

9.2 Concealment
---------------

A concealed MB copies the co-located MB of the descriptor's concealment
reference with a zero vector through the inter path. When DC_REF is DC_NONE,
it is predicted intra 16x16 DC with no residual. Concealed MBs write zero
motion as intra MBs do, carry QP 26 and have deblocking disabled on their
own edges (disable_deblocking_filter_idc 1), so a neighbour that filters a
shared edge averages its own QP with 26. A concealed MB is predicted from no
neighbour, so DC_NONE fills it with 128. For the boundary strength of a shared
edge it counts as intra when DC_REF is DC_NONE, and otherwise as an inter MB
without coefficients that uses DC_REF with a zero vector. The concealment
reference is fenced like any other DPB entry. Every MB of a picture is decoded or concealed, so progress
always reaches the end of the picture.

9.3 Watchdog
------------

Each unit of a picture has a budget of R_WD_LIMIT times the picture size in
MBs. The ED counts every cycle from its start until its end-of-picture record
is written, except cycles in which it has a record word to write and the ring
is full. The RE counts every cycle from its start until the picture completes,
except cycles in which it waits for records of its picture, waits on a fence
or is blocked by RWS. A record wait is counted once the picture's ED is idle
or has reported its end, because no record can follow then. Waits for memory
are counted. The counted cycles are reported in status words 4 and 5.

The reset value of R_WD_LIMIT, 8,192 cycles per MB, is chosen so that a
conforming stream does not time out. The ED is the slower unit, and its cost
is set by the CABAC bins. The standard limits the bins of a picture to 32/3
times its VCL NAL bytes plus RawMbBits / 32 per MB, and the macroblock layer
to 128 + RawMbBits bits per MB, with RawMbBits = 3,072 for 8-bit 4:2:0. The
macroblock layer is therefore at most 400 bytes per MB, and at most 600 with
emulation prevention bytes (at most one in three bytes). The bin limit is then
32/3 * 600 + 96 = 6,496 bins per MB. At the ED's specified 0.9 bins per cycle
that is 7,218 cycles, which leaves 974 cycles per MB for the ED's slice
header parsing and record writes. Slice header bytes also raise the bin limit, so the
rule holds for pictures whose slice headers add at most 65 bytes per MB on
average. Streams of very short slices with large headers need a higher limit.

.. table:: ED cycles per MB of I pictures at the reset limit (make test-top_wd_low_qp)

   ========== ========= ==================
   Case       Coder     ED cycles per MB
   ========== ========= ==================
   iqp1       CABAC     6,360
   iqp5       CABAC     6,042
   iqp10      CABAC     4,809
   iqp1_cavlc CAVLC     537
   ========== ========= ==================

9.4 Abort
---------

An ED whose budget runs out stops parsing, writes its end-of-picture record
with ERRF_WD_ED and stops. Its RE conceals the MBs not covered.

An RE whose budget runs out stops issuing reads and waits for every
outstanding AXI response, its writes included. Its write-back unit then writes
every tile, segment, size header and motion record of the picture not yet
written, with an intra fill of value 128: raw tiles of 128, compressed tiles
stored raw with zero headers, and intra motion records. No byte written before
the fill is written again. Only then does the RE publish full progress and
report RESULT_TIMEOUT with ERRF_WD_RE. Tiles written before the fill hold
their decoded samples, which may lack the filtering of edges shared with MBs
that the abort left undecoded. The compressed copy is written in segments of
four tiles (section 6.2), so a tile whose raw copy was written before the fill
gets a compressed copy of 128 when its segment was not complete. An MB is
filled when the fill writes any of its raw or compressed tiles. Filled MBs
count as concealed, and the other MBs count as before the abort. No abort
drops an AXI transaction in flight.

After an RE abort, the record reader goes on reading and discarding the
picture's records up to and including its end-of-picture record, publishing
its read position, before the RE takes another picture.

A read error can destroy the end-of-picture record. After a record read error
the reader ends the picture at the first word that looks like the next
picture's record (type REC_PIC, length 46, 32-byte aligned, another tag), or
when the picture's ED is idle or has reported its end and every acknowledged
word has been read. The same exhaustion ends the discarding after an abort.
The rest of the picture is concealed with ERRF_AXI and ERRF_RECORD. The ED can always
finish, because its own budget bounds it and the discarding frees its ring.

10 Performance targets
======================

The targets below are the requirements' figures. Lobby-VDEC Performance,
section 2, gives the measured figures, and the Lobby-VDEC Test Plan, section 8,
the tests that measure them.

.. list-table:: Performance targets
   :header-rows: 1
   :widths: 55 45

   * - Target
     - Condition
   * - Each engine averages at most 96 cycles per MB
     - IBBP High Profile streams, 200-cycle read latency, 80% ready
   * - Two engines reach 1.8 times one engine
     - The same streams and memory
   * - Each CABAC engine decodes at least 0.9 bins per cycle
     - I-slice streams at QP 18
   * - Reference read bytes per pixel fall at least 25%
     - L2 and recompression on, compared with both bypassed
   * - Every picture returns a status, and at least 99% of pictures from the next intact IDR match ffmpeg, with the misses listed
     - 2,000 seeded corruptions

The 96-cycle design point leaves margin against the 109 cycles per MB that
each of two engines may spend at 7,680 by 4,320 and 60 frames/s (7.78 M MBs/s
at 425 MHz). Cycles per MB are R_PERF_RE_BUSY divided by R_PERF_MBS.
Reference bytes per pixel are R_PERF_REF_BYTES divided by 256 times
R_PERF_MBS. Bins per cycle are R_PERF_BINS divided by the ED cycles of the
status entries.
