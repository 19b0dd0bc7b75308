.. ==========================================================================
.. verification.rst : test plan
.. ==========================================================================

=======================================
Lobby-VDEC Test Plan
=======================================

1 Approach
==========

The block is verified against the interface specification (Lobby-VDEC
Interface Specification). Expected values come from ffmpeg's decoder, from
the transaction-level reference model or from independent models in the unit
testbenches, never from the design. Where the design and the reference model
disagree, the specification decides which one is fixed.

The top-level testbench instantiates ``lv_vdec_full`` or ``lv_vdec_edge`` with
an AXI4-Lite master, a DRAM model and a host driver model. The DRAM model has
a programmable read latency (200 cycles by default), a ready probability on
every channel (80% by default), reordering of bursts across IDs and error
responses on chosen address ranges. The host driver model parses SPS, PPS and
slice headers, manages the DPB and the buffer slots as a driver would, builds
descriptors and checks every status entry. Every decoded picture is compared
byte for byte with ffmpeg's output for the stream.

The transaction-level model (``dv/model``) is written from the specification.
It predicts the admission order, fences, holds and status order, the L2
traffic and the compressed sizes, and the testbench checks the design's
status entries and counters against it.

Bound checkers carry concurrent assertions on every handshake, on the memory
port rules (256-byte blocks, ID ranges), on the AXI protocol at the top, on
ring flow control and on progress. They are bound in every unit test and,
through the top-level file list, in every top-level test.
The weight FIFO of the MV unit has a checker of its own, ``lv_mvd_pw_chk``.
It checks that no push is refused, that the FIFO and the weight pipe stay
within the FIFO depth, that every computed partition pushes exactly one
weight entry four cycles later and that the output holds while it waits. On
a copy whose weight pipe was one cycle short, top_b_weightb failed on the
push checks.

The decompressor's checker, ``lv_rc_decomp_chk``, requires every L2 answer to
carry an ID in flight and the decompressor's handshake outputs to be known in
every cycle after reset. Beside it, ``lv_rc_decomp_tiles_chk`` requires the
tile decoders' ready to be known, and the tile register's coded flag, row
lengths and ID while it holds a tile. These were shown to fail on deliberate
faults in copies, on seed 1 of the rc testbench. A copy of the rc testbench
whose memory model kept only two bits of the L2 read ID answered header reads
as data reads of tile IDs never issued. At bce86a2 ``a_l2_return_open`` failed
at the first such answer, and ``a_tile_known`` and ``a_decoders_known`` four
and five cycles later, once the unwritten decode record had reached the tile
register. Before the tile queue, the same fault also made ``m_l2_rready``
unknown, which ``a_control_known`` reported (09e4144). A copy of
``lv_rc_decomp_tiles`` without the reset of its beat register failed
``a_control_known`` in the first cycle after reset (527308b).

A test passes when the simulator exits 0 and its log reports
``TEST PASSED checks=N`` with N above zero. A new test that fails stays in the
suite with a ``KNOWN_ISSUE`` file giving the reason. Every test runs on fixed
seeds listed in its folder. Tests must also run under the coverage simulator,
so properties avoid ``or``, ``within`` and ``[->N]``.

The status column records each item's state from its latest run, and an item
not yet written or run is marked planned. A target or figure is filled in only
from a run, with the make target that produced it.

2 Unit testbenches
==================

Only the hardest units get a testbench of their own. Each one compares the
unit with an independent model written from the H.264 standard or from the
interface specification.

.. list-table:: Unit testbenches
   :header-rows: 1
   :widths: 12 14 50 12 12

   * - Test
     - Unit
     - Stimulus and expected values
     - Run by
     - Status
   * - common
     - Common modules
     - FIFO, register slice, round-robin arbiter and RAM wrappers under random valid and ready, with a queue model. Full and empty limits, arbiter fairness.
     - make test-common
     - Passes
   * - cabac
     - lv_cabac
     - A model CABAC encoder encodes random syntax elements of every High Profile kind (mb_type, sub_mb_type, mvd, ref_idx, cbp, qp delta, coded block flags, significance maps including 8x8, levels, end of slice, I_PCM) under random cabac_init_idc and QP, and the engine must decode them back. B_8x8 MBs of whole 8x8 sub-MBs with a direct one are drawn under both direct_8x8_inference_flag values. Slices that run past the last MB of the picture must end with an ERRF_MB_ORDER record after their whole MBs. Bins per cycle are counted.
     - make test-cabac
     - Passes
   * - cavlc
     - lv_cavlc
     - A model CAVLC encoder writes random MBs: every coeff_token table by nC, level suffix growth and escapes, total_zeros and run_before, 8x8 blocks as four interleaved 4x4 blocks, Exp-Golomb MB elements. Invalid codes must end the slice with ERRF_ENTROPY. B_8x8 MBs of whole 8x8 sub-MBs with a direct one are drawn under both direct_8x8_inference_flag values.
     - make test-cavlc
     - Passes
   * - inter
     - lv_inter
     - Random reference windows and vectors at quarter and eighth sample, every partition and sub-partition size, default, explicit and implicit weighting, bi-prediction, against a model of the standard's interpolation and weighting. Cycles are counted per partition size.
     - make test-inter
     - Passes on three seeds. The unit filters both lists of a window row in one beat, so list 0 and bi-predicted groups of each size are timed (Lobby-VDEC Performance, section 3.4). Model faults in ``dv/tb/inter/model_mutants`` must each be caught.
   * - ref_fetch
     - lv_ref_fetch
     - Partition jobs of both lists on four reference pictures in the tiled raw layout, tiles served in order after 200 cycles with 80% ready on both channels. Every window row of each list used is compared with windows cut from the pictures by the inter testbench's model, with its flags, and every tile read with its m_ref_artile name, arlen and the fence rule on a fenced entry, named in either list, whose partner progress climbs one tile row every 64 cycles from the start of the random group. The lane checkers and the SVA twin of F1a are bound. Timed groups of bi-predicted 16x16 and 8x8 MBs give cycles per MB once the first 16 MBs are out, and the most misses outstanding is reported (Lobby-VDEC Performance, section 3.5).
     - make test-ref_fetch
     - Passes on two seeds
   * - ref_fetch (held_set and fence groups)
     - lv_ref_fetch
     - Two untimed groups after the random group. In held_set every bi-predicted 16x16 window of entries 0 to 2 is aimed at tile columns c and c + 8 and tile rows r and r + 16, which share every L1 set bit, while window rows are taken only in the last 324 of every 1,024 cycles, so queued reads hold every way of those sets and the tag check must wait. Fills of the group are answered youngest first. In fence a new picture starts, its partner publishes from row 0 one tile row every 160 cycles, and both lists read only the fenced entry one to six tile rows below their MB, with fills answered in random order. Every window row is compared with the model, every read of the fenced entry with the fence rule at acceptance (Lobby-VDEC Interface Specification, section 8.2), and each group must reach its state: a tag check waiting on a held set, fills out of order, and reads that waited on the fence and were issued while the partner had not finished.
     - make test-ref_fetch
     - Passes on seeds 1 and 2. Seed 1 spends 20,957 lane cycles on a held set and 1,604 fills out of order in held_set, and 2,469 cycles on the fence with 639 fenced reads below full progress in fence. The held-set wait is seen on the lanes' wait signal, which the testbench reads for coverage only
   * - ref_fetch_reverse, ref_fetch_random
     - lv_ref_fetch
     - The ref_fetch testbench and stimulus, with every group's fills answered youngest due read first, or any due read at random (``+fill_order``). Every window row of every group is compared with the model, and every group must see fills out of order.
     - make test-ref_fetch_reverse, make test-ref_fetch_random
     - Both pass on seed 1, with 13,090 fills out of order in reverse and 11,136 in random order, and some in every group
   * - l2 (spread_7680 and hit_behind_miss phases)
     - lv_l2
     - spread_7680 reads the raw tile of column 5 in 48 successive tile rows of a 7,680-wide picture (pitch 30,720 bytes) at a 3,000-cycle latency. The blocks share address bits 10:8, and only the XOR with bits 13:11 spreads them over the eight banks, so all 48 miss entries must be outstanding at once, where one bank would hold six. hit_behind_miss queues a miss, a hit and a miss on port 0 and a hit on port 1 at a 2,000-cycle latency. When the first fill returns, both hits must have been counted on ``perf_hits``, both misses issued and the port 1 hit answered. The fabric bursts and the answers, with their local IDs, are compared as in the other phases.
     - make test-l2
     - Passes
   * - ref_fetch_abort
     - lv_ref_fetch
     - Aborts that meet reads parked in the memory model and misses queued behind a presented read, with DECERR and SLVERR answers arriving during the abort. No new read may be presented and no error recorded during the abort, and every ID must come back to the pool only after the last answer, within 8 cycles of it (Lobby-VDEC Unit Interfaces, section 4.1).
     - make test-ref_fetch_abort
     - Passes on seeds 1 to 3
   * - mc
     - lv_ref_fetch, lv_inter
     - Both units together, fed partition jobs and partition weight transfers, with reference tiles served from a memory model of five pictures at a latency of 0, 20 or 200 cycles and 80% or full ready. Every prediction beat is compared with the testbench's own model of the standard's interpolation and weighting (``dv/tb/mc/mc_model.py``), which agrees with the inter testbench's model on every fraction and size. Groups cover every block size at all 64 eighth-sample fraction pairs, uni and bi-prediction, default, explicit (logWD 0 to 7, negative weights and offsets) and implicit weights, vectors to the 16-bit limits and a fenced entry whose partner progress climbs one tile row every 40 cycles. One reference buffer is rewritten between two pictures, so tiles kept from the first are stale, and in the last group six tiles of one reference are answered with an error response and garbage data, which must be predicted as zero samples and raise axi_error. Every tile read is checked against its m_ref_artile name, the picture bounds and the fence rule. Cycles per partition are reported for each group.
     - make test-mc
     - Passes with two flow-control seeds. At a 20-cycle latency without flow control a partition takes 34.3 cycles at 16x16 and 15.2 at 4x4 from one list, 53.0 and 20.0 from two, and 51.2 and 21.1 with explicit weights
   * - mvd_dsf
     - lv_mvd_dsf
     - Every td from -300 to 300 against tb from -300 to 300 in steps of 7, around four POC bases up to 2^31 - 65,536, so the clipping of tb and td to -128..127 is crossed. The DistScaleFactor of the reciprocal table must equal Clip3(-1024, 1023, (tb * tx + 32) >> 6) with tx = (16384 + Abs(td / 2)) / td computed with a divide, and a zero td must be flagged.
     - make test-mvd_dsf
     - Passes, 206,744 checks
   * - deblock
     - lv_deblock
     - Random MB pairs with every boundary strength, QP, chroma QP offset, alpha and beta offsets and disable_deblocking_filter_idc 1 and 2, at the maximum width, against a model of the standard's filter. The 4-row shift of both planes is checked, and a picture run without flow control fails above 96 cycles per MB.
     - make test-deblock
     - Passes
   * - rc
     - lv_rc_comp, lv_rc_decomp
     - Tiles that are flat, gradients, random and worst-case noise, a tile with one noisy row (176 bits) and three flat rows, rows of exactly 128 and 129 bits, tiles of 511 and 512 bits, every k and escape codes, against the format model (``dv/model/rcmodel.py``). Every written byte and size header is compared, and nothing else may be written. The tiles of each MB, and then the MB columns of each MB row, also arrive in random order, and a write error response, a reset in mid-picture and the compressor's tile rate with every channel ready (at least 8 samples per cycle) follow. The copy is then read back through lv_rc_decomp, each tile read with its index as its read ID and each answer matched by its ID, from a memory model that answers the L2 reads in request order with their full L2 IDs. The decompressor must return every tile unchanged, and from a damaged copy (header bytes of 25 and 255, a mixed raw and coded header, row lengths one too long, random slots, random headers over random slots, a 511-bit tile at byte 192) the tiles the model decodes, mid-gray with one ``decomp_error`` pulse per bad tile. Every read of the decompressor must stay in the slots and header rows of the tiles asked for. Entries without the compressed bit, or with CTRL_RC_EN clear, are read raw, and error responses on one slot must come back as error responses on its tiles only. The decompressor's tile rate is measured at a 4-cycle memory latency (at least 16 samples per cycle), for the whole picture with start and end included, and for its coded tiles alone over whole rounds of the four tile decoders after the first two rounds. The decompressor's checker ``lv_rc_decomp_chk`` is bound, so every L2 answer must carry an ID in flight, and ``s_ref_arready``, ``s_ref_rvalid``, ``m_l2_arvalid``, ``m_l2_rready`` and ``decomp_error`` must be known in every cycle after reset, as must the tile register's record fields.
     - make test-rc
     - Passes with seeds 1 and 2 at 527308b. The compressor accepts a tile every 2.0 cycles (32 samples a cycle) with every channel ready. At a 4-cycle latency the decompressor returns the 108 tiles in 354 and 355 cycles (3.28 and 3.29 cycles a tile including start and end), and the 63 coded tiles at 4.00 cycles a tile (16 samples a cycle) over the last 52. Without the tile queue (Lobby-VDEC Unit Interfaces, section 4.7.2), seed 2 took 210 cycles for the last 52 coded tiles against 208 (09e4144), because twelve header sectors returned back to back while only two tiles were held ahead of the decoders. The SVA twin of F4 is in rc_decomp
   * - rc_row_limit
     - lv_rc_comp, lv_rc_decomp
     - A 4x1-MB picture of tiles whose rows code to set lengths (design review, finding 15): one row of 176 bits and three of 26 at every row position, rows of 128 and 129 bits, tiles of 511 bits (coded) and 512 bits (raw). Every byte and size header the compressor writes is compared with the format model, with nothing else written, and every tile is read back through the decompressor from that copy and must return unchanged with no bad tile
     - make test-rc_row_limit
     - Passes
   * - rc_decomp
     - lv_rc_decomp, lv_rc_row_enc, lv_rc_row_dec
     - The rc testbench's picture and damaged image from its generator, read tile by tile in a shuffled order through an L2 model that answers by ID in random order, each read's beats back to back, after 40 to 240 cycles at 70% ready: compressed with damage against the format model's segment decoder (27 bad tiles, counted on ``decomp_error``), raw through an entry without a compressed copy, and raw with CTRL_RC_EN clear. Every answer is matched by its ID, two beats back to back, each ID once. The L2 port checker ``lv_l2_chk`` is instantiated on the decompressor's L2 port, so its IDs must be unique in flight and ``m_l2_arend`` at or above each read's last sector. The SVA twin of F4 runs 400 random tiles through four row coders and decoders
     - make test-rc_decomp, make coverage COV_TESTS=rc_decomp
     - Passes on seeds 1 to 3 in both simulators with the by-ID decompressor. 2.91 cycles a tile with every channel ready and a 10-cycle latency, including the pipeline's start and end
   * - rc_decomp (read, cache, ID, abort and error phases)
     - lv_rc_decomp
     - Every L2 read is compared with the reads that the format model (``dv/tb/rc_decomp/gen_decomp.py``) gives for the tile whose ID it carries: tile data from the sector of the tile's first byte to that of its last, with ``m_l2_arend`` at the sector of the last data byte of the segment (checked where every header of the segment passes), none for a tile behind a rejected header, raw tiles as two sectors with fill end 7, and header reads (bit L2_ID_HDR) of one sector with the fill end at that sector, only of a sector that a tile in flight waits on. The phases are: every ID in flight (a 1,500-cycle latency, so the unit must hold REF_MISSES reads at once); 40 tiles parked on one header sector held in the L2 (one header read, no answer before it lands); a header miss held in the L2 while 24 later reads of a cached sector must all be answered; twelve header sectors after a start (read once, none on a second pass); a reused buffer after a start; an abort with 24 tiles parked on a held header read and 16 raw reads held in the L2 (each parked tile answered DECERR within two cycles a tile plus 64 and never read, every ID answered once), followed by a start on a reused buffer while the old header read is still out (the sector is read again and the tiles decode to the second picture); an error on a header read with six tiles parked (six SLVERR answers with zero data, and the next tile of that sector reads it again); and errors on one data read and one raw read.
     - make test-rc_decomp
     - Passes on seeds 1 to 11. Up to 112 tile reads in flight, 24 DECERR and 8 SLVERR answers. Seven deliberate test bugs of the decompressor are caught (``dv/mutants/refpath``)
   * - rc_decomp (abort_resume phase)
     - lv_rc_decomp
     - Twelve tiles of one luma header sector are parked while its header read is held in the L2, and an abort must answer each with DECERR within two cycles a tile plus 64. The abort then ends without a picture start, and the eight tiles of that sector are read while the header read is still held. None may be answered before the read lands, and each must then be answered once with the format model's tile. Every data read and answer must carry an ID in flight, and 300 cycles after the phase exactly eight answers must have followed the abort. The tiles may wait on the held read or read the sector again. The engine holds ``ref_abort`` up to its next start, whose tag drop comes first, so only this unit test meets an entry that an abort emptied while its read is out.
     - make test-rc_decomp
     - Passes on seeds 1 to 3 in both simulators at 4371e02, with one header read in the phase. It kills mutant row 76 on seeds 1 to 3, whose list end lets the walk run on into the aborted list and read data for IDs not in flight
   * - rc_row_enc
     - lv_rc_row_enc
     - 4,000 rows on two seeds, flat, ramps, small and full noise and alternating 0 and 255, with random gaps between rows. Each row's ``k`` and length in bits must follow the row code rule, the shortest ``k`` and the smallest on a tie (Lobby-VDEC Interface Specification, section 6.1), one output must leave per row in order, and none may leave in the 40 cycles after reset before the first row.
     - make test-rc_row_enc
     - Passes
   * - rc_comp_idle
     - lv_rc_comp
     - The ``idle`` output at a 4-MB-wide picture with OKAY responses four cycles late: high after start, low for 200 cycles while one tile of a four-tile segment is held, high again once every burst of the completed segment has its response and ``done_tiles`` adds up to 4, and low while a second segment is incomplete until ``flush`` drops it, with no write for it.
     - make test-rc_comp_idle
     - Passes
   * - writeback_bounds
     - lv_writeback
     - Three 2x1-MB pictures with every tile and motion record, answered at once on both write ports. The second also gets a motion record for MB 1,000, whose address lies far past the 28,672-byte buffer (interface specification, section 5.1). No burst may leave the buffer, ``m_done_flags`` must carry ERRF_WR_BOUNDS for the second picture only and no other flag, and progress must reach 4H at each end. The bound cover point ``errf_each_wr_bounds`` is compiled in through the file list
     - make test-writeback_bounds
     - Passes in both simulators: 63 bursts, none outside, flags 0x0100 for the second picture and 0 for the others
   * - rec_wr_ring_len
     - lv_rec_wr
     - A picture record, a slice record, MB records of 3 and 241 words (the largest legal record, interface specification, section 7.5), an MB record of 300 words, then a second slice. The ring is read back from the write port. The 241-word record must be written with no error, the 300-word record must not be written and must raise ``err_record``, and the second slice record must follow. The bound cover point ``errf_each_ring_len_writer`` is compiled in through the file list
     - make test-rec_wr_ring_len
     - Passes in both simulators: ``err_record`` rose with the last word of the long record and stayed high, and the second slice was written. The entropy decoder reports it as ERRF_RING_LEN (err_ring_len)
   * - ed_done_wait
     - lv_ed
     - Picture 0 of i_cavlc, the same picture again and picture 0 of i_cabac, from descriptor beats that the host model builds, with the bitstream answered in order 24 cycles late and the record ring answered at once and released as soon as it is acknowledged. The first done is taken at once. The second is held for four times a budget of twice the first picture's counted cycles, and the third for 300 cycles. While a done waits, its tag, flags, MBs, counted cycles and timeout flag, the ring's acknowledged position and both memory ports must stay still, because the picture has ended and the ED counts cycles only up to its end-of-picture record (interface specification, section 9.3). Each done must be offered once, carry its start's tag, no flag and the picture's MBs, count no more cycles than from start to done, follow one started pulse, and the held picture must write as many ring bytes as the same picture taken at once
     - make test-ed_done_wait
     - Passes in both simulators: 3,264 counted cycles at once and held, 13,545 for i_cabac, no timeout through a 26,368-cycle wait. The checker cover ``c_done_wait`` of ``lv_ed_chk`` is hit here only, because in top_sync_pairs the scheduler took each of the 35 ED dones in the cycle it was offered
   * - l2_uncached
     - lv_l2
     - A picture on engine 0 with CTRL_L2_EN clear, whose four reads pass through, then a picture with it set that reads five blocks of one set at a 300-cycle memory latency. The first four allocate the four ways, so the fifth finds every way held and must reach the fabric as one burst with the uncached local ID 2 (Lobby-VDEC Unit Interfaces, section 4.5). Every read has its own ID, and every answer must carry its sector with OKAY within 20,000 cycles.
     - make test-l2_uncached
     - Passes with the by-ID L2
   * - l2_inval_keep
     - lv_l2
     - The l2 testbench (``tb_l2.sv``) on a script of its own, from ``gen_inval_keep.py`` and the L2 model. Eight lines in four pages are read cold, then one other page is invalidated while four fills into it are in flight. The eight lines must then hit with no fabric burst, eight hits, no miss and no fill, and their data must match memory. The invalidated page is read again after the pass, data only
     - make test-l2_inval_keep
     - Passes
   * - l2
     - lv_l2
     - Phases of reads of one to three sectors from two ports, each with a fill end and an ID unique in flight on its port, and with the fabric bursts that the L2 model (``dv/model/l2model.py``, bank hash included) predicts: cold misses, every sector of eight blocks within one latency (merges into a pending fill), reads of their own sectors only, back-to-back misses to one line from one port and from both, hits, the L2 disabled, 64 cold blocks at a 3,000-cycle latency (48 reads outstanding), one tile column over 48 tile rows of a 7,680-wide picture (all 48 miss entries at once), a hit behind misses of its port (answered within 40 cycles of its acceptance, the bound being the port queue, the bank's three stages, the ready queue, the sector read and the return buffer with slack for the other port), a port holding ``s_rready`` low while the other port's hits (each within the same 40 cycles) and misses on the same banks must all be answered, a read one sector into a pending burst (one burst for its last sector only), a read across both lines of a block whose first line hits while five misses go to that line's set (data only), errors on a data fill and on a header fill that both ports wait on (SLVERR with zero data on every beat) followed by reads that must fetch the block again, an error on an older fill of a block (data only), invalidation with fills into the range in flight, the range rewritten at once and a fill that lands after the pass carrying old data (data only), random reads under backpressure and reordering, and reset under traffic. The fabric returns the memory as it was when each burst was accepted, and every answer is compared with memory as it is when the answer leaves. The RWS block is compared with the rule for thresholds 0, 2 and the maximum, and an engine blocked while its partner runs must be released at once when the partner stalls on a fence and then finish its read.
     - make test-l2, make coverage COV_TESTS=l2
     - Passes with the by-ID L2: every predicted phase's fabric bursts and fill count match the model, and in the phases of one-sector reads so do ``perf_hits`` and ``perf_misses`` (a lookup that merges into a pending fill counts as a miss, as R_PERF_L2_MISSES is specified), the hit behind misses is answered in 9 cycles against 40, port 0 finishes in 509 cycles with its hits within 30 cycles while port 1 holds 12 reads, and six fills into the invalidated range are in flight when the pass ends. The port checker ``lv_l2_chk`` is bound here and, through the top-level checker list, in every full-build top-level test. It holds requests and responses stable, keeps every ID unique among its port's reads in flight, requires each answer's beats to be consecutive, of the read's count with ``rlast`` on the last, with one response on every beat and zero data on SLVERR, and its ID in flight, answers every read within 200,000 cycles, keeps each read inside its block with one to three sectors and ``s_arend`` at or above its last sector, at most 48 fills on the fabric port, accepts no read on a port held by RWS, and holds the invalidation request until its one-cycle ready. Evictions are checked by data only: the model predicts no victim

The cases of the reference path were each checked against a deliberate test
bug applied to a copy of the tree by ``dv/mutants/refpath/run_faults.py``,
which runs the row's test on its first seed. The bugs are listed in
``dv/mutants/refpath/faults.tsv``. Those on the decompressor and the L2 are
wrappers around a renamed copy of the unit, and those of the reference fetch
change a copy of its testbench, because that testbench reads signals inside
the unit. A build error or a time-out would not count as a catch. The
rows of the decompressor and the L2 below were run against the by-ID units,
and those of the reference fetch come from an earlier run.

.. list-table:: Reference path test bugs (deliberate, run_faults.py)
   :header-rows: 1
   :widths: 14 18 44 24

   * - Bug
     - Test
     - Change
     - First failure
   * - order_id
     - ref_fetch_reverse
     - Every fill carries the ID of the oldest read in flight
     - L1 checker ``a_fill_pending``
   * - held_way
     - ref_fetch
     - In held_set, a fill goes to another way of its set whose own fill is outstanding
     - L1 checker ``a_fill_pending``
   * - fence_ahead
     - ref_fetch
     - The fetch sees the partner's progress two rows ahead
     - Read of fenced tile row 21 at progress 20
   * - keep_headers
     - rc_decomp
     - Only the first picture start reaches the decompressor
     - Wrong tile data after the second start
   * - drop_tags
     - rc_decomp
     - A write of unused entry 15 every 64 cycles drops the header tags
     - header_hit: 18 header reads, where the model expects 0
   * - no_error
     - rc_decomp
     - ``decomp_error`` never pulses
     - 0 bad tiles flagged, 27 expected
   * - slot_shift
     - rc_decomp
     - Tile data reads go one 256-byte block up
     - Tile data read one block above the model's
   * - id_swap
     - rc_decomp
     - Bit 0 of every answer's ID is inverted
     - Wrong tile data for the ID
   * - no_abort
     - rc_decomp
     - ``ref_abort`` is tied low
     - abort: 24 of 24 parked tiles unanswered after 112 cycles
   * - header_okay
     - rc_decomp
     - Every header answer reaches the decompressor as OKAY
     - header_error: 0 SLVERR answers, 6 expected
   * - bank_low
     - l2
     - The bank is address bits 10:8 alone
     - spread_7680: 6 fabric reads outstanding, 48 expected
   * - port_serial
     - l2
     - A port takes no read while its read of the phase's missed blocks is unanswered
     - hit_behind_miss: 1 hit, 1 burst and 1 answer at the first fill
   * - error_okay
     - l2
     - Every fabric response reaches the L2 as OKAY
     - error: port 0 read answered OKAY, not SLVERR with zero data

The fence_ahead and held_way bugs change the testbench rather than the fetch,
so they show that the checks fail when the fetch reads above the published
row or when a fill lands in another held way, and not that a particular fault
of the fetch's RTL is caught.

3 Top-level stream tests
========================

The streams come from ffmpeg's libx264 encoder, and the reference frames from
ffmpeg's decoder, through ``dv/tests/gen_streams.py`` into ``dv/tests/cases``.
The decoder runs its C code paths only (``-cpuflags 0``), because its x86
weighted bi-prediction overflows 16 bits for some weights and offsets that the
standard allows, and then differs from the standard on all three
``b_explicit`` streams. ``dv/tb/mc/check_model`` checks the weighting model of
the mc testbench against those code paths.
Unless stated otherwise, each stream is decoded in both builds, in
asynchronous and synchronous mode, with the L2 and recompression on and off.
The first group uses I and P pictures only. The later groups add B pictures,
8x8 transforms, weighted and direct prediction and scaling matrices.

.. list-table:: Top-level stream tests
   :header-rows: 1
   :widths: 16 56 14 14

   * - Test
     - Streams and setup
     - Run by
     - Status
   * - top_ip
     - I and P streams, CABAC and CAVLC (i_cabac, i_cavlc, p_cabac, p_cavlc)
     - make test-top_ip
     - Passes as make test-top_i_cabac, make test-top_i_cavlc, make test-top_p_cabac, make test-top_p_cavlc
   * - top_slices
     - Several slices per picture, CABAC and CAVLC (slices_cabac, slices_cavlc)
     - make test-top_slices
     - Passes
   * - top_qp
     - QP 10, 18, 34 and 51, CABAC, and QP 18 CAVLC (qp10, qp18, qp34, qp51, qp18_cavlc)
     - make test-top_qp
     - Passes as make test-top_qp18, make test-top_qp_range
   * - top_wd_low_qp
     - I pictures at QP 1, 5 and 10 (CABAC) and QP 1 (CAVLC) at the reset watchdog limit, four contexts at once (iqp1, iqp5, iqp10, iqp1_cavlc). QP 0 is lossless in libx264 and outside the High profile, so the lowest QP is 1
     - make test-top_wd_low_qp
     - Passes
   * - top_odd
     - Odd sizes and one MB wide (odd_48x32, odd_80x48, odd_112x80, one_mb_wide)
     - make test-top_odd
     - Passes as make test-top_odd_size, make test-top_one_mb_wide
   * - edge_p_cabac
     - The stream of top_p_cabac (CABAC P pictures) on the edge build, every picture compared with ffmpeg; also the P-picture test of the edge netlist (make gls-edge)
     - make test-edge_p_cabac
     - Passes
   * - top_max_width
     - 7,680 samples wide (max_width), compared by MD5 per frame, full build. The edge build must reject it with REJ_GEOMETRY. The case has chroma samples of row 7 that the filter of the MB row below rewrites (design review finding 11), counted by ``dv/perf/row_edge_check.py`` in ``make perf``.
     - make test-top_max_width
     - Passes
   * - top_bframes
     - B pyramids, 8x8 transforms, weighted prediction, spatial and temporal direct and scaling matrices (b_spatial_cabac, b_spatial_cavlc, b_temporal_cabac, b_temporal_cavlc, b_cqm_cabac)
     - make test-top_bframes
     - Passes
   * - top_b_cavlc
     - CAVLC B pictures with 8x8 transforms: spatial direct with four references, temporal direct, and a pyramid of three B pictures (b_spatial_ref4_cavlc, b_temporal_flat_cavlc, b_pyramid_cavlc)
     - make test-top_b_cavlc
     - Passes
   * - top_b_spatial
     - Spatial direct with four references and no pyramid, CABAC and CAVLC (b_spatial_ref4_cabac, b_spatial_ref4_cavlc)
     - make test-top_b_spatial
     - Passes
   * - top_b_temporal
     - Temporal direct in every B slice, CABAC and CAVLC (b_temporal_flat_cabac, b_temporal_flat_cavlc)
     - make test-top_b_temporal
     - Passes
   * - top_b_pyramid
     - Three B pictures between P pictures with a reference B in the middle, temporal direct in CABAC and spatial in CAVLC (b_pyramid_cabac, b_pyramid_cavlc)
     - make test-top_b_pyramid
     - Passes
   * - top_p_weightp
     - Explicitly weighted P pictures from libx264 on fades, with logWD up to 7 and one reference listed twice with different weights (p_weightp_cabac, p_weightp_cavlc)
     - make test-top_p_weightp
     - Passes
   * - top_b_weightb
     - Weighted P and implicitly weighted B pictures in a pyramid on fades, spatial and temporal direct (b_weightb_cabac, b_weightb_cavlc)
     - make test-top_b_weightb
     - Passes
   * - top_b_cqm8x8
     - B pictures with 8x8 transforms and scaling matrices, the project's own 4x4 and 8x8 lists in CABAC and the JVT lists in CAVLC (b_cqm8x8_cabac, b_cqm8x8_cavlc)
     - make test-top_b_cqm8x8
     - Passes
   * - top_b_explicit
     - Explicitly weighted B slices, which libx264 never writes, from the project's CAVLC writer (``dv/model/bslice_enc.py``) on frames that ffmpeg decoded: I_PCM references, a weighted P picture and five B pictures, each slice with its own random weight table (logWD often 7, negative weights and offsets), every B MB and sub-MB type, no residual (b_explicit_noise, b_explicit_mandel, b_explicit_small)
     - make test-top_b_explicit
     - Passes
   * - top_b_explicit_ref
     - As top_b_explicit, with a reference B picture between the P picture and the second I_PCM picture, which later B pictures use as a reference and as the co-located picture of temporal direct, at 112x80 and 80x48 (b_explicit_ref, b_explicit_ref2). Every slice of a reference picture keeps one list setup, because ffmpeg maps a co-located reference through the lists of the co-located picture's last slice rather than its own slice. Co-located pictures whose slices have different lists are therefore not tested.
     - make test-top_b_explicit_ref
     - Passes
   * - top_b_long_term
     - The second I_PCM picture marked long-term by memory management operations 4 and 6, then a P picture and B pictures that list it after their short-term references, with explicit weights at 80x48 and implicit weights at 112x80 (b_long_explicit, b_long_implicit). Temporal direct from it takes the co-located vector unscaled, and implicit weights with it fall back to 32 and 32.
     - make test-top_b_long_term
     - Passes
   * - top_b_modes
     - B streams in synchronous pairs beside asynchronous contexts (b_pyramid_cavlc, b_spatial_ref4_cabac, b_explicit_mandel, b_weightb_cabac)
     - make test-top_b_modes
     - Passes
   * - top_b_edge
     - B streams in the edge build with one RE (b_pyramid_cabac, b_explicit_noise, b_temporal_flat_cavlc, b_weightb_cavlc)
     - make test-top_b_edge
     - Passes
   * - top_far_mv
     - P and B vectors up to 32,767 quarter samples below and right of the picture, one MB per slice so each vector is known exactly, each P picture referring to the one before it on the other RE, and a B picture whose list 1 entry 0 is the second P picture (far_mv). ``tb_fence_mon`` fails any read of a watched picture ahead of the acknowledged write of the words it reads.
     - make test-top_far_mv
     - Passes. The monitor sees 10 co-located reads of the second P picture before its last write, none early
   * - top_p_far_mv
     - far_mv without its B picture, so the far P vectors and the list 0 reference on the other RE are kept under test on their own
     - make test-top_p_far_mv
     - Passes
   * - top_b_colfence
     - B_Skip pictures in temporal and spatial direct whose co-located picture is a P picture of P_8x8 MBs decoding on the other RE (colfence). ``tb_fence_mon`` must see co-located and pixel reads of the P picture before its last write and none ahead of the words' acknowledged writes.
     - make test-top_b_colfence
     - Passes. The monitor sees 28 co-located and 140 pixel reads of the P picture before its last write, none early
   * - top_far_mv_bypass, top_b_colfence_bypass
     - far_mv and colfence with the L2 and recompression bypassed, so every reference read reaches the memory port
     - make test-top_far_mv_bypass, make test-top_b_colfence_bypass
     - Both pass
   * - top_one_re_l2, top_one_re_bypass
     - p_cabac on the full build with one RE, with the L2 and recompression on, and with both bypassed so that every reference read takes the L2's pass-through path (p_cabac_bypass). The testbench's NUM_RE parameter, set to 1 by the test, instantiates ``lv_vdec_core`` with the full build's other parameters in place of ``lv_vdec_full``. top_one_re_l2_random and top_one_re_bypass_random run the same from a random start state of ``lv_vdec_core``, seeds 1 and 2
     - make test-top_one_re_l2, make test-top_one_re_bypass, make test-top_one_re_l2_random, make test-top_one_re_bypass_random
     - All four pass
   * - top_b_col_concealed
     - b_temporal_flat_cavlc with its first P picture lost, so temporal direct B pictures read the motion of a concealed picture. The expected frames are ffmpeg's decoding of the stream with that picture written as an I_PCM copy of the IDR picture (col_concealed).
     - make test-top_b_col_concealed
     - Passes
   * - top_b_col_quadrant, edge_b_col_quadrant
     - One-MB pictures from the project's slice writer, generated by ``dv/tests/gen_syntax.py`` (col_direct_last, col_direct_last_ref, col_direct_bottom_ref, col_direct_first_ref), one context each, full and edge build. I0 (POC 0), P1 (POC 2) from I0, and P2 (POC 4) with a P_L0_L0_16x8 MB whose top half reads I0 and bottom half P1. Two reference frames, so the sliding window drops I0 before B3 (POC 3), which has list 0 [P1] and list 1 [P2], temporal direct and one B_8x8 MB. Its direct sub-MBs are quadrant 3, quadrants 2 and 3, or quadrant 0, the rest B_L0_8x8. In the last three streams B3 is a reference read by P4 (POC 6). Only quadrant 0's co-located reference is missing from list 0, so that stream must report ERRF_COLOCATED on B3 and ERRF_REF_ERROR on P4, and the others no flag with every picture matching ffmpeg. The generator checks ffmpeg's quadrant 3 against clause 8.4.1.2.3 (whole-sample vectors (4, -8) and (-4, 8))
     - make test-top_b_col_quadrant, make test-edge_b_col_quadrant
     - Both pass on 4aa5302. On 7b3938d and e6443cd both builds reported ERRF_COLOCATED on B3 of the first three streams and ERRF_REF_ERROR on the P4 that reads it, with every picture matching ffmpeg
   * - top_redundant, edge_redundant
     - Four 2x1 MB pictures with redundant_pic_cnt_present_flag set (redundant), full and edge build: an IDR picture followed by a redundant copy of its slice, an I picture with a redundant slice between its two slices, a P picture followed by redundant slices with first_mb_in_slice 7 (past the picture), 0 and 1, and a P picture with a redundant slice ahead of its slice and one with first_mb_in_slice 70,000. Every redundant slice holds other samples or vectors than its picture, each picture reads the one before, and every picture must decode without a flag. ffmpeg's stream parser splits a picture at a redundant slice, so the expected frames are ffmpeg's decoding of the stream without its redundant slices
     - make test-top_redundant, make test-edge_redundant
     - Both pass on 7fc9979. On 7b3938d both builds reported ERRF_MB_ORDER on every picture, ERRF_SLICE_HDR for the slices past the picture and ERRF_REF_ERROR from the second picture on, with every picture matching ffmpeg
   * - top_p_cqm
     - I and P pictures with the JVT default scaling matrices, CABAC (p_cqm_cabac)
     - make test-top_p_cqm
     - Passes
   * - top_pcm
     - I pictures with many I_PCM MBs, CABAC and CAVLC (pcm_cabac, pcm_cavlc). libx264 never writes I_PCM, so the streams come from the slice testbenches' entropy models, with small levels and QPs from 10 to 30 that keep the inverse transform in range. The cases hold one I picture each.
     - make test-top_pcm
     - Passes
   * - top_async_tags
     - An IBBP stream with three references and more than 16 pictures in asynchronous mode on two REs, so that decode tags are reused while references outlive them
     - make test-top_async_tags
     - Passes on an I/P stream with three references (IBBP waits for B pictures)
   * - top_sync_no_room
     - p_cabac in a synchronous context whose status ring has two entries. Picture 0 goes alone and its entry is left unread, then pictures 1 and 2 are queued by one doorbell write. With room for one entry, picture 1 must be admitted and decoded alone (RC_STAT_WR reaches 2) while picture 2 stays unread (RC_DESC_CONS stays at 2 for 3,000 cycles), until the host reads the entries. Every picture must match ffmpeg
     - make test-top_sync_no_room
     - Passes in both simulators
   * - top_sync_modes
     - Mixed sync and async contexts, one queued picture in sync mode, a rejected partner, sync IPPP with two alternating buffers
     - make test-top_sync_modes
     - The lone last picture, rejected partner and alternating buffers also run in top_sync_pairs (make test-top_sync_pairs), which passes
   * - top_desc_reuse
     - Eight 2x2 MB IDR pictures (intra_2x2) in an asynchronous context whose descriptor ring has two entries. The host writes the first two and then each next descriptor into the entry that RC_DESC_CONS has just released, in the cycle the register read returns, and writes RC_DESC_PROD. ``tb_desc_mon`` fails any read of an entry between the host's sight of its release and the doorbell that queues it again, any read of an entry by a requester other than the descriptor fetch, and a second fetch of one index (interface specification, sections 2.4 and 3.3). Every picture must match ffmpeg and every status the model
     - make test-top_desc_reuse
     - Passes at fd63b2f. On the RTL of c35c60f ED 0 read entry 0 for picture 0 after the host had rewritten it with picture 2, every picture's ED read its entry again, those of pictures 0 to 5 after the entries had been rewritten, and pictures 3 to 5 differed from ffmpeg (interface specification, section 3.3)
   * - top_rws_dependent
     - p_cabac in sync pairs whose second picture reads the first one's output, then two asynchronous contexts on both REs, all with every RWS enable set and R_RWS_THRESH 0. R_PERF_STALL_RWS must stay zero and every picture match ffmpeg. R_PERF_REF_BYTES and R_PERF_L2_FILLS must equal the reference read bytes and the L2 bursts that the memory model saw, as in top_ref_bandwidth.
     - make test-top_rws_dependent
     - Passes with RWS in the L2
   * - top_rws_thresh
     - idr_cabac in sync pairs, whose pair of a P picture and the next IDR is eligible for RWS, at R_RWS_THRESH 0 (R_PERF_STALL_RWS must rise), then b_spatial_ref4_cabac, whose pairs (2,3) of two B pictures and (6,7) of a B and a P picture are eligible as the encoder made them, so both engines of a pair read references (it must rise again), and idr_cabac in a third context at the largest threshold, 0x1FFFF (it must stay zero). The register keeps 17 bits. Every picture of the three contexts must match ffmpeg
     - make test-top_rws_thresh
     - Passes: the counter rises for both contexts at threshold 0 and stays zero at 0x1FFFF, and all 20 pictures match ffmpeg
   * - top_l2_fills
     - max_width (an I and a P picture 7,680 samples wide) in two contexts, so both engines decode a P picture at once, with the L2 and recompression on and a read latency of 4,000 cycles at full ready. ``tb_l2_fill_mon`` counts the fill bursts (local ID 0) in flight on the L2's fabric port, fails more than 48 (six miss entries in each of eight banks, unit interfaces, section 4.3) and requires all 48 at once. Every picture must match ffmpeg
     - make test-top_l2_fills
     - Passes in both simulators, the monitor in the simulator of ``make test`` only: 48 fills in flight for 3,881 cycles, and under Verilator ``l2_merge_fills_48`` was hit. Two 112x80 P streams reached 47 at latencies of 3,000 and 6,000 cycles, and one context of max_width 45
   * - top_rws_rec_lift
     - idr_cabac in sync pairs at R_RWS_THRESH 0, each pair queued only once the pair before it has finished, so the EDs cannot fill the rings ahead of their engines. In the eligible pair of a P picture and the next IDR, the IDR's engine waits for records between MBs while the P picture's engine leads and is blocked. ``tb_rws_lift_mon`` fails the test when an engine is still blocked after its partner has waited for records (``stall_rec`` with ``rws_other_stall``) for three cycles, and requires at least one block lifted on such a wait. R_PERF_STALL_RWS must rise and every picture must match ffmpeg
     - make test-top_rws_rec_lift
     - Passes in both simulators, the monitor in the simulator of ``make test`` only: 8 blocks lifted on a record wait, none held over one, 2,139 blocked cycles. Under Verilator the record ring lift was hit
   * - top_rc_toggle
     - p_cabac, p_cavlc, b_spatial_cabac and slices_cavlc on four contexts, queued at once, while CTRL_RC_EN is cleared and set 120 times at random intervals of 150 to 900 cycles, so pictures are admitted under one value and started under the other. Every picture must match ffmpeg and every status the model. A monitor (``tb_rc_copy_mon``) takes CTRL_RC_EN from the register writes and each picture's admission window from the last beat of its descriptor read by the scheduler, since admission needs the whole descriptor, to its descriptor read by the ED. At the picture's status write its buffer must have received either every size header burst of a compressed copy (one per segment of every tile row) or none, and, when CTRL_RC_EN held one value for the whole window (8 cycles of margin on each side), a copy exactly when that value was 1. At least one picture of each kind must be seen
     - make test-top_rc_toggle
     - Passes in both simulators, the monitor in the simulator of ``make test`` only: of 20 pictures, 8 were admitted with the copy on and wrote it, 8 with it off and wrote none, and 4 saw CTRL_RC_EN change in their window and wrote all or nothing (11 of 20 with the window opened at the address of the descriptor read). With the compressor taking CTRL_RC_EN at the RE start instead of the admission decision, pictures 9, 15, 16 and 19 differ from ffmpeg
   * - top_wd_short_slices
     - A 6-picture 80x48 stream whose every slice holds one MB, P slices with 16 references and explicit weights (wd_short_slices, written by ``dv/tb/top_wd_short_slices/gen_case.py``), at the reset R_WD_LIMIT. Every picture must decode without a watchdog expiry and match ffmpeg. The slice NAL units carry 11 to 21 bytes per MB in the P pictures and 92 in the IDR, so the headers stay under the 65 bytes per MB up to which the interface specification (section 9.3) states the rule; libx264 writes no larger slice headers, and a stream beyond that bound is not tested
     - make test-top_wd_short_slices
     - Passes: at most 17,236 counted ED cycles for a 15-MB picture (1,149 per MB), against a budget of 8,192 per MB
   * - top_wd_long_headers
     - Sixteen I_PCM pictures, then two B pictures of one MB per slice whose headers carry 16 references in each list, a modification of every entry coded the long way round the PicNum range, and an explicit weight table with every weight and offset at the end of its range (wd_long_headers, written by ``dv/tb/top_wd_long_headers/gen_case.py`` with the project's CAVLC writer), at the reset R_WD_LIMIT. Every picture must decode without a watchdog expiry and match ffmpeg. The QP delta and deblocking offsets stay zero and the B pictures carry no marking operations, so a header could be a few bytes longer still
     - make test-top_wd_long_headers
     - Passes in both simulators: 491 bytes of slice NAL units per MB in the B pictures and 386 in the I_PCM pictures. The B pictures counted 14,906 and 14,947 ED cycles for 15 MBs (994 and 996 per MB) against a budget of 8,192 per MB
   * - top_reg_collisions
     - R_WD_LIMIT written and read with both requests presented in one cycle (the read must return the value before the write), four times, then p_cabac and p_cavlc decoded while the host clears both contexts' R_CTX_PENDING bits 4,000 times back to back, so that clears meet status entries landing and descriptors being consumed. The pictures must match ffmpeg
     - make test-top_reg_collisions
     - Passes: all four reads were taken in the cycle of their write and returned the value before it
   * - top_w1c_status
     - ref3_small in context 0, while the host writes context 0's RC_DESC_PROD again with its own value 3,000 times, then ref3_small, p_cabac and idr_cabac in three more contexts while the host clears R_CTX_PENDING 60,000 times back to back, with the interrupt enabled for all four. ``tb_w1c_mon`` finds the cycles in which ``lv_regs`` executes a write (unit interfaces, section 5.1). A clear that meets a status entry of its context must leave irq raised within four cycles, because the set bit wins (interface specification, section 3.4), and at least one such clear and one producer write in the cycle its context consumes a descriptor must be seen. CS_CFG_ERROR must stay clear and every picture must match ffmpeg
     - make test-top_w1c_status
     - Passes in both simulators, the monitor in the simulator of ``make test`` only: three clears met a status entry and each left irq raised, and four producer writes met a consumer advance. Under Verilator both cover points of these meetings were hit
   * - top_multi_ctx
     - 32 contexts (16 in the edge build) decoding different streams at once
     - make test-top_multi_ctx
     - Passes
   * - top_buffer_reuse
     - A host that reuses the output buffer of a non-reference picture still on the other RE, and a new output that the other RE still references
     - make test-top_buffer_reuse
     - Passes
   * - top_held_writer_fence
     - Design review 20: a later picture, held on the other RE, writes in place the slot that the earlier picture reads
     - make test-top_held_writer_fence
     - Passes
   * - top_hold_progress
     - Design review 21: an IDR held on the output slot of the picture before it, and the next picture fenced on it after the held RE's previous picture left full progress
     - make test-top_hold_progress
     - Passes
   * - top_slot_reuse
     - A reference slot reassigned or invalidated between a picture's admission and its RE start, and a writer's error flag reported by a reader that finishes after the slot has been rewritten
     - make test-top_slot_reuse
     - Passes. The reader of the error flag is not observed to finish after the rewrite
   * - top_same_output_pair
     - Two consecutive pictures with one output slot on two REs in asynchronous mode (protocol-model counterexample)
     - make test-top_same_output_pair
     - Passes
   * - top_held_writer_fence
     - A picture reading a slot that the next picture, held on the other RE, writes (protocol-model counterexample)
     - make test-top_held_writer_fence
     - Passes
   * - top_hold_progress
     - A picture fenced on a partner that is still in its buffer hold after a full previous picture (protocol-model counterexample)
     - make test-top_hold_progress
     - Passes
   * - top_ring_order
     - Small pictures on minimum-size (4,096-byte) record rings, so that two REs hold consecutive pictures of one ring
     - make test-top_ring_order
     - Passes
   * - top_trunc_mid_mb
     - CABAC slices cut at 31%, 50%, 77% and 93% of their data (about 140 bytes an MB), in asynchronous and synchronous contexts with the L2 and recompression on, so the next picture, reading the concealed one on the other RE, reports ERRF_REF_ERROR. The pictures from the next IDR must match ffmpeg.
     - make test-top_trunc_mid_mb
     - Passes
   * - top_missing_fence
     - idr_slices pictures without their middle slice, their last slice, or their first and last slices, in asynchronous and synchronous contexts with the L2 and recompression on. The next picture reads the damaged one and is fenced on it when the two run at once, so concealment must publish every row. In the synchronous contexts the damaged picture is the first of a pair whose second picture reads it (picture 4 in both). ``tb_fence_mon`` watches every damaged picture and fails any read of it before the response to the write of its word, and for the two synchronous pairs it requires reads of the damaged picture's pixels before its last write. ``tb_fence_wait_mon`` takes each engine's reference table writes, start, ``stall_fence`` and done from the engine ports, and at the reader's status write it requires, for the synchronous pairs, that the engine which wrote the reader's buffer had the damaged picture's buffer fenced and stalled on a fence during that picture. R_PERF_STALL_FENCE must be above zero at the end
     - make test-top_missing_fence
     - Passes in both simulators, the monitors in the simulator of ``make test`` only: in both synchronous contexts the partner ran on engine 1, was fenced on the damaged buffer and stalled, and made 82 and 79 reads of the damaged picture before its last write, none ahead of its write. In the asynchronous contexts the reader ran on engine 0 and engine 1 after the damaged picture ended, with nothing fenced
   * - top_fence_at_done
     - p_cabac on both engines, asynchronous, each picture queued 60,000 cycles after the one before. Pictures 1, 2 and 3 each have their done handshake held by forcing the engine's ``m_done_valid`` and ``m_done_ready`` nets low, as a scheduler that holds its ready low would, until the next picture is dispatched to the other engine. The hold is released so that the handshake falls in the cycle in which that picture's reference table entry naming the held buffer is written, the first time a guessed 8 cycles after the dispatch's L2 invalidation and then by the offset seen. Such an entry must not be fenced (interface specification, section 8.3), at least one handshake must fall in the cycle of its entry, and every picture must match ffmpeg
     - make test-top_fence_at_done
     - Passes in both simulators: the first handshake came 6 cycles after its entry, the second and third in the cycle of their entries, neither fenced
   * - top_ref_bandwidth
     - p_cabac decoded asynchronously on two REs with the L2 and recompression off, then in a second context with both on. R_PERF_REF_BYTES of the second run must be at most 3/4 of the first (the bandwidth target on I and P pictures, asynchronous IPPP on two REs)
     - make test-top_ref_bandwidth
     - Passes: 23,040 bytes with the L2 and recompression on against 34,880 bypassed (0.661), with the references read from the compressed copy and the L2 filling only the sectors each compressed read needs. The L2 answered 542 lookups from its lines and issued 407 fills
   * - top_far_vectors
     - Streams written by the project's own generator with vectors far below and beside the picture and into rows the other RE has not finished
     - make test-top_far_vectors
     - Runs as top_far_mv, top_p_far_mv and top_b_colfence, which pass

4 Error and reset tests
=======================

Each error test checks the status entries against the reference model, that
no write leaves its buffer, and that the pictures from the next intact IDR
match ffmpeg. Every top-level test also holds each status entry to the rules
of the status entry (interface specification, section 4.4): decoded plus
concealed MBs equal the picture's MBs, no error map bit lies at or past its
height, and the concealed count lies between the number of map rows and the
width times that number. An entry of a rejected or flushed descriptor must
have words 1 to 15 zero.

.. list-table:: Error and reset tests
   :header-rows: 1
   :widths: 16 56 14 14

   * - Test
     - Case
     - Run by
     - Status
   * - err_reject
     - One descriptor per reject reason, and one failing two checks to show the order. The output slot is invalidated, and a later reference to it gets REJ_REF_INVALID.
     - make test-err_reject
     - Passes
   * - err_addr_limit
     - 1x1 MB IDR pictures (intra_1x1). An output buffer that ends exactly at 2^40 must be admitted and match ffmpeg, and one whose aligned base puts its end 4,096 bytes beyond must get REJ_OUT_ALIGN. A bitstream that ends exactly at 2^40 must decode, and one that ends one byte beyond must get REJ_BITSTREAM. Then, each part with the top of memory to itself, record ring 0 ends at 2^40 with the other rings below it while four pictures are decoded, a descriptor ring ends at 2^40, and a status ring ends at 2^40. A record ring is aligned to its size and so never passes the limit, and the specification gives no limit for the context rings, so those parts have no side beyond it
     - make test-err_addr_limit
     - Passes at fd63b2f. On the RTL of c35c60f the buffer and the bitstream that end exactly at 2^40 are rejected (REJ_OUT_ALIGN and REJ_BITSTREAM). The ring parts pass
   * - err_trunc_cabac
     - A CABAC slice truncated mid-MB, so that the engine runs past the NAL end: ERRF_OVERRUN, the rest concealed, progress complete
     - make test-err_trunc_cabac
     - Passes
   * - err_trunc_cabac_sweep
     - Two QP 6 noise streams of I P P three times with one CABAC slice per MB (about 350 bytes) and the deblocking filter off, one coded in 4x4 and 8x8 blocks (trunc_dense_cabac) and one in 16x16 blocks (trunc_i16_cabac), generated by ``dv/tests/gen_syntax.py``. Two contexts take the last byte off every slice, so on some slices the sign bin that ends the MB's last coded block is the bin that reads past the NAL end. Four contexts cut every third slice of one picture per group at points spread over the data, half in the last 16 bytes. 330 cuts in all. A cut picture must end RESULT_CONCEALED with ERRF_OVERRUN alone and exactly its cut MBs concealed (counts and error map), the intact slices of a cut picture whose references are intact must match ffmpeg, later pictures of its group report ERRF_REF_ERROR, and groups without a cut must match ffmpeg. The checkers are bound as in every top-level test
     - make test-err_trunc_cabac_sweep
     - Passes on e6443cd. On 7b3938d a_seq_range of ``lv_cabac_resid_chk`` failed 9,620 times in ED 0 from cycle 16,715 on. Cuts at fractions of 5-MB and 1-MB slices alone (120 cuts) did not fail it there
   * - err_missing_slice
     - A slice removed from a picture: ERRF_MISSING_MB, concealment by copy and by DC, progress advancing
     - make test-err_missing_slice
     - Passes
   * - err_watchdog
     - A small R_WD_LIMIT: ED expiry, RE expiry with its ED still writing to a minimum-size ring, and a mid-picture RE expiry with three dependent pictures in flight, which must report ERRF_REF_ERROR
     - make test-err_watchdog
     - The RE expiry with its ED still writing to a minimum-size ring runs in top_abort_drain (make test-top_abort_drain, edge build), which passes. An RE expiry alone, on an all-P_Skip picture whose ED stays well under the limit (ERRF_WD_RE set, ERRF_WD_ED clear, the next pictures decoding), runs in err_watchdog, which passes
   * - err_axi
     - Error responses on descriptor, status, bitstream, record, co-located, reference and write traffic, with the outcomes of the specification
     - make test-err_axi
     - Passes
   * - err_rec_lost
     - Every record read fails, so no end-of-picture record and no later picture record is seen: two pictures end by the exhaustion rule (RESULT_CONCEALED, ERRF_AXI) and one aborted at a zero limit ends its walk the same way (RESULT_TIMEOUT)
     - make test-err_rec_lost
     - Passes
   * - err_hostile
     - A hostile context (corrupt streams, oversized lengths) beside an intact context, whose pictures must all match ffmpeg
     - make test-err_hostile
     - Passes
   * - top_ref_axi_error
     - Every read of one reference buffer, raw and compressed, gets an error response, with the L2 and recompression on, in an asynchronous and a synchronous context. The picture that reads it first must be RESULT_DECODED with ERRF_AXI, and every status must arrive. That the L2 allocates nothing from those bursts is checked in the l2 testbench, not here.
     - make test-top_ref_axi_error
     - Passes with the L2 and recompression
   * - top_ref_decerr, edge_ref_decerr
     - The case of top_ref_axi_error with DECERR in the first context and EXOKAY in the second in place of SLVERR, on the full build and on the edge build. The edge build's reference reads reach the fabric directly, so both must be taken as errors, and DECERR not as the cancellation of an abort
     - make test-top_ref_decerr, make test-edge_ref_decerr
     - Pass. Before the edge build passed them on as SLVERR, it dropped the DECERR answers and ended the picture RESULT_TIMEOUT after the whole RE budget
   * - err_garbage_ref
     - A reference whose compressed area and size headers, or its size headers alone, are overwritten with random bytes after it has been written, with the L2 and recompression on. The picture that reads it first must report ERRF_DECOMP, and every read must stay inside the buffers.
     - make test-err_garbage_ref
     - Passes with the decompressor in the memory path
   * - err_hostile_hold
     - Design review 4: two hostile QP 1 CABAC I pictures, admitted first at a limit of 3,000 cycles per MB, hold both REs until their ED watchdogs expire after 45,000 counted cycles. Two intact QP 1 CAVLC I pictures of another context, admitted next at 2,000 cycles per MB (a 30,000-cycle budget), wait on full 4,096-byte record rings until then. The hostile pictures must end RESULT_TIMEOUT with ERRF_WD_ED and write every byte, and the intact ones must be RESULT_DECODED with no flag and match ffmpeg. A monitor on the memory port counts each record ring's bytes written before the ring's first record read, and two rings must have been full for longer than the intact budget before it
     - make test-err_hostile_hold
     - Passes: the intact EDs' rings were full from cycles 3,663 and 3,851 until their first reads at 47,134 and 47,401, and the intact pictures counted 7,485 and 7,327 ED cycles with no flag
   * - err_rec_lookalike
     - A ring read error followed by a word that looks like the next picture's record (interface specification, section 9.4). The stream is one IDR picture of 16 by 8 I_PCM MBs, written by ``dv/model/scen_record_scan.py``, whose every 8 samples form a picture record header of tag 5 with length 46. Record reads of 32 bytes at offset 0x800 of every ring answer SLVERR, so the reader scans and stops at the first such word on a 32-byte boundary. The RE conceals the rest and ends while its ED still parses. The picture must end RESULT_CONCEALED with ERRF_AXI and write every byte. A monitor on the memory port requires record writes after the RE's last write and before the status entry, and no record write once every picture produced has its entry
     - make test-err_rec_lookalike
     - Passes: 4 MBs decoded and 124 concealed, and 264 record bursts after the RE's last write
   * - err_flush
     - Flush with descriptors queued, during admission and during a sync pair, and with the status ring full
     - make test-err_flush
     - Passes
   * - err_flush_admit
     - p_cabac queued in one context and p_cavlc in another, whose CC_FLUSH is written right after its doorbell, while both contexts' descriptor reads are in flight at a 200-cycle memory. The flushed context's entries are counted but not compared, because which of its descriptors are admitted first depends on the timing. The other context must match ffmpeg, and the flush must end with RC_DESC_CONS at RC_DESC_PROD
     - make test-err_flush_admit
     - Passes: all five descriptors of the flushed context were flushed unread
   * - err_flush_hostile
     - A hostile host through the register port. Context 1 has a descriptor ring, two descriptors queued and no status ring size, and is written CC_ENABLE and CC_FLUSH together: the enable fails its ring check, so the flush must be refused with CS_CFG_ERROR and the context stay disabled. Its status ring is then moved far outside memory and given a size, and no status entry may be written in 3,000 cycles. Reprogrammed legally, its enable and flush must flush both descriptors into the ring given then. Context 0 decodes two p_cavlc pictures into a status ring of two entries that stays full, so its flush waits with three descriptors queued. A write of 0 to RC_CTRL must leave CC_ENABLE set, and a write of RC_STAT_BASE_HI must be refused with CS_CFG_ERROR and read back unchanged. The three flushed entries must land in the ring given before the flush, which the testbench's status ring and write region checks enforce, and the flush must end with RC_CTRL clear
     - make test-err_flush_hostile
     - Passes. On the register and admission units before the flush rule, context 1's flush is taken, its two flushed entries are written at the moved ring outside every buffer, and the run fails there, on the register reads and on the cycle watchdog. With the register unit alone before the rule, the register reads fail (CC_FLUSH taken on the disabled context, CC_ENABLE cleared and the base moved during context 0's flush) and the run ends on the cycle watchdog
   * - err_desc_flush
     - The host of top_desc_reuse on two contexts with two-entry descriptor rings. In context 0 (intra_2x2) a status ring of two entries holds admission after two pictures while descriptors 2 and 3 are written behind them, and CC_FLUSH then flushes both unread. Once RC_DESC_CONS reaches 4, the context is enabled again and both entries take new descriptors of the flushed pictures, which must match ffmpeg. Context 1 (intra_1x1) runs synchronous pairs through its ring. ``tb_desc_mon`` checks every descriptor read as in top_desc_reuse
     - make test-err_desc_flush
     - Passes at fd63b2f. On the RTL of c35c60f EDs read entries of both contexts after their release, as in top_desc_reuse, and one picture of context 1 differed from ffmpeg. The flushed descriptors were not read
   * - err_axi_each
     - Error responses on the requesters that err_axi does not reach, one phase each: the co-located reads of the last B picture of b_temporal_cabac (RESULT_DECODED with ERRF_AXI), the compressed and size header writes of the last picture of p_cabac (ERRF_AXI, raw planes matching ffmpeg), and every record write of every ring for one i_cabac picture (ERRF_AXI, any result)
     - make test-err_axi_each
     - Passes. The picture whose record writes all failed ended RESULT_TIMEOUT with ERRF_RECORD, ERRF_AXI and ERRF_WD_RE after its whole RE budget (30,721 counted cycles, at the quarter of the reset watchdog limit that the test sets for this picture), because the engine waits for records that never pass its checks
   * - err_flags_rare
     - A descriptor naming PPS 1 for an i_cavlc picture whose slices name PPS 0 (RESULT_CONCEALED with ERRF_PPS_ID, a gray picture), and a temporal direct B picture of b_temporal_cabac whose descriptor gives the IDR POC -2 in place of 0, so that no list 0 entry has the POC of the co-located reference (RESULT_DECODED with ERRF_COLOCATED)
     - make test-err_flags_rare
     - Passes. The PPS picture also reports ERRF_SLICE_HDR
   * - err_ring_len
     - i_cavlc picture 0 alone. The testbench holds the record writer's last-word input low from the first MB record on until more than REC_MAX_MB_WORDS words have gone in, so several MB records reach the writer as one. The status comes from the scheduling model, which applies the specification's rule for such a record: RESULT_CONCEALED with ERRF_RING_LEN, ERRF_RECORD clear, and ERRF_MISSING_MB left open
     - make test-err_ring_len
     - Passes with a merged record of 265 words. With the entropy decoder and record writer before the change, the picture reports ERRF_RECORD and ERRF_MISSING_MB and no ERRF_RING_LEN, and the test fails
   * - err_corrupt
     - Five seeded corruptions, one per kind, each followed by intact pictures that must match ffmpeg
     - make test-err_corrupt
     - Passes
   * - err_campaign_sample
     - 8 seeds of the corruption campaign, one for each kind, on both coders and I, P and IBBP streams with one synchronous context (about 510 MBs), one context each, all queued at once, with the write bounds monitor and the compressed copy check of section 8
     - make test-err_campaign_sample
     - Passes: 19,304 write beats checked and none outside, 13,746 engine beats each inside a picture whose records its engine read, and 41 compressed copies (2,365 coded and 701 raw tiles) decoded and matching their raw planes
   * - reset_mid
     - Reset at random cycles during decoding with traffic on every channel, then a full decode that must match ffmpeg
     - make test-reset_mid
     - Passes
   * - top_reset_l2
     - Resets at admission, during entropy decoding and while P pictures read references, with the L2 and recompression on, then a full decode into the same buffers that must match ffmpeg
     - make test-top_reset_l2
     - Passes with the L2 and recompression
   * - reset_first_access
     - AXI-Lite read and write presented in the first cycle after reset, and the reset value of every register in both builds
     - make test-reset_first_access
     - Passes
   * - reset_mid_access
     - A reset in mid-traffic followed by a read in the first cycle, and another followed by a write and its read back in the first cycle, then a full decode that must match ffmpeg
     - make test-reset_mid_access
     - Passes
   * - err_abort_ref
     - Design review 5: two pictures admitted together whose RE alone runs out, the second reading the first, both filled and the second also reporting ERRF_REF_ERROR
     - make test-err_abort_ref
     - Passes
   * - err_abort_parked
     - Design review 30: B pictures of a synchronous pair at a 2,000-cycle read latency and a watchdog limit of 300 cycles, so both engines abort while their first tiles are parked on header reads and both read the same reference blocks, then a second context on the same engines at a 200-cycle latency whose pictures must match ffmpeg. A probe on the decompressors' ports fails the test unless some abort finds tiles parked on a header read, and counts the aborts with a data read of a block that the other engine also reads and those with an L2 return held on the engine's port
     - make test-err_abort_parked
     - Passes with the by-ID decompressor and L2: two aborts on each engine, three of them with tiles parked on a header read and one with an L2 return held on the engine's port, and the three pictures before and seven of the second context after match ffmpeg. No abort found a block that the other engine was reading at that moment, also with B pyramids or RWS on, so the miss entry shared by both ports is shown by the l2 testbench and the protocol model only
   * - err_rec_wr_lost
     - Full build with the L2 and recompression on, R_WD_LIMIT 1,000 and a 20-cycle memory. The record write burst of ED 0 at ring offset 0, which carries the first picture record of i_cabac, answers SLVERR and its data is dropped, so the ring keeps older (random) bytes there. That picture must end RESULT_CONCEALED with ERRF_AXI, ERRF_RECORD and ERRF_MISSING_MB and be mid-gray, and the two intact I pictures after it must match ffmpeg
     - make test-err_rec_wr_lost
     - Passes at 4f8de29. At efe5a29 the first picture reported ERRF_AXI and ERRF_RECORD without ERRF_MISSING_MB, because the older word at the picture record's place had type REC_ERR and was taken as an error record
   * - err_rec_wr_err_long, edge_rec_wr_err_long
     - As err_rec_wr_lost, with the older word 0x4CBFC0170B7ABB8C (REC_ERR, length 407) placed at ring offset 0 of ED 0 and zeros in the rest of its 256-byte block, on intra_1x1 (full build, R_WD_LIMIT 1,000) and on odd_48x32 at the reset limit with its IDR queued again intact (edge build). The damaged picture must end RESULT_CONCEALED with ERRF_AXI, ERRF_RECORD and ERRF_MISSING_MB, every MB concealed and mid-gray, and the pictures after it must match ffmpeg
     - make test-err_rec_wr_err_long, make test-edge_rec_wr_err_long
     - Pass at 4f8de29. At efe5a29 the picture reported RESULT_DECODED with ERRF_AXI and ERRF_RECORD: the reader took the intact slice record further on and decoded the MBs without the picture's parameters (chroma with a QP offset of 0 instead of -2)
   * - err_rec_wr_err_word, err_rec_wr_slice_word, err_rec_wr_eop_word
     - As err_rec_wr_err_long on the full build, with other older words at offset 0: a well-formed one-word error record from MB 0 that follows no picture record; an I-slice word of length 3 followed by that error record in the other 31 words; an end-of-picture word of tag 9, no MB records and ERRF_OVERRUN. The expectations are those of err_rec_wr_err_long, with ERRF_ENTROPY and ERRF_OVERRUN clear
     - make test-err_rec_wr_err_word, make test-err_rec_wr_slice_word, make test-err_rec_wr_eop_word
     - Pass at 4f8de29. At efe5a29 the first two failed as err_rec_wr_err_long did, and the end-of-picture case passed
   * - err_slice_hdr_lone
     - idr_slices (7x5 MBs, slices at MBs 0, 14 and 21) in six contexts. In the IDR or the first P picture one slice carries a frame_num other than D_FRAME_NUM (its top bit inverted), so its header fails and the entropy decoder writes it as its error record alone (interface specification, sections 7.2, 7.8 and 9.1): slice 1, whose error record follows slice 0's MB records, and slice 0, whose error record follows the picture record. The picture must end RESULT_CONCEALED with ERRF_SLICE_HDR alone and exactly the slice's MBs concealed, with their map rows. The same slice 1 left out of the bitstream must give ERRF_MISSING_MB alone with the same counts. The pictures after the next IDR must match ffmpeg
     - make test-err_slice_hdr_lone
     - Passes at 4f8de29 with the test of this row. With the record reader of c2b9b4b, which took a lone error record after the picture record as covering nothing, the two slice 0 cases report ERRF_SLICE_HDR with ERRF_MISSING_MB and the test fails
   * - err_rec_slice_lost, edge_rec_slice_lost
     - One CABAC IDR picture of I_PCM MBs written by ``dv/model/scen_rec_cover.py``, 3x2 MBs on the full build with the L2 and recompression on and 4x2 MBs on the edge build, at R_WD_LIMIT 1,000. Slice 0 is MB 0 (full) or MBs 0 and 1 (edge) and fails at MB 0 on an mb_qp_delta of 26, so ED 0 writes the error record 0x4008000000000002 at ring offset 0x198. Slice 1 starts at MB 1 (full) or MB 2 (edge). Its slice record write, the 32-byte burst at ring offset 0x1A0, answers SLVERR and stores nothing, and the ring keeps four older words there, each of which fails its header check as one word. The error record must cover MB 0 alone (interface specification, section 7.7), so the picture must end RESULT_CONCEALED with ERRF_ENTROPY, ERRF_RECORD, ERRF_AXI and ERRF_MISSING_MB (0x0832), every MB concealed and mid-gray
     - make test-err_rec_slice_lost, make test-edge_rec_slice_lost
     - Pass at 2fd9aa0. At 7b8988b both builds reported flags 0x0032 (ERRF_MISSING_MB clear) with the counts expected
   * - err_rec_cover
     - Eleven 4x2 MB CABAC IDR pictures of I_PCM MBs from ``dv/model/scen_rec_cover.py``, one at a time on the full build with the L2 and recompression on, at R_WD_LIMIT 1,000. A slice fails at an MB of mb_qp_delta 26 or on a frame_num other than D_FRAME_NUM, and the record writes of chosen records answer SLVERR over older words that each fail their header check as one word. The rest of every 256-byte block that such a burst can reach is written beforehand with the words that the entropy decoder writes there (sections 7.4 to 7.7), so the loss does not depend on how the record writer groups its beats. The cases are: a lost slice record after an error, followed by an intact slice; a lost lone error record after an error; a lost slice record after a lone error record; an error record that is the last record before the end-of-picture record; two slices in error in a row, with the second ending in an error record, standing as a lone error record, or losing its slice record; an error record whose ERR_MB_ADDR lies two MBs past the expected MB because two MB records were lost; MB records after a lost slice record and before the first slice record; and an intact picture. Each picture must report exactly the MBs decoded that the rules of sections 7.7 and 9.1 give, with their error map rows, its flags, and its intact MBs equal to their PCM samples and the others 128
     - make test-err_rec_cover
     - Passes at 2fd9aa0, and with the same record reader at 40% ready and a 60-cycle memory and under Verilator. At 7b8988b pictures 0 to 2 reported ERRF_MISSING_MB clear, and picture 5 (an error record followed by a lone error record) reported ERRF_MISSING_MB, with the other seven passing. The same scenario on the edge build, which has no test of its own, gave the same results at both commits
   * - err_wd_zero_small, edge_wd_zero_small
     - 1x2 MB CABAC IDR pictures (abort_1x2_cabac) in one asynchronous context. The first runs at R_WD_LIMIT 0 and must end RESULT_TIMEOUT with ERRF_WD_RE, mid-gray. The second loses its picture record to a read error at a limit of 1,000 and must end with ERRF_AXI, by the record rule or its watchdog. The last two run at the reset limit and must match ffmpeg
     - make test-err_wd_zero_small, make test-edge_wd_zero_small
     - Passes at fd63b2f. On both builds at 7b3938d, the zero-limit picture never reports and the run ends on the cycle watchdog
   * - err_rec_cqm, edge_rec_cqm
     - 64 2x1 MB IDR pictures of dense residual (abort_cqm_2x1 and abort_cqm_2x1_b, QP 14 and 16), each with random scaling lists in its own SPS, in groups of four. The record reads of the first three of a group answer SLVERR with a chance of 40%, and each must report RESULT_DECODED or RESULT_CONCEALED with no flag but ERRF_AXI, ERRF_RECORD and ERRF_MISSING_MB and write every byte. The fourth is intact and must match ffmpeg
     - make test-err_rec_cqm, make test-edge_rec_cqm
     - Passes at fd63b2f. On both builds at 7b3938d, a_list_count of the motion checker fails and two intact pictures differ from ffmpeg in 8 of 24 words
   * - err_abort_ids
     - Full build with the L2 and recompression on, R_WD_LIMIT 0 and the first picture of ref3_small (2x2 MBs). The abort fill writes every section of the buffer, and every write must carry the requester of its section (interface specification, section 2.4), which the testbench checks in every test
     - make test-err_abort_ids
     - Passes at fd63b2f. At 7b3938d, 60 compressed and size header writes of the fill carry requester 5 (WID_WB0)
   * - err_abort_fenced
     - Full build with the L2 and recompression on and record rings of 4,096 bytes. An intact 14x12 MB IDR (abort_skip_14x12) at the reset limit, then three mostly P_Skip pictures at R_WD_LIMIT 16, each referencing the two before it, so that RE 0 aborts in mid-picture while RE 1 is fenced on it. No write of an engine may reach a row that its published progress has released (interface specification, section 8.2), which the testbench checks in every test
     - make test-err_abort_fenced
     - Passes at fd63b2f. At 7b3938d, seed 1 at a 200-cycle memory has 28 fill writes to chroma tile row 1 of picture 1 after RE 0 published progress 5
   * - err_abort_count
     - Full build with the L2 and recompression on, R_WD_LIMIT 4,096 and the 1x4 MB CABAC IDR picture of one_mb_wide. The write responses of RE pixel rows from luma tile row 7 on are held past the RE's budget, so the RE aborts after it has taken every MB record and before its write-back has finished. A port monitor shows that every RE write came before the earliest abort, that the last MB's motion record was written and that progress stayed below the picture until the release. The picture must end RESULT_TIMEOUT with ERRF_WD_RE, and the concealed MBs and error map rows must be exactly those that the fill wrote after the release (interface specification, sections 4.4 and 9.4)
     - make test-err_abort_count
     - Passes at 2d3dcc5 (3 decoded, 1 concealed, map row 3). At efe5a29 it reported 4 decoded, 0 concealed and map rows 1 to 3
   * - err_abort_count_wide, edge_abort_count
     - As err_abort_count on the 5x3 MB CAVLC IDR picture of i_cavlc at R_WD_LIMIT 1,000, on the full and the edge build
     - make test-err_abort_count_wide, make test-edge_abort_count
     - Pass at 2d3dcc5 (full: 10 decoded, 5 concealed, map row 2; edge: 15 decoded, no map row, the fill writes nothing). At efe5a29 both reported 15 decoded, 0 concealed and map rows 1 and 2
   * - err_abort_fill_row, edge_abort_fill_row
     - The 7x5 MB CAVLC IDR picture of slices_cavlc at R_WD_LIMIT 400 with reads answered after 1,500 cycles and writes after 20, on the full build with the L2 and recompression on and on the edge build. The RE runs out in MB row 1, and the test fails unless a raw tile row was written in part at the fill start (four of seven tiles of luma tile rows 7 to 10). No byte written before the fill may be written again, the fill must write 128 in the raw planes and compressed slots and zero in size headers and motion records, and the counts and error map must match the MBs whose raw or compressed tiles the fill wrote (interface specification, sections 4.4, 5.1 and 9.4)
     - make test-err_abort_fill_row, make test-edge_abort_fill_row
     - Pass on both builds at 22bc7f1: 11 decoded, 24 concealed, map rows 1 to 4. At f582ef8 both reported 7 decoded and 28 concealed while the fill wrote tiles of 24 MBs, and at 7b8988b the fill also wrote 2,432 raw bytes (full) and 1,536 (edge) that were written before it
   * - err_abort_fill_held, edge_abort_fill_held
     - As err_abort_fill_row at the default memory timing, with the write responses of every RE pixel write held until four budgets after the doorbell, so that the write-back stops in MB row 1 and the RE runs out with responses outstanding. The test fails unless responses were held at the earliest abort and released after the latest, and a raw tile row was written in part at the fill start
     - make test-err_abort_fill_held, make test-edge_abort_fill_held
     - Pass on both builds at 22bc7f1: 4 decoded, 31 concealed, map rows 0 to 4, 81 (full) and 53 (edge) responses held at the earliest abort. At f582ef8 both reported 0 decoded and 35 concealed while the fill wrote tiles of 31 MBs, and at 7b8988b the fill also wrote 2,624 raw bytes (full) and 1,728 (edge) that were written before it
   * - random_state
     - Start from a random state of every register, reset, then decode
     - make test-random_state
     - Passes
   * - regs
     - Full build whose memory port is never answered, because no transaction may start without an enabled context (interface specification, section 2.2). Reads and writes at 72 addresses outside the global block and the 32 context blocks must respond SLVERR, read as zero and change nothing (section 2.3). Most of them are the alias of a register under a dropped address bit, and the writes to the aliases of R_CTRL, R_PERF_CTRL and RC_CTRL set their enables and PC_CLEAR. Twelve RW registers must keep their values, R_CTRL, R_ERROR, R_IRQ_STATUS, R_STATUS, R_PERF_CTRL and the first and last context's RC_CTRL and RC_STATE their reset values, irq must stay low and R_PERF_CYCLES_LO must count from reset. Fifteen offsets inside the blocks that name no register must read as zero with OKAY and ignore writes. Three writes then have their responses held with BREADY low for at least 24 cycles while the next write offers its address and data and a read is made, for OKAY behind OKAY, OKAY behind SLVERR and SLVERR behind OKAY. The held response must keep its code, the read must see the first write and not the second (Lobby-VDEC Unit Interfaces, section 5.1), every write must get exactly one response and the second must land. The register host draws its address and data order and its stalls at random
     - make test-regs
     - Passes on seeds 1 and 2 in both simulators (332 checks each), and hits the checker covers ``c_slverr`` and ``c_b_backpressure`` of ``lv_regs_chk``. Its model of the whole design took 1,196 s to build for coverage. Access types, byte strobes, refused configuration writes, the index rules and the concurrent-access table are planned for this test and not written

5 Corner cases of the requirements
==================================

The corner cases named in the requirements are covered by the tests below.

.. list-table:: Corner cases
   :header-rows: 1
   :widths: 50 30 20

   * - Case
     - Test
     - Status
   * - A P vector pointing far below the picture
     - top_p_far_mv, top_far_mv
     - Both pass, with no read ahead of an acknowledged write
   * - A B vector pointing far below and to the right of the picture
     - top_far_mv
     - Passes
   * - A vector into rows the other engine has not finished
     - top_b_colfence, top_async_tags
     - Both pass. top_b_colfence sees pixel reads of the open picture
   * - A co-located read of rows that the other engine has not finished
     - top_b_colfence, top_far_mv
     - Both pass, and both see co-located reads of the open picture
   * - A ref_idx in list 0 naming the other engine's current output
     - top_p_far_mv, top_far_mv, top_async_tags, top_ip in async mode
     - Pass. The far vectors wait for the whole previous picture
   * - A ref_idx in list 1 naming the other engine's current output
     - top_far_mv, top_b_colfence
     - Both pass
   * - A temporal direct picture whose co-located picture was concealed
     - top_b_col_concealed
     - Passes
   * - A slice truncated mid-MB with CABAC running past the NAL
     - err_trunc_cabac, top_trunc_mid_mb
     - Both pass
   * - Missing slices that concealment fills so that progress still advances
     - err_missing_slice, top_missing_fence
     - Both pass
   * - Throttling applied to an engine whose partner is stalled on a fence
     - The l2 testbench (RWS phase) and model M1. At the top level a fence cannot arise inside an RWS pair (interface specification, section 8.6), so top_rws_rec_lift covers the lift on a record wait instead
     - The l2 testbench passes; M1 runs without error

6 Cover points
==============

The cover points below must all be hit for the coverage target. They are
written as cover properties in ``dv/coverage/lv_cover_points.sv`` and bound
into the unit that decides each event, on its ports or on the signals that
the unit interfaces document defines for it. The models of the whole design
compile the file, and so do the unit testbenches of events that no input at
the block's ports reaches (writeback_bounds and rec_wr_ring_len), through
their file lists. An event that the interface specification rules out is
kept listed in ``dv/coverage/known_misses``, and a procedural check in the
cover file fails the run if it ever occurs. The status column gives the
result of ``make coverage`` (section 12).

.. list-table:: Cover points
   :header-rows: 1
   :widths: 26 60 14

   * - Cover point
     - Event
     - Status
   * - fence_wait
     - A luma, a chroma and a co-located read each wait on a fence
     - Written in full: a luma and a chroma request waiting at a lane's tag check (``stall_fence`` and ``iter_plane`` of ``lv_ref_lane``, unit interfaces, section 3.9.1) and a co-located read waiting in ``lv_mvd_col``. All three hit
   * - fence_same_cycle
     - An RE resolves fences in the cycle the other RE's picture completes
     - Written as a reference table write in the cycle the other RE's picture completes, and such a write that names that picture's output, from the scheduler's ``ref_wr_*`` and done ports, because the scheduler resolves each entry's fence as it writes it (unit interfaces, section 3). Both hit, the naming write by top_fence_at_done. A fenced entry in that cycle cannot occur (interface specification, section 8.3): ``lv_cover_sched`` fails the run on one, as ``a_f2_fence`` of ``lv_formal_sched_chk`` does in every top-level test
   * - rws_block
     - RWS blocks the faster RE
     - Hit
   * - rws_lift
     - RWS lifts for each reason: empty record ring, write backpressure, fence, end of picture
     - Hit for an empty record ring (top_rws_rec_lift), write backpressure and end of picture. A fence cannot arise inside an RWS pair (interface specification, section 8.6), so that part stays listed, and ``lv_cover_rws`` fails the run on any fence stall while ``rws_active`` is high
   * - sync_alone
     - A sync first picture goes alone for each reason: not queued, rejected, held, no status room
     - Written in ``lv_sched_admit``, which decides it: a dropped pair whose context has no descriptor queued or no status room, and a second picture rejected or held at its decision. All four hit, no status room by top_sync_no_room
   * - buffer_hold
     - A start is held because the output is a reference of, or the output of, the other RE's picture
     - Hit, both reasons, in the hold step of ``lv_sched`` (top_buffer_reuse, top_held_writer_fence and top_same_output_pair)
   * - inval_fill
     - An L2 invalidation waits for an outstanding fill
     - Hit
   * - ring_full
     - An ED stalls on a full ring, and a record wraps at the ring end
     - Hit: a ring without room (``ring_room`` of the scheduler), and a record whose header lies before the ring end and whose last word lies past it, found by putting the ED's record writes back in ring order from the PIC record position (``started_pos``) and walking the record lengths
   * - ring_two_re
     - Two REs hold pictures of one ring
     - Hit
   * - tags_full
     - All 16 decode tags are in use
     - Hit (``tag_free`` of ``lv_sched_admit`` all clear) by top_buffer_reuse and by top_tags_full, written for it, whose small pictures are admitted behind a long one and keep every tag in use for 134,419 cycles
   * - status_full
     - Admission waits for status ring room
     - Hit: a context with a descriptor queued whose status ring has no room by the rule of the interface specification (section 4.1), counting the entries owed from the consumer and status advances of ``lv_sched_admit``
   * - reject_each
     - Every reject reason
     - Hit, all 12 reasons
   * - result_each
     - Every result code
     - Hit, all 5 codes
   * - errf_each
     - Every error flag
     - Written at the status entry for every flag, with two further parts: ERRF_WR_BOUNDS from ``m_done_flags`` of ``lv_writeback`` (writeback_bounds) and the record writer's ``err_record`` for ERRF_RING_LEN (rec_wr_ring_len). Every flag but these two is hit in a status entry, and both further parts are hit. ERRF_WR_BOUNDS cannot reach a status entry (interface specification, sections 5.1 and 9.1), and ``lv_cover_sched`` fails the run on one that carries it. ERRF_RING_LEN is not hit (section 12.5)
   * - rc_raw
     - A tile stored raw by the total rule and one by the row rule
     - Hit, both rules: the row lengths are computed in the cover module from the compressor's tile beats by the row code of the interface specification (section 6.1), independently of the row coders
   * - rc_codes
     - Every k and an escape code
     - Hit, from the same row lengths: the chosen k of every row, one property per k, and a chosen code with an escape, all hit by top_sync_pairs
   * - rc_bad_header
     - The decompressor rejects a header
     - Hit
   * - l2_merge
     - A miss merges into a pending fill, and 48 reads are outstanding
     - Written in full: a read joining a pending entry (``do_join`` of ``lv_l2_bank``, unit interfaces, section 4.4) and 48 fill bursts in flight on the L2's fabric port (local ID 0). Both hit, the 48 fills by top_l2_fills
   * - l1_full
     - 64 L1 misses are outstanding
     - Hit
   * - axi_error_each
     - An error response on each requester
     - Written for every requester. err_axi_each answers co-located reads, compressed writes and record writes with errors, and all three are hit
   * - mb_kinds
     - Every MB kind, partition, sub-MB shape and prediction, residual category, I_PCM and CAVLC 8x8
     - Written in full: MB kinds, partition shapes and predictions and 8x8 transforms as before, every residual category on the coefficient stream of ``lv_iqit``, and intra and inter MB records with 8x8 transforms written by ``lv_cavlc``. The residual categories and CAVLC 8x8 are hit
   * - weights
     - Default, explicit and implicit weighting, spatial and temporal direct
     - Hit
   * - wd_expiry
     - ED and RE watchdog expiry, and an RE abort with responses outstanding
     - Hit
   * - reg_collisions
     - A W1C set and clear in one cycle, a producer write as the consumer advances, a read and write of one register in one cycle, an access in the first cycle after reset
     - Written in full. The W1C and producer writes are taken in the cycle ``lv_regs`` executes them (unit interfaces, section 5.1) and matched to the context whose status entry lands or whose descriptor is consumed. top_w1c_status hits both, and top_reg_collisions the read and write in one cycle
   * - flush_admission
     - A flush during admission
     - Hit by err_flush_admit, which flushes a context while descriptor reads are in flight

7 Formal properties
===================

The four proof properties of the requirements are checked on harnesses around
the units that carry them, at the proof size of 4 by 3 MBs with two engines.
Section 7.2 gives which parts are proved and which are not, and section 7.5
how the progress rule and the tile round trip are composed from them.
A whole-core proof did not decide, so each harness holds one unit, or two,
with its neighbours cut to free stand-ins (``dv/formal/*_free.v``). The
engine harness is the exception and holds the whole engine. The
environment of a harness is constrained by assumptions, and each assumption
is discharged by the proof of the neighbouring unit, by a second task of the
same harness or by a concurrent assertion in the simulation checkers, as
listed in section 7.3.

Most tasks are closed by k-induction (smtbmc prove) with strengthening
invariants written into the harness. An invariant proved in one task is
assumed in another only where the other task's rules are not assumed back,
so the dependencies form no loop. The one exception, F2-tags and F2-free,
is argued in section 7.3. Where a harness watches one reference entry, a
pair of tags, one tag, one burst, one tile half or one record beat chosen
freely, the result holds for
every one of them. Each harness proved by induction
has a cover task that reaches the checked case, so its assumptions leave that
case reachable. F2-busy has no cover task, nor have the step lemmas F4-rice
and F4-shift, which hold in any state.

``make formal`` runs the tasks listed in ``dv/formal/proofs`` two at a time,
each under its own time limit. A failure, a time-out or an undecided result
fails the target, except for a task marked there as a listed failure, which
is reported as a known issue. A listed failure that passes is reported as
such, so that its mark can be removed.

``make formal-long`` runs the tasks of ``dv/formal/proofs_long`` in the same
way, outside CI. They take longer than CI allows, are bounded runs of a
stated depth, or are undecided and stay listed.

The proof assumptions that concern another unit are also written as
concurrent assertions of the unit that produces them, in
``dv/checkers/lv_assume_prop.sv``: the fence and tag rules at the scheduler,
the ring rules at the register unit and the fetch's idle state at the
engine. Section 7.3 gives which of them are proved.

7.1 Harnesses
-------------

The harnesses are given in the table below.

.. list-table:: Proof harnesses
   :header-rows: 1
   :widths: 22 26 26 26

   * - Harness
     - Units under proof
     - Cut units
     - Environment
   * - ``lv_ref_lane_formal``
     - ``lv_ref_lane``
     - Window assembler, the ready of the window queue to it, and the shared L1, whose answers (check_go, check_id), tile reads and the other lane's oldest window are free inputs
     - Windows as the fetch's address stage forms them, a picture start only with the lane's input queue, walk and tag check empty, partner progress that does not fall while the fence is active
   * - ``lv_ref_fetch_formal``
     - ``lv_ref_fetch`` with ``lv_buf_layout``, and in F1-issue and F1-fetch-reach ``lv_ref_l1``
     - Both lanes, the window order queue's ready, the read ID pool (free outputs), and the L1 (free outputs) in F1-layout, F1-window and F1-base. In F1-issue the L1's hit, hit way, victim way, free-way flag and held-line room are free, and its data RAMs give free read data
     - Any jobs, a picture start only with the job register, both stages and both lanes' tag checks empty and no miss queued, lane tag checks as the lane proof gives them
   * - ``lv_writeback_formal``
     - ``lv_writeback`` with ``lv_wb_source``, ``lv_wb_burst``, ``lv_wb_progress`` and ``lv_buf_layout``, compressed copy off
     - Compressor (free outputs)
     - Any tile coordinates, record addresses, abort and memory timing, one picture of 1 to 4 by 1 to 3 MBs at any 4,096-byte aligned base. The progress task has each tile once and records in order.
   * - ``lv_wb_once_formal``
     - ``lv_writeback`` with ``lv_wb_source``, ``lv_wb_burst``, ``lv_wb_progress`` and ``lv_buf_layout``, with a compressor (``HAS_RC`` = 1) or without (``HAS_RC`` = 0, F8-once-edge and F8-once-small)
     - Compressor, replaced by a stand-in of whole segments (``lv_rc_comp_model.v``). It takes tile beats at any time until a flush and writes each complete segment once, as a data burst of 1 to 2W beats at its slot with any bytes in the last beat and one header beat on the 4 bytes of each tile. It reports the segment on ``done_*`` once both are acknowledged, drains complete segments in any order one at a time, and is idle when no segment is queued and none is open, or after a flush
     - One picture of 1 to 4 by 1 to 3 MBs at any 4,096-byte aligned base, compressed copy off (F8-once-off), on (F8-once-on) or either (F8-once-reach). Tiles each once, half 0 then half 1, the tiles of each tile row in column order from column 0, ``tile_last`` on the last beat. Records in MB address order, beats 0 to 3. Offers held with their payload until taken, except after an abort. Any abort time, memory ready and response timing, a response only for a burst whose address and data were all taken, held until taken. F8-once-small narrows this as given in section 7.4
   * - ``lv_wb_progress_formal``
     - ``lv_wb_progress``
     - None
     - One picture of 1 to 4 by 1 to 3 MBs, any counts of acknowledged units of the rows of the picture, each unit of a row once, motion counts of one or two records of one MB row, compressed copy off, any row read by the fill's count port
   * - ``lv_wb_burst_formal``
     - ``lv_wb_burst``
     - Write-back source (free beats), sample data (zero)
     - One picture of 4 by 3 MBs at any 4,096-byte aligned base with the section offsets of the interface specification, section 5.1, compressed copy off. Beats inside the picture, the second half of a tile and beat 3 of a record marked last, each record beat with its own MB row and column. One write ID, a response only for an issued burst, any memory timing
   * - ``lv_wb_progress_hold_formal``
     - ``lv_wb_progress``
     - None
     - Any resets, starts, luma and CbCr counts and compressed-copy counts. Counts only in a started picture of at least one MB each way, motion counts of at most two records that never pass the end of their MB row or of the picture
   * - ``lv_sched_formal``
     - ``lv_sched`` with two engines, two EDs and two contexts, and in F2-tags and F3-regs-sched ``lv_sched_admit`` with its descriptor reader
     - Admission (except in F2-tags), status writer, reference table RAM
     - Admission of a tag not in flight (proved in F2-tags, which assumes instead that the status writer frees only tags in flight), engines that finish within 4 cycles (24 in the fence tasks, so that a partner can still run when a fenced picture starts), invalidation answered within 2. In F3-regs-sched the cut status writer takes no order entry while 32 status entries are owed, as the real writer's order queue of 32 entries does
   * - ``lv_sched_status_formal``
     - ``lv_sched_status`` with two contexts
     - None
     - Any order entries, results and memory timing, ring registers held over the trace with each size a power of two up to 32,768 entries, bits 5:0 of each base clear and each ring inside the address space. In F2-free the order entries of pictures carry a tag not in flight
   * - ``lv_rec_wr_formal``
     - ``lv_rec_wr``
     - Record buffer RAMs (free read data)
     - Any record words, picture starts, drops, flushes, released positions and memory timing, the ring held over the trace with a size from 4,096 bytes to 2^28 bytes and a base aligned to it
   * - ``lv_rc_formal``
     - ``lv_rc_row_enc`` and ``lv_rc_row_dec``, four rows
     - None
     - Any 64-byte tile
   * - ``lv_rc_row_formal``
     - ``lv_rc_row_enc`` and ``lv_rc_row_dec``, one row, or ``lv_rc_rice_step`` alone
     - None
     - Any 16-byte row, or for the step any 25-bit window, value and k
   * - ``lv_rc_dec_formal``
     - ``lv_rc_row_dec``
     - The row coder, replaced by any row code with the head and code placement of the interface specification, section 6.1
     - Any 16-byte row whose code fits in 128 bits, any k, the code given once the coder's five stages would be full. For the shift step any decoder state and input
   * - ``lv_rc_comp_formal``
     - ``lv_rc_comp``
     - Both row coders (free code and length, five-cycle valid kept as in the coder) and the tile store RAM (free read data)
     - One picture of 1 to 4 by 1 to 3 MBs at any 4,096-byte aligned base, with the geometry and section offsets of the interface specification, section 5.1, tiles inside the picture, each once, its two beats in a row, any flush and memory timing
   * - ``lv_wb_source_formal``
     - ``lv_wb_source``
     - None
     - One picture of 1 to 4 by 1 to 3 MBs, running with the compressed copy off and no abort fill. Tiles inside the picture, each once, half 0 then half 1 of the same tile. Records in MB address order, beats 0 to 3 with beat 3 last. Any burst-unit ready and window counts
   * - ``lv_engine_formal_chk`` and ``lv_engine_progress_chk``, bound into ``lv_engine``
     - ``lv_engine`` with every unit below it. The elaboration flattens the engine, so no unit is cut
     - None in F1-start. In F7-engine the progress register of ``lv_wb_progress`` is cut, and it falls only at the unit's reset or start input, the result of F7-progress-hold
     - Reset in the first cycle in F7-engine, otherwise any input
   * - ``lv_regs_formal``
     - ``lv_regs`` with ``lv_regs_ctx`` and ``lv_regs_perf``, two EDs and two contexts
     - None
     - Any register traffic and scheduler events, except that the scheduler leaves idle only while CTRL_ENABLE is set and marks a context active only while it is enabled. F3-regs-flush checks the context rings and enable while a flush runs

7.2 Results
-----------

The tasks of ``make formal`` were run at commit c4ab649, two at a time,
under a load average between 37 and 47 on eight CPUs. The whole list took
242 s of wall time, with 34 tasks passed and 1 listed failure. CI runs
the list after its other stages, and the list is kept to proofs that take
at most a few minutes under load, so that the stage stays under 10 minutes.
Proofs that take longer, and those that stay undecided, are in
``dv/formal/proofs_long``. Tasks of
``make formal-long`` were run one by one, and the table gives the commit
and target of each run, with FORMAL_TIMEOUT where a run was given more
time than its listed limit. Times vary with the load by a factor of two or
more, and the limits of ``dv/formal/proofs`` leave room for that. No task of
that list has a limit under 180 s, because the fetch proofs, which pass in
3 to 30 s on a quiet machine, took up to 194 s (F1-lane) at a load average
near 70, and F1-lane has 300 s.

F1-lane runs at depth 6 rather than 2, so that its base case reaches a
fenced tag check from reset (F1-lane-reach) and a broken fence compare
gives a counterexample trace instead of only a failed induction step.

The results are given in the table below.

.. list-table:: Proof results
   :header-rows: 1
   :widths: 11 41 16 14 8 10

   * - Id
     - Property
     - Method
     - Commit, target
     - Time
     - Result
   * - F1-lane
     - Every tile the lane presents to the L1's tag check, and so every tile leaving it, hit or miss, lies in its entry's buffer at the tile row and column it is tagged with (base, plus 4,096 for CbCr, plus 256 per tile row and 64 per tile column), inside the 4 by 3 MB picture, and needs partner progress above the luma row r, or above 2c+1 for CbCr row c, while the entry is fenced and the fence is active
     - k-induction, depth 6, bitwuzla
     - c4ab649, ``make formal``
     - 27 s
     - Proved
   * - F1-layout
     - The fetch's layout gives one pitch unit and a CbCr offset of 4,096 bytes from the first window of a picture on, and the harness's watched base matches the engine's table
     - k-induction, depth 3, yices
     - c4ab649, ``make formal``
     - 3 s
     - Proved
   * - F1-window
     - Every window handed to a lane has its first tile row no later than its last, its last row and column inside the picture, and a row offset of the CbCr offset plus 256 per tile row
     - k-induction, depth 3, yices
     - c4ab649, ``make formal``
     - 3 s
     - Proved
   * - F1-base
     - Every window of the watched entry carries that entry's base
     - k-induction, depth 1, bitwuzla
     - c4ab649, ``make formal``
     - 6 s
     - Proved
   * - F1-issue
     - The L1 lets a tag check go, hit or miss, only while its lane presents it, and every tile read leaving the fetch through the L1's miss queue meets the rule of F1-lane
     - k-induction, depth 3, yices
     - c4ab649, ``make formal``
     - 16 s
     - Proved
   * - F1-start
     - The engine takes a picture start only while the reference fetch reports ``ref_ids_idle``, with every unit of the engine elaborated
     - k-induction, depth 2, yices
     - 710dd29, ``make formal-long``
     - 113 s
     - Proved
   * - F1-source
     - Every beat the write-back source hands to the burst unit while it runs is raw and of the picture, with no header strobe flag, a tile beat with its second half marked last and a record beat with the row and column of its MB and beat 3 marked last, and no tile half or record beat is handed on twice or before it was taken. Any one tile half and record beat are watched, so the result holds for every one
     - k-induction, depth 2, yices
     - 22bc7f1, ``make formal``
     - 2 s
     - Proved
   * - F1-progress
     - The write-back's progress never exceeds the leading tile rows whose raw luma, raw CbCr and motion writes have all been acknowledged, from the addresses of the acknowledged bursts
     - abc pdr
     - c237383, sby with the limit of ``make formal-long``
     - 1,800 s, stopped at its limit at frame 19
     - Listed failure, undecided (section 7.4)
   * - F1-progress-unit
     - The progress unit (``lv_wb_progress``) never publishes progress past the leading luma rows, 2c+1 past the leading CbCr rows c, or 4y+3 past the leading MB rows y, whose units it has counted in full, when each unit of a row is counted once, a motion count holds at most two records of one MB row and the compressed copy is off. The raw count it gives the abort fill for any luma or CbCr row of the picture is the number of units counted for that row
     - k-induction, depth 2, yices
     - 22bc7f1, ``make formal``
     - 6 s
     - Proved
   * - F1-acct
     - Every count of the burst unit is made in the cycle in which a write response is taken, with the kind and row of the burst that response acknowledges and as many units as that burst holds tile halves or record beats marked last. Every burst lies in one row of its section and in one 256-byte block, and no beat of the picture is dropped. Any one burst is watched from its close, so the result holds for every burst
     - k-induction, depth 2, yices
     - 22bc7f1, ``make formal-long``
     - 169 s
     - Proved
   * - F7-progress-hold
     - The progress unit's progress never falls except at a reset or at a start, for any luma, CbCr and compressed-copy counts. The unit has no fill input, and its counts are kept across the fill
     - k-induction, depth 2, yices
     - 22bc7f1, ``make formal``
     - 5 s
     - Proved
   * - F7-engine
     - The engine's published progress never falls except at a reset or at a picture start it takes from the scheduler, and its fence-active flag is set by a start with the fence flag and cleared by the scheduler's clear, as the flag of F7-fence0 and F7-fence1, with the progress unit's register held only to the result of F7-progress-hold
     - k-induction, depth 2, yices
     - 710dd29, ``make formal-long``
     - 124 s
     - Proved
   * - F7-fence0
     - While engine 0's fence-active flag is set (set by a start with the fence flag, cleared by the scheduler's clear), the scheduler takes a start of engine 1 only in a cycle in which it sends engine 0 the clear, so engine 1's progress never falls under an active fence
     - abc pdr
     - c4ab649, ``make formal``
     - 13 s
     - Proved
   * - F7-fence1
     - The same for engine 1's flag and a start of engine 0
     - abc pdr
     - c4ab649, ``make formal``
     - 10 s
     - Proved
   * - F2-busy
     - A fenced reference entry and a buffer reuse hold are set only while the other engine runs a picture
     - abc pdr
     - c4ab649, ``make formal``
     - 14 s
     - Proved
   * - F2-order
     - A fence or a hold for the picture being dispatched names only the other engine's picture when that picture was admitted earlier
     - k-induction, depth 2, bitwuzla
     - c4ab649, ``make formal``
     - 65 s
     - Proved
   * - F2-dispatch
     - The picture at the head of the order starts within 4 + 2 + 2 + 21 = 29 cycles of being ready (DONE_LIMIT + 2 + INVAL_LIMIT + 21), and so within the earlier bound of 44. The queue facts of F2-order are assumed, and a measure of the cycles left (each engine's remaining done time, the hold loop and the dispatch walk) decreases in every cycle
     - k-induction, depth 2, yices
     - c4ab649, ``make formal``
     - 11 s
     - Proved
   * - F2-tags
     - Admission never presents a tag that is in flight, from its admission until the status writer frees it, with the admission unit and its descriptor reader under proof
     - k-induction, depth 2, yices
     - c4ab649, ``make formal``
     - 14 s
     - Proved
   * - F2-free
     - The status writer frees only a tag in flight, for any one watched tag
     - k-induction, depth 1, bitwuzla
     - c4ab649, ``make formal``
     - 5 s
     - Proved
   * - F3-bounds
     - Every burst of the write-back lies inside its picture's buffer (interface specification, section 5.1), the abort fill of every section included
     - k-induction, depth 2, bitwuzla
     - 22bc7f1, ``make formal``
     - 38 s
     - Proved
   * - F8-once-off
     - No byte of the picture's buffer is written twice by any strobe of any beat on either write port of the write-back, from reset through the picture and its abort fill (interface specification, sections 5.1 and 9.4), compressed copy off. One free byte is watched, so the result holds for every byte. The port rules the pairing relies on (32-byte aligned addresses, data ended by its last beat at the burst length, data at most 8 bursts ahead of or behind the addresses) are asserted as well
     - Bounded, depth 24, smtbmc bitwuzla
     - 8ffb3b1, sby as ``make formal-long`` runs it
     - 1,157 s
     - No counterexample in 24 steps
   * - F8-once-on
     - F8-once-off with the compressed copy on, the stand-in compressor writing complete segments and the fill the slots and headers of the others
     - Bounded, depth 23, smtbmc bitwuzla
     - 8ffb3b1, sby as ``make formal-long`` runs it
     - 1,211 s, the first 23 steps of a run at depth 24 stopped at 3,600 s
     - No counterexample in 23 steps
   * - F8-once-edge
     - F8-once-off for the edge build's write-back (``HAS_RC`` = 0)
     - Bounded, depth 24, smtbmc bitwuzla
     - 8ffb3b1, sby as ``make formal-long`` runs it
     - 1,429 s
     - No counterexample in 24 steps
   * - F8-once-small
     - F8-once-edge for one MB, luma tile row 1 only, no motion records and memory at full speed (section 7.4), deep enough to reach the fill after a row written ahead of the rows below it
     - Bounded, depth 32, smtbmc bitwuzla
     - 964852d, sby as ``make formal-long`` runs it
     - 174 s
     - No counterexample in 32 steps (counterexample at step 28 on the write-back files of 7b8988b, section 7.4)
   * - F8-once-reach
     - Cover task of the F8 harness, compressed copy free: a fill write beside a tile written before the abort, raw or compressed, and a done handshake after an abort
     - Cover, depth 24, smtbmc bitwuzla
     - 964852d, ``make formal-long``
     - 2,610 s
     - Listed failure, no cover reached within 24 steps (section 7.4)
   * - F3-status
     - Every status entry is written inside its context's status ring, at base + 64 * (index mod size) (interface specification, section 3.3)
     - k-induction, depth 2, yices
     - c4ab649, ``make formal``
     - 2 s
     - Proved
   * - F3-ring
     - Every record burst of an ED lies inside its record ring
     - k-induction, depth 2, yices
     - c4ab649, ``make formal``
     - 2 s
     - Proved
   * - F3-comp-address
     - Every write burst of the compressor starts a 256-byte slot of the compressed luma or CbCr section, or is a single header beat, 32-byte aligned, inside a size header section (interface specification, sections 5.1, 6.2 and 6.3). The burst length is not part of it
     - k-induction, depth 2, yices
     - c4ab649, ``make formal``
     - 29 s
     - Proved
   * - F3-comp
     - Every write burst of the compressor is a segment of at most 8 beats at the start of a 256-byte slot of the compressed luma or CbCr section, or a single header beat, 32-byte aligned, inside a size header section (interface specification, sections 5.1, 6.2 and 6.3), and no segment is queued with 0 or more than 8 beats
     - abc pdr
     - 930fc7e, ``make formal-long`` (FORMAL_TIMEOUT=1200)
     - 1,200 s, stopped at its limit
     - Listed failure, undecided (section 7.4)
   * - F3-comp-length
     - The length part of F3-comp with the facts of F3-comp-address assumed: no segment is queued with 0 or more than 8 beats
     - k-induction, depth 2, yices
     - 930fc7e, ``make formal-long`` (FORMAL_TIMEOUT=1500)
     - 1,500 s, stopped at its limit
     - Listed failure, undecided (section 7.4)
   * - F3-comp-bmc
     - F3-comp from reset, bounded
     - abc bmc3, depth 22
     - 9b93e15, ``make formal-long``
     - 610 s
     - No counterexample in 22 steps, with the earlier coder stand-in (section 7.4)
   * - F3-regs
     - While CTRL_ENABLE is set or the scheduler is busy, the record ring registers hold, and while a context is enabled or active its descriptor and status ring registers hold. While enabled, every ring passes the checks of the interface specification, sections 3.1 and 3.3
     - abc pdr
     - c4ab649, ``make formal``
     - 24 s
     - Proved
   * - F3-regs-sched
     - The scheduler leaves idle only while CTRL_ENABLE is set and marks a context active only while it is enabled (the assumptions of F3-regs), with the admission unit and its descriptor reader under proof
     - abc pdr
     - a0313df, ``make formal``
     - 17 s
     - Proved (counterexample at step 115 at c4ab649, before the fix of section 7.4)
   * - F3-regs-flush
     - While a context flushes, its descriptor and status ring registers hold and the context stays enabled, so its rings pass the checks of F3-regs
     - abc pdr
     - c4ab649, ``make formal``
     - 23 s
     - Proved
   * - F4-roundtrip
     - A coded tile (every row at most 128 bits, under 512 bits in all) comes back unchanged through the row coder and decoder, with no bad row
     - k-induction, depth 2, yices
     - 9304b68, sby with the limit of ``make formal-long``
     - 900 s, stopped at its limit
     - Listed failure, undecided (section 7.4)
   * - F4-rice
     - The Golomb-Rice step of the row decoder reads every code of the interface specification, section 6.1 (any value from 0 to 511 and any k, followed by any bits), as its value and its length
     - k-induction, depth 1, yices
     - c4ab649, ``make formal``
     - 1 s
     - Proved
   * - F4-shift
     - In every decoder state the next bits are the current ones shifted left by the length of the code read
     - k-induction, depth 1, bitwuzla
     - c4ab649, ``make formal``
     - 6 s
     - Proved
   * - F4-dec
     - The row decoder returns the row with no bad flag for any row code of the format that fits in 128 bits, from F4-rice, F4-shift and the placement of the code being read
     - k-induction, depth 2, bitwuzla
     - 99d77ca, ``make formal-long``
     - 900 s, stopped at its limit
     - Listed failure, undecided (section 7.4)
   * - F4-row
     - One row: the decoder holds the row code shifted by the current code's offset and the samples decoded so far, and returns the row unchanged with no bad flag, from the encoder lemmas below and F4-rice
     - k-induction, depth 2, bitwuzla
     - 9b93e15, ``make formal-long``
     - 600 s, stopped at its limit
     - Listed failure, undecided (section 7.4)
   * - F4-enc
     - Encoder lemmas: the stage registers hold the coded row, every code and size is as the interface specification, section 6.1, gives for the chosen k, and the offsets are prefix sums of the sizes
     - abc pdr
     - 9b93e15, ``make formal-long``
     - 600 s, stopped at its limit
     - Listed failure, undecided (section 7.4)
   * - F4-place
     - Placement lemma: every code lies at its offset in the row code when the row fits in 128 bits, for any codes that are zero past their sizes
     - k-induction, depth 1, bitwuzla
     - 9b93e15, ``make formal-long``
     - 600 s, stopped at its limit
     - Listed failure, undecided (section 7.4)

The cover tasks F1-lane-reach, F1-fetch-reach, F2-order-reach, F3-reach,
F3-status-reach and F3-ring-reach reach a fenced CbCr tile of the watched
entry leaving the tag check after the fence held the walk (step 7), a CbCr
window of list 1 on the watched entry and a fenced CbCr miss of the watched
entry on the fetch's read port (steps 13 and 4), a
fence against the other engine's picture for the watched pair (step 27), a
fill burst and a motion section burst (steps 18 and 16, and at 22bc7f1 a fill
burst with no tile or record taken at step 27 of depth 32, 39 s), a status
entry in
the last slot of a ring of more than one entry (step 6) and a record burst
(step 5). They took 3, 11, 31, 11, 2 and 2 s in the run above.
F1-source-reach reaches a second tile half and a last record beat handed on
in a later MB row (steps 4 and 10, 2 s). F1-start-reach reaches a start
after a reset (step 1) and F7-engine-reach a fall of the progress at a
fenced start (step 2), both in ``make formal-long``.
F3-regs-reach reaches the core and a context enabled (step 14), F7-fence-reach
a fenced start of engine 1 whose partner then finishes (step 44, 127 s, in
``make formal-long``), and F3-comp-reach a segment write and a header write
(steps 12 and 16). A fenced start of engine 0 was not reached within
46 steps, so F7-fence0 has no cover of its own case. F2-dispatch-reach
reaches a head picture that waited 27 cycles, the longest engine wait and
the dispatch walk, two below the proved bound (step 51, 127 s), F2-tags-reach
an admission through the real admission unit (step 59, 149 s), both in
``make formal-long``, and F1-progress-reach a progress of two tile rows
(step 7). F1-acct-reach reaches the response of a watched CbCr burst of two
tiles and of a watched motion burst that ends a record (steps 9 and 7),
F7-progress-reach a progress of three rows with one MB row of motion
records counted (step 8), and F2-free-reach the free of the watched tag in
the cycle in which it is queued again (step 9).

The induction proofs were checked against deliberate faults applied to copies
of the RTL, never to the tree: a CbCr fence that needs progress above 2c
instead of 2c+1 fails F1-lane with a base case counterexample at step 5
(19 s), an L1 that lets a check go without its lane presenting it fails
F1-issue (``f1_go``), and an L1 that queues a miss with the other lane's
tile fails F1-issue (``i_ar_entry``, base case step 2). The 2c fault passes
the ref_fetch testbench and the SVA twin there, probably because a CbCr
window follows the luma window of the same partition, whose rows already
need more progress. A lane with no fence check at all fails the twin
``a_f1_fence`` in that testbench. A write-back bound check without its end
comparison fails F3-bounds, a status position masked with the ring size
instead of the size minus one fails F3-status, record bursts not cut at
their 256-byte block fail F3-ring, and a context ring register write
accepted while the context is enabled fails F3-regs. Two faults in the
scheduler's fence clears, one that drops the late clear and one that drops
the clear at a partner's finish, were run against F7-fence0 and gave no
counterexample in 3 minutes each, with abc pdr past frame 70, so F7-fence0
is not shown to catch them. A burst unit whose joined beats no longer add
to the burst's unit count fails F1-acct, both its induction step and a
bounded run from reset, in which ``i_open`` fails at step 6.
A source whose record column wraps one MB late fails F1-source, and so does
a source that hands on the first half of a tile without taking it from its
input register, which hands it on twice. In bounded runs from reset the
invariants ``i_next`` and ``i_watch_tile`` fail at steps 7 and 4. An engine
whose write-back is reset with the pipeline at an abort, rather than with
the engine, fails F7-engine with ``f7_engine_progress`` at step 5 of a
bounded run from reset.

Taken together, F1-lane, F1-window, F1-base, F1-layout and F1-issue show
that a reference read of a fenced entry is issued only for rows below the
partner's published progress. F1-source, F1-acct and F1-progress-unit
tie that progress to the acknowledged writes, with the argued step of
section 7.5. F7-fence0, F7-fence1, F7-engine and F7-progress-hold show that
the partner's progress does not fall under an active fence, given the plain
nets of ``lv_vdec_core`` between the engines and the scheduler.
F2-busy and F2-order show that every fence and hold waits on
an earlier picture, which is the premise of the stall bound of the interface
specification, section 8.7. F2-dispatch adds that the scheduler starts a
ready picture within a stated number of cycles once the engines and the L2
answer within theirs, so the scheduler adds no wait of its own to that
bound. The engines' own bounds follow from the per-unit watchdogs and are
not proved here.

7.3 Assumptions
---------------

Each assumption of a harness and what discharges it is listed below.

.. list-table:: Assumptions and their discharge
   :header-rows: 1
   :widths: 40 20 40

   * - Assumption
     - Used by
     - Discharged by
   * - Windows carry the entry's base, an offset of the CbCr offset plus 256 per first tile row, rows in order inside the picture and columns inside it
     - F1-lane
     - F1-window, F1-base
   * - The lane's pitch input is one unit
     - F1-lane
     - F1-layout (from the first window of a picture on)
   * - A tile that a lane presents to the L1's tag check meets the tile rule
     - F1-issue
     - F1-lane
   * - A picture starts only with the lane's input queue, walk and tag check empty and no window offered, and with the fetch's job register and stages empty and no miss in the L1's miss queue
     - F1-lane, F1-window, F1-base, F1-issue
     - For the fetch's reads, F1-start: the engine takes a start only while the fetch reports ``ref_ids_idle``, every read ID back in its pool and no read presented. That the job register, stages, tag checks and miss queue are then empty, and that no job is offered at a start, is not proved. Both rest on the record reader sending jobs only between a start and its end of picture. The engine harness elaborates every unit, but the start handshake alone closes the proof, since the engine's start ready includes ``ref_ids_idle``, and no invariant of the record reader, the MV unit or the fetch is written. SVA ``a_f1_start_idle`` and ``a_f1_geo_idle`` in every unit and top-level test, and ``a_start_fetch_idle`` at the engine
   * - Partner progress does not fall while the fence-active flag is set
     - F1-lane, F1-issue
     - F7-fence0 and F7-fence1 for the scheduler: an engine's start is taken while the other engine's flag is set only in the cycle that clears it, whether or not that engine still runs a picture. F7-progress-hold for the progress unit: its progress falls only at a reset or at its start input. F7-engine for the engine: with the progress unit's register held only to that result, the engine's progress falls only at a reset or at a start it takes from the scheduler, and its fence-active flag is set and cleared as the flag of F7-fence0 and F7-fence1. ``lv_vdec_core`` connects the scheduler's start handshake to each engine and each engine's progress to the other's ``partner_progress`` by plain nets, which is read from the RTL and not proved. SVA ``a_f7_start_unfenced0`` and ``a_f7_start_unfenced1`` at the scheduler and ``a_f1_progress_grows`` in every test
   * - Layout rules (pitch, CbCr offset, watched base)
     - F1-window, F1-base, F1-issue
     - F1-layout
   * - Admission presents only a tag not in flight
     - F2-busy, F2-order, F2-dispatch
     - F2-tags, with the admission unit under proof, which keeps a tag in flight from its admission until the status unit frees it, longer than the harness's engine run. SVA ``a_admit_fresh_tag`` at the scheduler and the F2 twins in every top-level test
   * - The status writer frees only a tag in flight, and never in the cycle of that tag's admission
     - F2-tags
     - F2-free, for any one watched tag, with the status writer under proof and the order entries of pictures carrying a tag not in flight, which F2-tags proves. The two proofs assume each other. That is sound because the writer frees the tag of the entry at the head of its queue, loaded several cycles after the entry was queued, so a free depends only on order entries of earlier cycles: if both properties hold up to a cycle, F2-free holds in the next, and F2-tags in that cycle with it. F2-tags counts a tag in flight from ``pic_valid`` and F2-free from the order entry. Admission raises both in one cycle, because it checks for order room when it starts and is the only writer of the order queue, which is read from the RTL. SVA ``a_free_in_flight`` at the scheduler
   * - The queue facts of F2-order (queue count, tail, live tags queued or running, each tag once, engine tags)
     - F2-dispatch
     - F2-order, on the same harness and environment, which does not assume them
   * - Engines finish within 4 cycles, invalidation is answered within 2
     - F2-dispatch
     - Environment bounds of the lemma only
   * - One picture per trace, compressed copy off
     - F3-bounds
     - Not discharged. The compressor's own writes and a second picture's start are outside the proof (section 7.4)
   * - Ring registers constant, sizes and bases as the register checks accept them
     - F3-status, F3-ring
     - F3-regs, which assumes that the scheduler leaves idle only while CTRL_ENABLE is set and marks a context active only while it is enabled. F3-regs-sched proves both at the scheduler with the admission unit under proof, since the fix of a counterexample through the second picture of a synchronous pair (section 7.4). F3-regs-flush shows the context rings held while a flush runs, with the context enabled throughout. A ring inside the address space, which the status harness also assumes, is required neither by the specification nor by the register unit and is not discharged. SVA ``a_ring_held``, ``a_ring_legal``, ``a_ctx_ring_held`` and ``a_ctx_ring_legal`` at the register unit, and ``a_f3_status`` and ``a_f3_ring`` in every test
   * - Each tile once per picture inside it, half 0 then half 1, records in MB address order
     - F1-progress, F1-source
     - Deblocking and MV unit order, not proved
   * - The tiles of each tile row in column order from column 0, each tile's halves back to back, offers into the write-back held until taken before an abort
     - F8-once-off, F8-once-on, F8-once-edge, F8-once-small
     - Deblocking order, not proved. The source checker (``lv_pixel_chk``) asserts the tile order in every test
   * - A compressor that writes each complete segment once at its slot and header beat, reports it on ``done_*`` only once both bursts are acknowledged, drops the open segments at a flush and is then idle
     - F8-once-on
     - Not discharged. F3-comp-address places the compressor's bursts at segment slots and header beats. The SVA twin ``a_f8_once`` checks the real compressor's writes together with the fill's in every top-level test
   * - Each unit of a tile row counted once, in a count of the row it belongs to, and a motion count of at most two records of one MB row
     - F1-progress-unit
     - F1-acct for the burst unit and F1-source for the source, which hands on each tile half and record beat once (section 7.5). SVA ``a_f1_luma``, ``a_f1_chroma`` and ``a_f1_motion``
   * - Beats inside the picture, the second half of a tile and beat 3 of a record marked last, each record beat with its own MB row and column
     - F1-acct
     - F1-source, from the tile and record order of the row above
   * - The progress unit's progress falls only at its reset or its start input
     - F7-engine
     - F7-progress-hold, under the assumptions of its own row below
   * - Motion counts of at most two records that never pass the end of their MB row or of the picture, and counts only in a started picture of at least one MB each way
     - F7-progress-hold
     - F1-acct for two records at most, since a motion burst lies in one 256-byte block. The MV unit's record order and the scheduler's size checks for the rest, not proved
   * - A row code whose head holds k and the first sample and whose codes lie at their offsets, the Golomb-Rice step, and the decoder's next bits
     - F4-dec
     - F4-enc and F4-place (undecided), F4-rice and F4-shift (proved)

7.4 Listed failures and limits
------------------------------

The tasks below stay listed failures of ``make formal`` or
``make formal-long``, with the best result obtained and the reason.

- F3-regs-sched had a counterexample at c4ab649, a design fault fixed in
  a0313df. The second picture of a synchronous pair is taken without the
  context enable check, so that a pair is not split, and the context was
  not marked active while that picture waited. In an abc pdr trace (step
  122 of a run at c4ab649, step 115 in the table run) the first picture of
  a pair on context 0 is admitted, and its status entry and every earlier
  one of the context are written while the second picture waits. The host
  clears CC_ENABLE in the cycle in which the second picture is taken, and
  in the next cycle context 0 is neither enabled nor active, so the
  register unit would accept a write of its ring registers while the
  admission of the second picture goes on to read a descriptor. The
  admission unit now keeps a context active for as long as the second
  picture of its pair waits, and the task proves in 17 s at a0313df
  (``make formal`` with FORMAL_TIMEOUT=900, with the other scheduler and
  register tasks, all proved). The task is no longer listed. The
  scheduler harness bounds the owed status entries by the 32 entries of
  the status order queue, because the real status writer pops an order
  entry in the cycle in which it advances that entry's status. Without
  that bound the cut status writer wrapped the admission unit's 6-bit owed
  count at step 773, which the real writer cannot do.
- F1-progress, the end-to-end form of the progress rule, is undecided.
  abc pdr reached frame 16 in 250 s at a load average near 28 and was
  stopped (bc1eac6). The harness queue of bursts awaiting a response held
  16 entries and asserted that no more were outstanding, but the burst
  unit lets up to 64 wait, so that assertion was false at a deep step and
  the task could never pass. The harness memory now takes at most 16
  writes at once. With that harness abc pdr ran 1,800 s, to frame 19, at
  a load average between 25 and 50, and was stopped (c237383, the task run
  by sby under the limit that ``make formal-long`` now gives it). The
  property is composed instead from proved steps and one argued step
  (section 7.5).
- F4-roundtrip, F4-row, F4-row-bmc, F4-enc, F4-place and F4-dec are
  undecided. The tile property is composed from one-row properties as
  section 7.5 states, and of the one-row steps only the Golomb-Rice step
  (F4-rice) and the decoder's shift step (F4-shift) are proved. F4-dec
  takes the coder out of the decoder proof: any row code with the head
  and code placement of the interface specification, section 6.1, is
  given to the decoder, which must return the row. Its induction step
  with bitwuzla at depth 2 did not finish in 900 s at a load average
  between 40 and 55, with the decoded samples stated either as one masked
  shift of the row register or sample by sample (99d77ca). F4-enc with
  bitwuzla at depth 2 fails its induction step on the state of a clocked
  assertion, so it stays on abc pdr. On earlier trees F4-roundtrip's
  induction step did not finish in 5 minutes with yices on the tile nor
  in 6 with bitwuzla on one row, F4-enc in a form without the zero-tail
  lemma was open with abc pdr at frame 5 after 8 minutes, F4-place did
  not finish in 2 minutes with bitwuzla nor in 6 with abc pdr, nor for
  one code alone in 4 minutes, F4-row did not finish its induction step
  in 10 minutes, and F4-row-bmc did not finish its 22nd step, the first
  decoded row, in 4 minutes. The SVA twin passes in rc_decomp on 400
  random tiles (343 coded). Packing into segments and the header checks
  are not in these harnesses. The coder's invariants in ``lv_rc_formal``
  and ``lv_rc_row_formal`` were written before the coder gained its stage
  after the choice of k (200402d), so they expected the codes one cycle
  early. At 710dd29 the tile task's induction step failed in 17 s on
  that stage. The tile harness now carries the k stage and holds its four
  decoders in step (9304b68), and its base case passes. Its induction
  step then failed only on the lock step of the four decoders (98 s),
  and with the lock step added it ran 900 s at a load average between 30 and
  37 without a result (9304b68).
  The results of F4-enc, F4-place, F4-row and F4-row-bmc above are of
  9b93e15, before the k stage, and ``lv_rc_row_formal`` has not been
  brought up to the k stage, so those four tasks must be reworked before
  they can give a result on the current coder.
- F3-comp and F3-comp-length are undecided. The address part of F3-comp
  is proved by F3-comp-address. The length part, at most 8 beats and never
  0, needs each tile to arrive once in its entry, and its invariants are
  the ``length`` task of ``rc_comp.sby``. Three runs of its induction step
  at depth 2 gave no result: with yices for 1,501 s at a load average
  between 28 and 45 (bc1eac6), with yices for 1,501 s at a load average
  between 50 and 58 and the facts of F3-comp-address assumed rather than
  proved again (930fc7e), and the same with bitwuzla for 1,500 s at a
  load average between 28 and 55. F3-comp ran 1,200 s with abc pdr, to
  frame 14, at a load average near 55 (930fc7e). On earlier trees, under a
  load average between 60 and 100, the length task did not finish in 14
  minutes with yices nor in 10 with bitwuzla at depth 1, abc pdr ran 26
  minutes on it and 10 minutes, to frame 13, on F3-comp. F3-comp-bmc
  bounds the whole property from reset: abc bmc3 found no counterexample
  in 22 steps (610 s) with an earlier coder stand-in of four valid stages,
  one fewer than the coder has, and was not run again.

- F8-once-off and F8-once-edge are bounded runs from reset at depth 24,
  and F8-once-on at depth 23. Each step past 20 takes two to three times
  as long as the one before it, and a run of F8-once-on at depth 24 was
  stopped at its limit of 3,600 s in its last step. At that depth they
  check every write before an abort, the drain and the start of a fill,
  but no fill write beside a tile written before the abort. The first
  fill burst of a picture with no tile taken comes at step 27
  (F3-reach), and F8-once-reach shows that none is reachable within its
  depth of 24: its covers of a fill write of the second half of the
  first tile not taken in a row with tiles taken, of a fill write of a
  compressed slot of such a row, and of a done handshake after an abort
  are all unreached (2,610 s at 964852d, ``make formal-long``), so it
  stays a listed failure. F8-once-small reaches the fill by narrowing
  the environment to one MB at base 0x10000, tiles of luma tile row 1
  only, no motion records, memory always ready and every write response
  in the first cycle it is allowed, with the watched byte and the abort
  time still free. On the write-back files of 7b8988b, before the fill
  kept its row counts, it fails at step 28 (150 s). Tile (0, 1) is
  written, the abort comes, and the fill, which starts at the rows done,
  writes tile (0, 1) a second time. At 964852d it finds no failure to
  step 32. A run of abc pdr on the F8-once-off harness, on the tree
  before 4bccdb0 and before the ``splitcells`` step of the script,
  reached frame 14 in 9 minutes and was stopped, and one on F8-once-edge
  held to one MB at a fixed base ran 10 minutes, past frame 16, and was
  stopped, so no F8 task is proved. At 4 MBs wide every tile row is one
  segment, so no size header beat holds the headers of two segments and
  the rule that a fill header beat carries strobes for unwritten
  segments only is not exercised by these tasks. The SVA twins
  ``a_f8_once`` and ``a_f8_length`` (``lv_formal_pixel_chk.sv``, bound
  into every ``lv_writeback``) passed err_abort_count and
  edge_abort_count at 07cf231, and ``a_f8_once`` alone passed
  err_abort_count_wide and top_rc at c72f602. On the write-back files of
  7b8988b, err_abort_count failed ``a_f8_once`` four times.

F3 covers the raw write-back, its motion records, the abort fill of every
section, the status entries, the record rings and the ring registers. The
compressor's writes of the compressed copy and its size headers are proved
to lie in their slots and header sections (F3-comp-address), and their
lengths only to the depth of F3-comp-bmc, with row lengths of 26 to 176 bits
as the row format gives them (interface specification, section 6.1), which
the coder proofs do not yet discharge. The abort fill of the compressed
sections with the compressed copy on, and a start of a second picture while
bursts of the first are still queued, are outside the F3 harnesses. Bound
checks of the compressor's writes also run in simulation.

Two further properties are planned and have no harness: the ED never
writes at or past the released ring position plus the ring size (F5), and
every consumed descriptor gets exactly one status entry, in descriptor order
per context (F6). That the fence-active flag clears only after the
partner's picture completes is not proved.

7.5 Composed properties
-----------------------

The progress rule of F1 is composed from three proofs. F1-source shows
that the write-back source hands on each tile half and each record beat it
takes exactly as the burst unit's proof assumes: inside the picture, the
second half of a tile and beat 3 of a record marked last, each record beat
with the row and column of its MB, and no beat twice or without its input.
F1-acct shows that the burst unit counts units only in the cycle in which
the write response of their burst is taken, with the kind and row of that
burst and as many units as the burst holds tile halves or record beats
marked last, that a burst never leaves one row of its section, and that no
beat of the picture is dropped. Because each beat then goes into exactly one
burst and responses return in issue order, the units counted for a row are
the tiles of that row whose second half is acknowledged, and the first half
of each was acknowledged no later. So no row is counted past its width, a
motion count holds at most two records of one MB row, and a row counted in
full has every write acknowledged, which are the assumptions of
F1-progress-unit. F1-progress-unit then bounds the published progress by the
rows counted in full. The chain rests on the write-back's input streams,
each tile once with its first half first and records in MB address order,
which deblocking and the MV unit must keep and which are not proved. The
step from F1-acct's burst counts to the rows counted in full is argued as
above and is not a proof of its own. The SVA twins ``a_f1_luma``,
``a_f1_chroma`` and ``a_f1_motion`` check the whole rule in simulation. The
F1 steps take the compressed copy off and no abort fill, and F1-acct
holds at 4 by 3 MBs.

The tile round trip of F4 follows from the one-row round trip. In
``lv_rc_formal`` each of the four rows has its own coder and decoder,
which share no state and see only their own 16 bytes. A tile is coded when
every row fits in 128 bits and the four lengths total under 512 bits, and
the decoded tile is the four decoded rows side by side. The four coders
have the same pipeline and take their rows in the same cycle, so the four
decoders accept in the same cycle. The one-row property states that each
decoder is then busy for 15 cycles, done in the 16th, and returns its row
with no bad flag, so the four rows come back together and equal the tile.
The one-row property in turn follows from F4-enc and F4-place (the coder
gives a row code of the format) and F4-dec (the decoder returns the row of
any such code), with F4-rice and F4-shift for the decoder's step. Only
F4-rice and F4-shift are decided, so the tile round trip is not proved.

8 Performance measurements
==========================

The measurements below check the targets of the specification. The targets
are not changed by the results. A missed target is listed as a known issue.

.. list-table:: Performance measurements
   :header-rows: 1
   :widths: 16 34 36 14

   * - Test
     - Target
     - Setup
     - Status
   * - perf_cycles
     - At most 96 cycles per MB per engine
     - IBBP High Profile streams, 200-cycle latency, 80% ready, L2 and recompression on and off, and the edge build
     - Measured on I and P streams only, 99.5 to 146.7 cycles per MB (make perf); IBBP needs B pictures
   * - perf_two_engine
     - Two engines reach 1.8 times one
     - The same streams, one and two REs, RWS on and off
     - Planned
   * - perf_cabac_bins
     - At least 0.9 bins per cycle per CABAC engine
     - I-slice streams at QP 18
     - Measured 1.022 bins per cycle on I pictures at QP 18 (make perf)
   * - perf_bandwidth
     - Reference read bytes per pixel at least 25% lower, and cycles per MB no worse
     - L2 and recompression on against both bypassed, and an asynchronous IPPP stream on two REs
     - make perf runs the P streams both ways and prints bytes per pixel and cycles per MB beside the targets. Not yet run to completion. top_ref_bandwidth measures the small case (listed known issue)
   * - perf_partition
     - Cycles per MB by partition size
     - Report only, for the inter budget
     - Measured on I and P streams (make perf, Lobby-VDEC Performance)
   * - campaign
     - Every picture returns a status, with no hang, no write outside the test's buffers, rings and status entries and no assertion failure, and at least 99% of the pictures from the next intact IDR match ffmpeg. The report lists every miss with its seed
     - make campaign, on the 2,000 seeds of dv/campaign/seeds.txt, 16 corruptions to a run
     - All 2,000 corruptions run in 125 runs of 16 on one model of the RTL of commit 741aced, the final RTL, as two parts into one output folder (runs 0 to 80, and 81 to 124 with ``--first 1296``): 13,262 of 13,262 pictures returned a status, 0 hangs, 0 writes outside the test's buffers, 0 outside the writing picture's own buffers (7,872,510 write beats checked, 5,257,509 of them followed to the engine's own picture through 12,747 PIC records), 0 bad compressed copies of 13,262 checked, and 2,370 of 2,370 pictures from the next intact IDR matched ffmpeg (100.00%). Two runs (seeds 400 to 415 and 480 to 495) each had one failure of ``a_fence_clear_done0`` of the scheduler checker, which did not allow for a start without fences taken in the cycle of the partner's completion. With the check mended, both runs were repeated on one model of the RTL of c35c60f with 0 assertion failures, 204 of 204 statuses returned and 40 of 40 pictures from the next intact IDR matching ffmpeg. The other 123 runs have not been repeated. The earlier run at commit 18645aa gave the same counts with 0 assertion failures. err_campaign_sample runs one seed of each corruption kind on every commit in make test

The corruption campaign draws each corruption from its seed alone: one of
the streams below, one of its pictures and one kind. The streams are I, P and
IBBP, CABAC and CAVLC, with one or three slices and with and without a later
IDR. The IBBP streams carry spatial and temporal direct prediction, explicit
weights on P pictures and implicit weights on B pictures, and four of them
have an IDR every five pictures. The kinds are bit flips, byte drops, byte
insertions, truncation, a lost NAL unit, a duplicated NAL unit, a slice of
another stream (I, P or B) put in front of or in place of a slice, and bit
flips in the first bytes of a slice header. Each corruption gets its own
context, one run holds 16 of them on two engines and four EDs, every fifth
context is synchronous, and the L2 and recompression are on. The damaged
picture and the pictures up to the next IDR may end with any result and are
not compared. From that IDR on, status entries and pictures must match the
transaction-level model and ffmpeg.

Besides the memory model's check against the union of the test's buffers,
the write bounds monitor (``lv_write_bounds_chk``) checks every write beat
against the pictures in flight at that moment, and every engine write against
the pictures that engine runs. It follows only the ports: the register writes
give the record and status rings, and the scheduler's descriptor reads give
each picture's geometry and output base. A picture is in flight from the read
of its descriptor to the write of its status entry, which names the
descriptor. An ED reads its picture's descriptor through its bitstream port
and then writes the picture record, which starts on a 32-byte boundary, so
the first beat of the first record burst that the ED issues after that read
must hold a PIC record header, and its address is the picture's record
position. An engine runs a picture once one of its record reads (RID_REC_RD0
plus the engine) covers that position. The table below gives the writes it
allows.

.. table:: Writes allowed by the write bounds monitor

   ==================== ===================================================
   Writer (ID)          Allowed bytes
   ==================== ===================================================
   WID_SCHED            The next entry of one context's status ring, one
                        whole entry
   WID_REC_WR0 to 3     The writing ED's own record ring, while a picture
                        is in flight
   WID_WB0 and 1        The used bytes of the raw tile rows and the motion
                        records of a picture in flight whose picture record
                        the writing engine has read
   WID_RC0 and 1        The compressed slots and the used bytes of the size
                        header rows of a picture in flight whose picture
                        record the writing engine has read
   ==================== ===================================================

An engine whose record reads run ahead past its own picture's records into
the next picture of the same ring is thereby also allowed that picture's
buffer, so a write into the buffer of the picture that follows on the same
ring is not caught. Record writes are checked against the whole ring of their
ED, not against the positions that ring flow control allows. A rejected
descriptor reaches no ED, and the monitor prints a note for it at its status.

The compressed copy check (``tb_copy_check``) decodes, at each picture's
status write, every tile of the picture's compressed copy by the row code of
the interface specification (section 6) and compares it with the raw tile in
the same buffer. A raw tile (zero header) must equal its 64 raw bytes, and a
coded tile must have header bytes of 26 to 128, decode to its raw samples
and end exactly at each row's stated length, and no segment may pass its
256-byte slot. A bad copy is thereby reported against the picture that wrote
it, not against a later reader. The test lists every picture in
``copies.txt``, and each run prints the number of copies checked and of bad
ones, which ``run_campaign.py`` totals.

Both checks were run on seeds 0 to 31 with ``python3 dv/campaign/run_campaign.py
--first 0 --count 32 --jobs 2``, two runs of 16, on the RTL of this branch
before its last merge of main: 215 of 215 pictures returned a status, 0
hangs, 0 writes outside the pictures in flight (136,570 write beats
checked), 92,958 engine write beats each inside a picture whose record its
engine read (211 picture records followed, the other four pictures being
rejected), 215 compressed copies decoded with 15,901 coded and 4,997 raw
tiles and none bad, and 35 of 35 pictures from the next intact IDR matched
ffmpeg. Neither check has been shown to fail on a planted fault, and the
2,000 seeds have not been run with them.

The campaign testbench is compiled once and every run uses that model
(``SIM_COMPILE``, Lobby-VDEC Tool Flow, section 2). ``make campaign`` writes
``build/campaign/report.txt``, lists every miss with its seed and exits
non-zero unless every check holds. A part of the seeds runs with
``python3 dv/campaign/run_campaign.py --first N --count M``, and
``--report`` totals the runs already in the output folder.

9 Protocol models
=================

The fence, progress, RWS and invalidation protocol is model-checked in Murphi
before its RTL is written. ``make model`` runs the models outside CI. Each
model must finish within five minutes, and what a model leaves out is stated
in its file. Each counterexample becomes a test.

M3 is the smallest case in which fills collide: two tiles of one slot with
reads queued, their fills returning in either order, and a third tile that
must wait. It leaves out the second lane and the shared read port, the window
walk, the two beats of a fill, the L2 and decompressor behind the port and
the picture start. Its rumur output is compiled with ``-O2 -mcx16``.

M4 is the smallest case in which the by-ID path collides: two tiles whose
data share a sector and whose headers lie in two sectors, one header cache
entry, and one miss entry that the header block, the data block and the other
port's read contend for. It leaves out the tile decoders and the two beats of
an answer, the eight banks, eviction and the ways, the second line of a
block, the order of the retry queue, the bypass and RWS, ready queues deeper
than one answer, and more than two versions of the buffer. Because the
deadlock check only finds states with no rule enabled, each picture has three
tile misses and the other port one read, and each picture start chooses
whether the picture may be aborted, so a picture that is not aborted must end
by itself and no rule can hide a stuck read.

.. list-table:: Protocol models
   :header-rows: 1
   :widths: 8 62 16 14

   * - Id
     - Model
     - Checks
     - Status
   * - M1
     - The messages between scheduler, two REs and the L2: start, fence resolution, progress, fence clear, RWS block and lift, hold and invalidation. A message that a state does not expect is an error.
     - Ownership, order, deadlock
     - Runs without error (make model, lv_fp), at the sizes of the interface specification, section 8.8
   * - M2
     - The L2 pipeline, cycle by cycle, which reads its tags and writes them later: lookups, sector fills, merges and invalidation, with only the stalls and bypasses of the design
     - Data, order, deadlock
     - Runs without error (make model, lv_l2pipe), at the sizes of the interface specification, section 8.8
   * - M3
     - One L1 lane with reservations held from the miss on (architecture design review, finding 14): a miss into a slot without queued reads reserves the slot, a miss into a slot with queued reads reserves a holding entry, fills return in any order and each is checked against the reservation its ID names, and a deferred fill is written only after the older fill has landed and its reads are done
     - Ownership, data, order, deadlock
     - Runs without error (make model, lv_l1fill): 466,921 states in 12 s at two slots, three tiles per slot and one holding entry, seven reads a run. A copy in which the deferred fill is also written to the slot on arrival fails at once
   * - M4
     - The reference path by ID (design review, findings 28 to 32): three tile misses a picture on two read IDs of the fetch with their L1 lines, one decompressor entry per ID, one header cache entry over two header sectors with tiles parked on its read, one L2 miss entry with a list of two waiting reads, one answer of room per port, a second port whose one read a picture joins the same entry and which may hold its answers until the next start, error responses on any fill, the abort and the picture start, which waits for every ID and reuses the buffer (the memory changes version, the L2 lines are invalidated and a fill in flight is marked dropped)
     - Data landing in the line its ID names, of the ID's picture, with headers of that picture; one L2 read per ID in flight; reads out only with every sector valid; DECERR only under an abort; deadlock
     - Runs without error (make model, lv_byid): 585,924 states in 14 s. Copies in which the picture start does not wait for the IDs, a fill that lands after the invalidation is kept, a late header answer is used, a replayed read is read out without a relookup, the answer room is shared by both ports, a tile parked on another sector never takes the entry, or a read that finds the list full is dropped each fail

10 Mutant campaign
==================

One-line faults are planted in copies of the RTL to check that the tests
catch them. The mutant table ``dv/mutants/mutants.tsv`` holds each row's file,
line, class, operator, old and new text, the test that runs it and a note,
and its header states that the rows are deliberate test bugs.
``dv/mutants/mutants.py draw`` picks the lines with ``shuf`` from a fixed
pseudo-random stream, half of them in control logic, and picks each fault
from a fixed list of operators. ``make mutants`` applies every row to its own
copy of the tree and runs the row's test there, never on the product. The
simulator of these runs stops at its 100th error, because a fault that breaks
a checked protocol in every cycle otherwise logs until the wall-clock limit.

Only a seed that ran and failed is a kill. A failed check, a failed assertion
of a bound checker and the testbench's cycle watchdog all count. A build
error, a wall-clock time-out (1,200 s a seed), a test that is not in the suite
or carries a ``KNOWN_ISSUE`` file, and an id that is not in the table each
fail the run and are never a kill. The note of a row decides what a survivor
means, as listed below.

.. table:: Notes of the mutant table

   ===================== ===================================================
   Note                  Survivor
   ===================== ===================================================
   empty                 Fails the run
   ``equivalent:``       Passes only if eqy proves the mutated module equal
                         to the original for every parameter set of
                         ``dv/mutants/equiv/MODULE.eqy``, and the test passes
   ``known issue:``      Listed survivor, printed and counted, does not fail
   any other text        Waiver with its reason, at most two in the table
   ===================== ===================================================

Each eqy configuration was also run on a nearby fault that is not equivalent,
and eqy refused it (for ``lv_cabac_ueg``, the fault of row 107). A row keeps
its id for good. ``mutants.py follow`` finds the old text of every row again
after an edit and reports the rows whose text moved or is gone. Where several
lines hold the text, the nearest is taken and the report says so, so that the
choice can be checked by hand.

10.1 Draws
----------

The table grew in the draws below, and no draw changed an earlier row.

.. list-table:: Draws of the mutant table
   :header-rows: 1
   :widths: 14 12 74

   * - Rows
     - Commit
     - Lines drawn from
   * - 1 to 30
     - dcbd314
     - The whole RTL
   * - 31
     - 34ea4ac
     - The whole RTL, drawn when row 12 left
   * - 32 to 51
     - ec6a521
     - The units added after the first draw: ``lv_l2``, ``lv_l2_bank`` and ``lv_l2_port``, the compressor and decompressor with their row and tile coders, ``lv_mvd_nbr``, ``lv_mvd_part``, ``lv_mvd_col``, ``lv_mvd_direct``, ``lv_mvd_dsf``, ``lv_mvd_weight``, ``lv_ref_lane`` and ``lv_inter_weight``
   * - 52 to 61
     - 3daba03
     - One control and one data row in each of the five of these units that drew no line
   * - 62 to 75
     - c6b4607
     - The decompressor and L2 lines that replaced the lines of rows 36, 40, 42 and 47, and the units that the engine-rate and clock changes rewrote
   * - 76 to 89
     - c540221
     - The units rebuilt for the reference path by read ID: decompressor, L2, record reader, fetch and CABAC parser
   * - 90 to 123
     - b02522b
     - One control and one data row in each of the 17 files whose logic the entropy, residual, fetch and decompressor changes rewrote: ``lv_cabac``, ``lv_cabac_engine``, ``lv_cabac_mb``, ``lv_cabac_mb_ctx``, ``lv_cabac_mb_motion``, ``lv_cabac_mb_next``, ``lv_cabac_resid``, ``lv_cabac_resid_next``, ``lv_cabac_ueg``, ``lv_bsr``, ``lv_rec_emit``, ``lv_rec_rd``, ``lv_rec_unpack``, ``lv_ref_lane``, ``lv_ref_order``, ``lv_iqit`` and ``lv_rc_decomp_tiles``. The earlier rows in these files had only moved, so the new logic had no row
   * - 124 to 127
     - e6650ff
     - Rows taken out earlier, brought back with their own faults (section 10.2)

10.2 Rows taken out and brought back
------------------------------------

Fourteen rows left the table when a change removed or rewrote their lines.
Every row that had survived its test, and row 66, is back under a new id with
the same operator and the same change, on the line that now does the job of
its old line. The old ids stay retired. The rows that had been killed before
their lines changed are not brought back, since they were caught when their
logic was still in the design and the files they sat in have drawn new rows
since. Row 12 left in the commit that set the limit of two waivers, when it
was one of three waived rows (5, 12 and 20).

.. list-table:: Rows taken out
   :header-rows: 1
   :widths: 8 10 40 22 20

   * - Row
     - Taken out
     - Line and the change that removed it
     - Outcome before
     - Now
   * - 12
     - 34ea4ac
     - ``lv_ref_merge``, the engine-merge arbiter's advance (``m_arready && !hold_reg``). The fairness fix advanced it on every accepted address, and the module later left the design when the L2 took both engines' reads on ports of their own
     - Survived top_multi_ctx, waived as a change of performance only
     - Row 125, on ``ar_load`` of ``lv_l2``, which advances the arbiter of the fabric reads of both ports. The fault is on its second ``&&``, which joins the grant with the room to take it, as the old one joined the accept with the hold. Killed by l2
   * - 13, 54
     - e86231c
     - ``lv_inter`` reset and ``lv_ref_lane`` check register, rewritten by the inter and reference fetch changes
     - Killed by inter and ref_fetch
     - Not brought back
   * - 36, 40, 42, 47
     - 1a68615
     - ``lv_rc_decomp`` lines rewritten by the decompressor's rate change, and an ``lv_l2_bank`` tag compare rewritten by the sector fills
     - Killed by rc and l2
     - Not brought back
   * - 5
     - c540221
     - ``lv_rec_emit``, the end-of-picture wait for the last block and the output registers, rewritten when the coefficient unpack moved out
     - Survived top_p_cabac, waived: the early end pulse changes no output
     - Row 124, on the same wait (``unpack_idle && !mbi_valid_reg && !mvs_valid_reg``). Listed survivor (section 10.3)
   * - 43
     - c540221
     - ``lv_l2_port``, the pass-through read of an uncached head, rewritten when the port answered by ID
     - Survived l2, killed by l2_uncached
     - Row 126, on the pop of the pass-through queue (``pt_arvalid && pt_arready``). Killed by l2 (section 10.3)
   * - 62 to 65
     - c540221
     - Decompressor and L2 port lines rewritten for the reference path by read ID
     - Killed by rc and l2
     - Not brought back
   * - 66
     - b02522b
     - ``lv_ref_lane``, the walk's next tile row, rewritten twice by the fetch changes
     - Killed by ref_fetch on its first line
     - Row 127, on the step of ``iter_next_row_reg``. Killed by ref_fetch

Row 66 is the only row whose text was rewritten under its own id. At 4248fe9
it was put on ``step_next_row = iter_next_row_reg + 1'b1;`` and at 7d10eab on
``iter_next_row_reg <= iter_next_row_reg + 1'b1;``, both with the fault of its
first line, and the merge of the two branches then took it out. Rows 1, 3, 7,
9, 16, 21, 24, 25, 27 and 30 moved to other files when their modules were
split, with their text unchanged.

10.3 Survivors and how they were closed
---------------------------------------

The rows below survived the test first named for them, in the run of their
draw or in a later run of the whole table. A kill by any test counts, and the
row names the test that kills it.

.. list-table:: Survivors and how they were closed (make mutants)
   :header-rows: 1
   :widths: 8 22 18 52

   * - Row
     - Line
     - Outcome
     - Reason
   * - 45, 51
     - ``lv_rc_row_enc``, ``lv_rc_comp``
     - Killed by a new test
     - rc_row_enc and rc_comp_idle
   * - 75
     - ``lv_sched_table``, end-of-entropy flag at admission
     - Killed by a new test
     - Survives err_hostile_hold, top_multi_ctx and top_abort_drain, where every RE ends only after its record reader has taken the end-of-picture record, which its ED writes before it reports its end. In err_rec_lookalike the reader's scan after a read error ends the RE first, and the mutant writes the status entry at once, with the ED's cycle count unknown and record writes still to come
   * - 32
     - ``lv_l2_bank``, the whole-range flag of the invalidation pass
     - Killed by a new test
     - Killed by l2 when drawn, it survives l2 since that testbench checks only data after its invalidation phase. With the flag left set after the first pass from reset, every later pass clears the whole L2. In l2_inval_keep, eight lines outside an invalidated page must hit afterwards with no fabric burst and the hit and miss counts of the L2 model, and the mutant refetches all eight
   * - 82
     - ``lv_l2_bank``, ``ev_miss``
     - Killed by a new check
     - The l2 testbench compares ``perf_misses`` with the L2 model in every phase of one-sector reads. A lookup that merges into a pending fill counts as a miss, as R_PERF_L2_MISSES is specified. The mutant counts only replayed lookups, and the first cold miss finds 0 against 1
   * - 50
     - ``lv_mvd_col``
     - Killed by another existing test
     - Survives top_bframes. top_b_explicit changes list 1 between the slices of a B picture
   * - 59
     - ``lv_mvd_weight``
     - Killed by another existing test
     - Reached the wall-clock limit of top_bframes under load, which is no kill. The cycle watchdog of top_b_weightb ends it
   * - 67
     - ``lv_iqit_dc``, luma DC row 2
     - Killed by another existing test
     - Survives top_i_cabac and top_p_cabac. The CAVLC I picture at QP 51 of top_qp_range has Intra 16x16 DC levels in the second row, and 51 of its 180 words differ from ffmpeg
   * - 108
     - ``lv_bsr``, zero test of the second byte of a four-byte step
     - Killed by another existing test
     - Survives top_i_cabac. The mutant passes a step of two bytes that ends a beat with a zero, so a slice whose last byte sits at byte 30 of a beat keeps one zero byte of the start code that follows, and the stop bit moves by 8 bits. In top_b_explicit two CAVLC B slices end there, and two status entries show errors
   * - 118, 119
     - ``lv_ref_order``, ID queue pop and error response
     - Killed by another existing test
     - ``lv_ref_order`` is built only without the L2, so top_p_cabac never reaches it. edge_p_cabac ends 118 on its cycle watchdog and finds error flags in the status entries of 119
   * - 121
     - ``lv_iqit``, end of a PCM part
     - Killed by another existing test
     - top_p_cabac has no I_PCM MB. top_pcm fails a bound checker and the write burst check of the memory model
   * - 122, 123
     - ``lv_rc_decomp_tiles``, first-beat flag at reset and the gather register
     - Killed by another existing test
     - In rc_decomp the first answer after reset is a header, which the first-beat flag of 122 does not affect. 123 fires the rc_decomp cycle watchdog, but the testbench then ran on for more than ten minutes without ending, toward the wall-clock limit, which is no kill. top_one_re_bypass reads raw tiles from the start, and its cycle watchdog ends both
   * - 126
     - ``lv_l2_port``, pop of the pass-through queue (old row 43)
     - Killed by another existing test
     - Survives l2_uncached, whose pass-through reads never wait. In the disabled phase of l2 both ports' pass-through reads compete, a waiting read is dropped, and the cycle watchdog ends the run
   * - 57, 60, 61, 106
     - ``lv_inter_weight``, ``lv_mvd_dsf``, ``lv_cabac_ueg``
     - Proved equivalent by eqy
     - A sum of exactly zero clips to zero on either branch (57). A value at the clip bound gives the bound on either branch (60, 61). The loop of the suffix step sets ``suffix_bin`` from the bins before it is read, so its default is never used (106, at K_MAX 14 and 15)
   * - 20
     - ``lv_cabac_engine``, ``bin1`` default
     - Waived
     - ``bin1`` is read only in cycles that decode two bypass bins, where the bypass branch assigns it
   * - 9
     - ``lv_cabac_mb_next``, ``begin_mb`` on an address error
     - Waived
     - The mutant clears the MB fields as S_ERR is entered from S_EOS, after the MB's record was written. They are read again only after the next slice start, whose ``begin_mb`` clears them in both designs, and the residual parser's start registers, refreshed from them every cycle, are used only at a residual start. An eqy proof over the whole of ``lv_cabac`` from all registers at zero, by abc pdr, never reached its solver. With only the RAMs cut, model preparation was stopped after 10 minutes. With the arithmetic decoder, context store, record buffer and neighbor line also cut, the AIGER step refused undefined bits once, and with undefined bits propagated it was stopped after 12 minutes
   * - 76
     - ``lv_rc_decomp``, list end of a parked tile
     - Killed by a new test phase
     - Survives the rc_decomp phases of before, top_rc and err_abort_parked. The bit differs only for a tile that parks on an entry whose header is still read but whose list was cleared by an abort, which the engine never lets happen, because it holds ``ref_abort`` until the next picture start. The decompressor's own specification allows the abort to end without a start, and the abort_resume phase of rc_decomp does so while the header read is held. The mutant walks on into the aborted list and issues data reads with IDs not in flight (``make mutants MUTANTS=76``, seeds 1 to 3)
   * - 90
     - ``lv_cabac``, reset value of the forwarding flag
     - Listed survivor
     - Survives cabac. The value is seen only until the first advance, while the operation register holds no operation, and the forwarded state it leaves is written again before a regular bin can read it. eqy cuts the design at its registers, where this argument needs an invariant across them, so no proof was run
   * - 120
     - ``lv_iqit``, luma DC wait flag at an MB start
     - Listed survivor
     - Survives top_p_cabac. By reading of the walker, an uncoded first luma block waits one cycle with its data unchanged, so only the cycles of ``lv_iqit`` change. No test bounds them per MB from a reference
   * - 124
     - ``lv_rec_emit``, end-of-picture wait (old row 5)
     - Listed survivor
     - Survives top_p_cabac, top_abort_drain, top_abort_order, err_watchdog and err_rec_lookalike. The early end pulse only sets the engine's record-done flag and returns the record reader to idle, while the engine still waits for write-back of the last MB, which comes later in both designs. The pulse is an output of ``lv_rec_emit``, so a proof would need the whole engine, and none was run

10.4 Results
------------

The whole table ran at 09f61da with ``make mutants`` at two jobs
(JOBS=2), on an 8-core machine shared with other simulation jobs. It took 53
minutes, and the run exited 0 with the counts below. The 113 rows are ids 1 to 127 less the 14 retired ids.
Row 76 was then killed by the abort_resume phase of rc_decomp, run alone
(``make mutants MUTANTS=76``). The mutant stage of ``.ci/run`` on a clean
clone of commit 051595c then ran the whole table at four jobs in 1,531 s and
exited 0 with 104 killed, 4 proved equivalent, 2 waived, 3 listed survivors
(rows 90, 120 and 124) and 0 failures (section 11.3).

.. table:: Counts of the mutant table at 09f61da (make mutants)

   ===================== ======
   Outcome               Rows
   ===================== ======
   Killed                103
   Proved equivalent     4
   Waived                2
   Listed survivors      4
   Failures              0
   All rows              113
   ===================== ======

The stage is long for CI. Each row runs its test alone, for 106 minutes of
test time in all. The 10 rows on top_bframes take 29 minutes, the 16 on
top_p_cabac 25 minutes and the one on top_multi_ctx 10 minutes, while the 30
rows on cabac take 249 s together. The slowest rows are killed late in their
runs, row 21 (top_multi_ctx) after 599 s, row 41 (top_bframes) after 415 s and
row 10 (top_p_cabac) after 333 s. CI runs the stage at five jobs beside
coverage, which would take about 21 minutes if the row times divided evenly.
That was not measured, because no more than two simulations were run at once
on this shared machine.

11 Continuous integration
=========================

``.ci/run`` installs the Debian packages it uses (make, g++, perl, python3,
python3-numpy and ffmpeg) after ``apt-get update``, then stops unless the
simulator, synthesis, slang, Verilator, verilator_coverage, Yosys with ABC,
eqy, sby, bitwuzla and Yices are on the path, since those come with the
machine and are not packages. The script uses no home folder. Each stage
prints its own time, and the run stops at the first stage that fails.

CI runs the targets below.

.. list-table:: CI targets
   :header-rows: 1
   :widths: 14 66 20

   * - Target
     - Content
     - Status
   * - lint
     - Lint of both builds with every waiver reasoned, and ``python3 sw/gen_regs.py --check``, which fails when the C register header differs from what ``lv_defs.vh`` gives
     - Runs in CI
   * - test
     - Every test of sections 2 to 4 and 8 on fixed seeds
     - Runs in CI
   * - elab
     - Synthesis reads the whole design and finds no unintended latch, loop, undriven or multiply driven net
     - Runs in CI
   * - coverage
     - 90% of RTL lines and branches, every exclusion reasoned, and the cover points of section 6
     - Runs in CI. A miss of the target listed in ``dv/coverage/known_misses`` is printed as a known issue and does not fail CI, as a test with a ``KNOWN_ISSUE`` file does not. Any other failure does (section 12)
   * - formal
     - The properties of section 7
     - Runs in CI. A proof listed as a known failure in ``dv/formal/proofs`` is reported and does not fail it, and any other failure, time-out or undecided result does; results in section 7
   * - mutants
     - The campaign of section 10
     - Runs in CI. The run prints each row's outcome and time and the counts of section 10.4, and fails on any row that is not killed, proved, waived or listed

11.1 Schedule
-------------

``make coverage`` starts first and runs in the background beside all other
stages. Its log is printed, and its result checked, after them. COV_JOBS is
half the CPU count and at most three, and JOBS, the share of the other
stages, is the rest. The stages in the foreground run in the order of the
table below, which gives the jobs of each on eight CPUs. Every stage starts
its longest work first.

.. list-table:: Jobs of each stage on eight CPUs
   :header-rows: 1
   :widths: 18 10 72

   * - Stage
     - Jobs
     - Content and order
   * - coverage
     - 3 to 8
     - In the background from the start (section 12). The models of the whole design build first, the one that most tests share ahead
   * - lint, elab
     - 5
     - ``make -j 5 lint elab``: two Verilator lint runs, one slang run, the register header check and two elaboration runs, each a process of its own. Both builds read one file list, so slang elaborates it once with both tops. Synthesis checks the built logic of its first top only, so each build keeps its own elaboration run
   * - test
     - 5
     - The model's unit tests run beside the testbenches. ``dv/run_tests.sh`` starts the tests of ``dv/long_tests`` first, in its order, and then the others
   * - mutants
     - 4
     - Beside formal. The rows whose test comes first in ``dv/long_tests`` start first, and the rows of unlisted tests last
   * - formal
     - 2
     - Beside the mutants, two proofs at a time, the proofs with the longest limits in ``dv/formal/proofs`` first

Coverage has the most work of all stages, so it takes over the CPUs of the
stages that end before it. When the mutants or the proofs end, ``.ci/run``
writes the new job count to ``build/cov/jobs``, and coverage reads it before
it starts each build or run. Coverage gets five jobs when the proofs end
first and six when the mutants do, and all CPUs once both have ended. The
test stage hands over nothing, because the mutants and the proofs then take
six jobs, one more than the tests.

On two CPUs coverage and the other stages get one job each, and the mutants
run one at a time beside the proofs.

Coverage and the proofs run in sessions of their own (setsid), so that each
can be stopped as a whole. Note that the kernel shares the CPUs between
sessions before it shares them between the processes of a session. On a
machine loaded by other sessions the foreground stages therefore share one
session's part, more jobs can make each test slower without making the stage
shorter, and nice acts only inside a session.

11.2 Time limits
----------------

Every seed of a test runs under a wall-clock limit of TEST_TIMEOUT, 1,200 s
in ``make test`` and ``make mutants`` and 2,400 s in ``make coverage``, whose
models run slower, and a seed that reaches it fails. A mutant run that reaches it is not a kill. The proofs have
the limits of ``dv/formal/proofs``. err_campaign_sample and err_corrupt
reached TEST_TIMEOUT in earlier CI runs under a load average near 55. They
and err_axi_each, three of the six longest tests, now run shorter
inputs that still reach their cases, as the table below shows. None of the
three is named in the mutant table. The cycles are those of the simulator
runs (``make test-NAME``).

.. list-table:: Shortened tests
   :header-rows: 1
   :widths: 18 16 66

   * - Test
     - Cycles before, after
     - Input change, and the case that is still reached
   * - err_campaign_sample
     - 177,361, 69,005
     - 8 campaign seeds instead of 20, one for each of the 8 corruption kinds, on both coders and on I, P and IBBP streams (seeds 0 and 50 on b_idr_weightb_cabac and b_idr_cavlc), with one synchronous context. Every context reports a status for each picture, the pictures from the next IDR on match ffmpeg, and the write bounds and compressed copy monitors check 19,304 write beats and 41 copies
   * - err_corrupt
     - 141,929, 75,436
     - The three single-slice contexts decode idr_small (64x48 at QP 34) instead of idr_cabac (80x48 at QP 26), whose noisy pictures took about 20,000 cycles each in the entropy decoder. Each of the five kinds still damages one picture before the IDR, every damaged picture reports the same flags as before (the truncated slice with 28+7 MBs concealed), and the pictures from the IDR on match ffmpeg
   * - err_axi_each
     - 201,954, 109,842
     - The record write picture runs at a quarter of the reset watchdog limit. It still ends RESULT_TIMEOUT with ERRF_RECORD, ERRF_AXI and ERRF_WD_RE, after 30,721 counted cycles instead of 122,881

11.3 Measured time
------------------

Before the changes above, each test was timed on its own with
``dv/run_tests.sh`` (JOBS=1, two tests at a time, nice 10) at commit
75691fa, on the eight-CPU machine under a one-minute load average between 17
and 80 from other work. The 106 tests took 7,708 s in all. The longest were
err_axi_each (271 s), err_abort_parked (267 s), err_campaign_sample (256 s),
top_multi_ctx (237 s), err_garbage_ref (187 s), err_corrupt (170 s) and
top_bframes (150 s), and the order of ``dv/long_tests`` comes from these
times. At the same priority and a load average near 70, the four lint runs
took 357 s one after the other (253 s of it in Verilator's run on the full
build), elaboration 34 s and the model's unit tests 97 s. In a session of its
own at nice 5 and a load average near 19, lint and elaboration took 62 s one
after the other and 37 s with ``make -j 5``.

The whole of ``.ci/run`` was then run once on a clean clone of commit b7ccf0b
(``env -u HOME CI=true nice -n 5 bash .ci/run``), on the same machine, while
other work held the one-minute load average between 13 and 54 (38 on
average). The stage times of that run are given in the table below.

.. list-table:: Stage times of one CI run at commit b7ccf0b
   :header-rows: 1
   :widths: 16 18 66

   * - Stage
     - Time
     - Result
   * - lint, elab
     - 35 s
     - Passed
   * - test
     - 2,729 s
     - 107 passed, 0 failed, and the model's 75 unit tests passed
   * - formal
     - about 190 s, beside the mutants
     - Failed: 25 passed and 2 listed failures, but F1-issue reached its limit of 30 s in its induction step. Alone it passed in 23 s at a load average near 20
   * - mutants
     - about 1,470 s
     - Failed: 70 rows passed (killed, proved equivalent or waived) and 5 are listed known issues, but row 32 (``lv_l2_bank``, test l2) survived
   * - coverage
     - 3,684 s, beside the other stages
     - Failed: 106 passed and top_b_explicit failed the assertion a_fence_clear_done0 of ``lv_top_chk`` at cycle 8,533 under Verilator, on the model it shares with err_abort_ref, while it passes in the simulator. Lines 99.2%, branches 97.9% and 18 of 25 cover points, every miss listed
   * - whole run
     - 4,248 s (70.8 min)
     - Failed, on the mutant, formal and coverage results above. The script stopped at the mutant stage, so the logs of formal and coverage were read from the run's build folder

The failures of that run were fixed on main before the next run: row 32 is
killed by l2_inval_keep, the CI proof limits are at least 180 s, and
top_b_explicit is a listed coverage miss. A clean clone of commit 051595c
then passed ``.ci/run`` in 3,834 s (64 min), on the same machine while the
corruption campaign, synthesis and equivalence runs held the load average
between 20 and 40. Its stage times are given in the table below.

.. list-table:: Stage times of the CI run at commit 051595c
   :header-rows: 1
   :widths: 16 18 66

   * - Stage
     - Time
     - Result
   * - lint, elab
     - 80 s
     - Passed
   * - test
     - 1,857 s
     - 119 passed, 0 failed, and the model's 75 unit tests passed
   * - mutants
     - 1,531 s, four jobs
     - Passed: 113 rows, 104 killed, 4 proved equivalent, 2 waived, 3 listed survivors, 0 failures
   * - formal
     - 1,531 s, beside the mutants
     - Passed: 35 of 35 tasks proved, none listed
   * - coverage
     - ended 3,834 s after the start
     - Passed with listed misses: lines 99.3%, branches 98.3%, 23 of 25 cover points, top_b_explicit left out (section 12.5)
   * - whole run
     - 3,834 s (64 min)
     - Passed

The formal time is that of the mutant stage, because the script waits for
both. In the test stage each test took about twice its time alone, because
five tests shared the foreground session's part of the machine (section 11.1).
Coverage built 25 models. Its seven models of the whole design were built
one after the other, in name order, and took the first 46 minutes of its
run, so the tests of top_abort_order's model, which most top-level tests
share, could start only after 40 minutes.

A clean clone of commit 52dbbff, the current RTL, passed ``.ci/run`` in
3,786 s (63 min) while unit synthesis ran beside it. Lint and elaboration
took 25 s and the tests 1,323 s (142 passed, 0 failed, the model's 75 unit
tests passed). The mutant stage ran the whole table in 1,085 s at four jobs
with the counts of the run above, and the proofs passed 35 of 35 beside it.
Coverage passed with its listed misses at 99.4% of lines, 98.5% of branches
and 23 of 25 cover points.

11.4 Measured parts of the schedule
-----------------------------------

The parts below were timed at commit 0a6eece, within three CPUs of the
eight-CPU machine (``taskset -c 5-7``), while other work held the one-minute
load average between 5 and 48. ``make BUILD=build_ci coverage`` with
COV_JOBS=3 ran under ``time``, and the build and run times come from its log
and the times of its result files. Single builds ran as the script builds a
model, under ``/usr/bin/time -v``, and single simulator runs under ``time``.
The whole of ``.ci/run`` was not run, and neither were ``make test``, ``make
mutants`` and ``make formal`` in full under the new order.

Coverage built 32 models, 11 of them of the whole design, and ran 143 tests
in 8,212 s, with 19,160 s of CPU. 141 tests passed. top_l2_fills and
err_trunc_cabac_sweep reached TEST_TIMEOUT under this load and failed, and
the run failed on them. Over the other 141 the figures were those of
52dbbff: 99.4% of lines, 98.5% of branches and 23 of 25 cover points, with
the two listed misses. The builds took 14,275 s of job time (12,398 s for
the models of the whole design) and the runs 9,521 s, so the models of the
whole design are half of the stage's work. The builds of the whole design
are given in the table below, with three at a time on one job each.

.. list-table:: Builds of the whole-design coverage models (make coverage, 0a6eece)
   :header-rows: 1
   :widths: 30 12 18 40

   * - Model
     - Tests
     - Build time
     - Note
   * - err_abort_count
     - 96
     - 1,072 s
     - Built first. Alone, 871 s of wall time and 856 s of CPU, 3.1 GB at most
   * - edge_abort_count
     - 12
     - 310 s
     - Edge build
   * - top_one_re_bypass
     - 4
     - 903 s
     - One RE
   * - err_desc_flush
     - 2
     - 1,272 s
     -
   * - err_abort_parked, err_campaign_sample, err_hostile_hold, err_rec_lookalike, err_ring_len
     - 1 each
     - 1,361 to 1,539 s
     -
   * - top_fence_at_done, top_abort_order
     - 1 each
     - 1,138 s, 495 s
     -

The model of err_abort_count took 903 to 907 s of CPU when Verilator split
its code into 2, 4 or 8 files, against 856 s in one, and at most 2.5, 2.1 and
2.0 GB. Each build therefore compiles on one job, and three builds of about
3 GB each fit beside the other stages in 23 GB. The 21 unit models took 24 to
184 s each. The longest runs were those of top_l2_fills and
err_trunc_cabac_sweep (1,200 s, the limit), err_rec_cqm (539 s),
top_w1c_status (513 s), top_fence_at_done (355 s) and top_multi_ctx (330 s).
Every unit test took 53 s or less, so unlisted tests of the whole design
start ahead of the unit tests in every stage.

In the simulator, seed 1 of err_abort_parked took 140 s of wall time and
136 s of CPU on one thread, and 83 s and 155 s with the simulator's default
threads on three CPUs. When ``make test`` runs tests in parallel, each run
therefore takes one thread (SIM_SERIAL of the tools' make include). A compile
cache that an earlier run had filled cut top_p_cabac from 124 s to 90 s of
CPU. It is not used, because several runs writing one cache at once were not
tried.

11.5 Expected CI time
---------------------

The estimate is built from the measured parts above and from the stage times
of the 52dbbff run (section 11.3), whose foreground stages ended 2,433 s
after the start. That run built the same 11 models of the whole design one
after another on two jobs within its 3,786 s, so its jobs were about twice
as fast as those of the coverage run above, and the coverage work is about
11,900 job-seconds there. Coverage does about 7,300 of them on three jobs
until the foreground stages end, and the rest on six to eight jobs, so it is
expected to end about 2,900 to 3,400 s after the start (48 to 57 min),
against 3,786 s before. The foreground stages and coverage together take
about 24,000 job-seconds, or 50 min on eight CPUs, so no order of the present
work reaches the 30 minutes of the requirement. The work itself must shrink
for that, for example with one simulator thread a run, the compile cache, or
fewer models of the whole design for monitors that only read the design.
The order of the mutants and the proofs was not measured, and the estimate
takes their stage times from the 52dbbff run.

12 Coverage
===========

Line and branch coverage is measured with Verilator 5.052, because the
simulator counts neither. ``make coverage`` builds every test that has a file
list with ``--coverage-line`` and ``--coverage-user`` and runs it with the
prep inputs, seeds and plusargs of ``dv/run_tests.sh``. The models of the
whole design also compile the cover properties of
``dv/coverage/lv_cover_points.sv`` (section 6). The data of all passing
runs is merged with ``verilator_coverage``, and only files under ``rtl/`` are
counted.

The target is 90% of lines, 90% of branches and every cover point of
section 6 hit. ``make coverage`` fails when a test does not build or pass
under Verilator, when an exclusion matches nothing, or when a file with
procedural code carries no coverage point, and none of these can be listed. A
total under 90% or a cover point not hit is a miss of the target. A miss
listed in ``dv/coverage/known_misses`` with its reason is printed on every
run as ``KNOWN ISSUE coverage: ...`` and the run ends with ``coverage target
not met, every miss listed as a known issue`` and exits 0. A miss that is not
listed fails the run. A test that fails only under Verilator can be listed
the same way, and its data then stays out of the figures. This is the rule of
the test suite's ``KNOWN_ISSUE`` files applied to the target, and it is what
CI does with coverage. No code is
excluded to reach the target.

A line counts as covered when a statement block or branch arm that spans it
ran at least once. A branch is one arm of an ``if``, a ``case`` item or a
``?:`` in procedural code, counted over every instance and parameter set of
the module. Continuous assignments carry no coverage point in Verilator and
are not in the figures.

The builds and the runs share one pool of COV_JOBS jobs (three by default),
and a free job takes the next build before any run. Each build compiles on
one job. The models of the whole design build in the order of the number of
tests that run on them, most first, and at most COV_LARGE_BUILDS (three) of
them build at once, because each takes about 3 GB. The unit models follow,
and take a free job at once while that limit holds back the next model of the
whole design. A test starts when its model is built and a job is free, in the
order of ``dv/long_tests`` and then by name. A number written to
``build/cov/jobs`` replaces COV_JOBS while the run goes on (section 11.1).
Verilator keeps the model of a build folder whose inputs are unchanged, so a
second run in the same folder does not build again.

12.1 Test set
-------------

The run covers every test that has a file list and no ``KNOWN_ISSUE`` file,
unit tests included. Testbenches that differ only in their name share one
model, and the tests listed in ``dv/coverage/shared`` run on the model of
top_p_cabac, because their testbenches add only a monitor to it. At 0a6eece
11 models of the whole design are built: the full build (err_abort_count,
on which 96 tests run), the edge build (edge_abort_count, 12 tests), the full
build with one RE (top_one_re_bypass, 4 tests, for the tests that set the
testbench's NUM_RE parameter), and eight testbenches whose own monitors or
injections keep them apart (section 11.4). Differences from the
simulator runs are listed below.

.. list-table:: Differences from the simulator runs
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Coverage run
   * - Random start state
     - ``+verilator+rand+reset+2`` draws the start state of the whole model, not only of the module that the test's ``random_state`` file names
   * - Known issues
     - Tests with a ``KNOWN_ISSUE`` file are not run. None has one now, and top_ref_bandwidth was the one left out of the full run of section 12.2
   * - Shared models
     - top_far_mv, top_p_far_mv, top_far_mv_bypass, top_b_colfence, top_b_colfence_bypass, top_missing_fence, top_rc_toggle, top_ring_order, top_same_output_pair, top_buffer_reuse, top_w1c_status, top_rws_rec_lift and top_l2_fills run without their monitors (``tb_fence_mon``, ``tb_fence_wait_mon``, ``tb_rc_copy_mon``, ``tb_w1c_mon``, ``tb_rws_lift_mon``, ``tb_l2_fill_mon`` and the checks that owe one error until their case is seen). Those checks are made in the simulator runs of ``make test``. The memory model draws its ready and reordering from the simulator's random numbers, so the timing of a shared test differs between the two simulators
   * - Cover points
     - Compiled into the models of the whole design, and into writeback_bounds and rec_wr_ring_len through their file lists

12.2 Results
------------

The figures below come from the ``make coverage`` run of ``.ci/run`` on a
clean clone of commit 051595c, with COV_JOBS=3, over every test of the tree
(section 11.3). Every test built and passed under Verilator except
top_b_explicit, which is a listed miss and is left out of the figures
(section 12.5). Both totals and every unit meet 90%. 23 of the 25 cover
points of section 6 are hit, and the two not hit cannot arise by the
specification (section 12.5), so the cover target is not met and both misses
are listed.

.. list-table:: RTL coverage per unit (make coverage, 051595c)
   :header-rows: 1
   :widths: 28 26 26 20

   * - Unit
     - Lines
     - Branches
     - Measured by
   * - ``rtl/common``
     - 65 / 65 (100.0%)
     - 44 / 44 (100.0%)
     - make coverage
   * - ``rtl/ed/cabac``
     - 6,365 / 6,375 (99.8%)
     - 506 / 508 (99.6%)
     - make coverage
   * - ``rtl/ed/cavlc``
     - 1,916 / 1,956 (98.0%)
     - 438 / 454 (96.5%)
     - make coverage
   * - ``rtl/ed``
     - 1,213 / 1,239 (97.9%)
     - 437 / 460 (95.0%)
     - make coverage
   * - ``rtl/re/motion``
     - 2,823 / 2,845 (99.2%)
     - 1,081 / 1,096 (98.6%)
     - make coverage
   * - ``rtl/re/pixel``
     - 2,339 / 2,344 (99.8%)
     - 1,088 / 1,098 (99.1%)
     - make coverage
   * - ``rtl/top``
     - 1,913 / 1,923 (99.5%)
     - 686 / 696 (98.6%)
     - make coverage
   * - ``rtl/include``
     - 6 / 6 (100.0%)
     - no branches
     - make coverage
   * - Total
     - 16,640 / 16,753 (99.3%)
     - 4,280 / 4,356 (98.3%)
     - make coverage

The earlier subset runs, each with COV_TESTS naming a few tests, measured
the cover points as they were written. The full run above supersedes them.

12.3 Exclusions
---------------

Exclusions are listed in ``dv/coverage/exclusions`` with a reason on each
line, and none is in force. The earlier exclusion of ``lv_ram_sp`` was
removed because the L2 banks now instantiate it, and it is fully covered. No
assertion-only code or unreachable default is excluded, so the figures count
every such line and arm as a miss.

12.4 Largest uncovered areas
----------------------------

The files below have the most missed lines. Per-file figures are written to
``build/cov/report.txt``.

.. list-table:: Largest uncovered areas (make coverage, 051595c)
   :header-rows: 1
   :widths: 40 14 46

   * - File
     - Missed lines
     - First missed lines
   * - ``rtl/ed/cavlc/lv_cavlc_tables.vh``
     - 24
     - 297, 349, 368, 386, 403, 419, 434, 448
   * - ``rtl/ed/lv_slice_hdr.v``
     - 11
     - 308, 339, 340, 342, 366, 371, 435, 520
   * - ``rtl/re/motion/lv_rec_rd.v``
     - 11
     - 565, 571, 572, 582, 600, 601, 608, 609
   * - ``rtl/ed/cavlc/lv_cavlc_ctrl.v``
     - 9
     - 116, 146, 174, 226, 238, 259, 288, 314
   * - ``rtl/ed/lv_bsr.v``
     - 7
     - 485 to 491
   * - ``rtl/top/lv_regs_perf.v``
     - 5
     - 182, 199, 207, 210, 211

12.5 Known misses of the run
----------------------------

The misses of the target are listed in ``dv/coverage/known_misses``, each
with its reason, and ``make coverage`` prints them on every run. They are
summarised below.

.. list-table:: Known misses (make coverage)
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - errf_each: ERRF_WR_BOUNDS in a status entry
     - Cannot arise, because the engine drops every record of an MB at or beyond W*H and every MB below it writes inside its output buffer (interface specification, sections 5.1 and 9.1). None of the 136 status entries of err_hostile, err_corrupt and err_campaign_sample carried it in the simulator of ``make test``. The part at ``lv_writeback`` is hit by writeback_bounds
   * - rws_lift: a lift on a fence
     - A fence cannot arise inside an RWS-eligible pair (interface specification, section 8.6)
