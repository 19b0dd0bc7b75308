.. ==========================================================================
.. units.rst : unit boundaries and internal streams
.. ==========================================================================

=======================================
Lobby-VDEC Unit Interfaces
=======================================

1 Conventions
=============

Every unit runs on ``clk`` and the synchronous active-low ``rst_n``. Field
positions, widths and codes named here in capitals are the macros of
``rtl/include/lv_defs.vh`` without their ``LV_`` prefix. A stream is a
valid/ready pair with its payload. A transfer takes place in a cycle in which
both are high. A valid, once asserted, is held with a stable payload until the
transfer, unless the unit's reset is asserted in the cycle in which it was
offered. An offer is then withdrawn in the next cycle.

The engine's flush is a reset of this kind. After an abort has taken every
outstanding read response, the engine asserts the reset of its pipeline units
for one cycle, and every stream between them is emptied at once. The record
reader and the write-back keep ``rst_n`` across the flush. The record reader
must not withdraw an offer at it, while the offers into the write-back may be
withdrawn from the flush on, because their producers are flushed and the
write-back is then in its abort fill. The bound checkers hold every stream to
this rule.

1.1 Internal memory ports
-------------------------

Every unit that touches memory has one or more memory ports. A port is an
AXI4 subset with 256-bit data, 40-bit addresses, INCR bursts of full-width
beats and a 2-bit local ID. The fabric prefixes the local ID with the
requester index to form the 6-bit ``m_axi`` ID. The signals of a port with
prefix ``m_x`` are listed in the table below. A read-only port has only the AR
and R groups, and a write-only port only AW, W and B.

.. table:: Memory port signals

   ========== ============================================== =====
   Group      Signals                                         Width
   ========== ============================================== =====
   AR         m_x_arvalid, m_x_arready                        1
   AR         m_x_araddr                                      40
   AR         m_x_arlen (beats minus one)                     3
   AR         m_x_arid                                        2
   R          m_x_rvalid, m_x_rready, m_x_rlast               1
   R          m_x_rdata                                       256
   R          m_x_rresp                                       2
   R          m_x_rid                                         2
   AW         m_x_awvalid, m_x_awready                        1
   AW         m_x_awaddr, m_x_awlen, m_x_awid                 40, 3, 2
   W          m_x_wvalid, m_x_wready, m_x_wlast               1
   W          m_x_wdata, m_x_wstrb                            256, 32
   B          m_x_bvalid, m_x_bready                          1
   B          m_x_bresp, m_x_bid                              2, 2
   ========== ============================================== =====

Every burst stays inside one 256-byte aligned block (MEM_BLOCK_BYTES), so it
has at most 8 beats and never crosses a 4 KB boundary. Addresses are 32-byte
aligned. Read data returns in order within one local ID and in any order across
local IDs. A write burst's data may be presented before, with or after its
address. An error response is returned to the port, and the unit uses zero data
and records ``ERRF_AXI`` for its picture.

1.2 Ring positions
------------------

A record ring has a power-of-two size between RING_MIN_BYTES and
2^RING_MAX_LOG2 bytes and a base aligned to its size. Positions on a ring are
free-running 32-bit byte counts. The address of position ``p`` is
``base + (p mod size)``. A ring is empty when the acknowledged position equals
the released position, and the writer may write position ``p`` only while
``p - released < size``.

2 Entropy decoder (lv_ed)
=========================

The entropy decoder takes one picture at a time. While it is idle, the
scheduler writes the first ED_DESC_BEATS (15) beats of the picture's
descriptor, bytes 0 to 479, into its descriptor RAM from the scheduler's own
read of the ring entry. The decoder never reads the entry itself, because
RC_DESC_CONS releases it once that read ends. At a start the decoder writes
the picture record from these beats, parses every slice NAL unit of the
bitstream buffer, and ends with the end-of-picture record. It then reports
done. The ports are listed below.

.. table:: lv_ed ports

   ======================= ===== ==== ==========================================
   Port                    Dir   Bits Meaning
   ======================= ===== ==== ==========================================
   s_start_valid           in    1    Start a picture
   s_start_ready           out   1    Accepted
   s_start_tag             in    4    Decode tag of the picture
   s_start_wd_limit        in    32   Watchdog budget in counted cycles
   desc_wr_en              in    1    Write a descriptor beat (only while idle)
   desc_wr_beat            in    4    Beat index, 0 to 14
   desc_wr_data            in    256  Beat data, byte 0 in bits 7:0
   started_valid           out   1    Pulse: PIC record position is known
   started_tag             out   4    Tag of the started picture
   started_pos             out   32   Ring position of the PIC record
   m_done_valid            out   1    Picture finished
   m_done_ready            in    1    Accepted
   m_done_tag              out   4    Tag
   m_done_flags            out   16   Error flags (ERRF_*)
   m_done_mbs              out   17   MBs for which MB records were written
   m_done_cycles           out   32   Counted cycles
   m_done_timeout          out   1    The watchdog stopped the picture
   ring_base               in    40   Record ring base
   ring_size_log2          in    5    Record ring size as a power of two
   ring_release_pos        in    32   Position up to which the ring is free
   ring_ack_pos            out   32   Position below which every write is acknowledged
   bins_count              out   2    Bins decoded in this cycle
   m_bs_*                  --    --   Read port: bitstream
   m_rec_*                 --    --   Write port: record ring
   ======================= ===== ==== ==========================================

2.1 Bit window
--------------

The bitstream reader gives the parsers a window of the RBSP of the current NAL
unit, after emulation-prevention removal. The window signals are registered.

.. table:: Bit window signals

   ================ ===== ==== ==================================================
   Signal           Dir   Bits Meaning
   ================ ===== ==== ==================================================
   bw_valid         out   1    The window holds at least 32 valid bits, or the
                               NAL end lies inside it
   bw_bits          out   64   Next bits, the next bit in bit 63
   bw_rbsp_left     out   7    Bits before the rbsp_stop_one_bit, saturated at
                               127 (zero means more_rbsp_data() is false)
   bw_consume       in    6    Bits consumed in this cycle, 0 to 32
   bw_overrun       out   1    Sticky: bits past the NAL end were consumed
   bw_bit_phase     out   3    RBSP bits consumed so far, modulo 8
   bw_nal_valid     out   1    A new slice NAL unit is at the window start
   bw_nal_type      out   5    nal_unit_type of it (1 or 5)
   bw_nal_ref_idc   out   2    nal_ref_idc of it
   bw_nal_next      in    1    Pulse: skip to the next slice NAL unit
   bw_end           out   1    No further slice NAL unit in the buffer
   ================ ===== ==== ==================================================

A consume is applied to the window of the next cycle. Bits past the NAL end
read as zero. Exactly one parser drives ``bw_consume`` at a time, and the entropy
decoder's own sequencer selects it.

2.2 Slice parameters
--------------------

The slice header parser hands the slice-data parser (CABAC or CAVLC) the
fields below with a one-cycle ``sd_start`` pulse, after writing the slice
record. The slice-data parser answers with ``sd_done`` and its status.

.. table:: Slice-data parser interface

   ====================== ===== ==== =============================================
   Signal                 Dir   Bits Meaning
   ====================== ===== ==== =============================================
   sd_start               in    1    Start parsing slice data at the window
   sd_slice_type          in    2    SLICE_P, SLICE_B or SLICE_I
   sd_first_mb            in    17   first_mb_in_slice
   sd_slice_qp            in    6    SliceQPY
   sd_cabac_init_idc      in    2    cabac_init_idc
   sd_nref0, sd_nref1     in    5    num_ref_idx_lX_active_minus1
   sd_direct_spatial      in    1    direct_spatial_mv_pred_flag
   sd_width_mbs           in    9    Picture width in MBs
   sd_height_mbs          in    9    Picture height in MBs
   sd_t8x8_mode           in    1    transform_8x8_mode_flag
   sd_direct_8x8          in    1    direct_8x8_inference_flag
   sd_cip                 in    1    constrained_intra_pred_flag
   sd_done                out   1    Pulse: slice data ended
   sd_done_error          out   1    The slice ended with an error record
   sd_done_code           out   16   ERRF_* bit of the error
   sd_done_last_mb        out   17   Address of the last MB record written
   m_rw_valid             out   1    Record words
   m_rw_ready             in    1    Accepted
   m_rw_data              out   64   Record word
   m_rw_last              out   1    Last word of a record
   ====================== ===== ==== =============================================

The slice-data parser writes one MB record per MB, skipped MBs included, and
ends a slice in error with an ERR record. In an MB record the length field of
the header is written as zero, and the record writer fills it in.

2.3 Records
-----------

Records are sequences of 64-bit words, four to a 256-bit beat, word ``i`` of a
beat in bits ``64i+63:64i``. The fields are given in ``lv_defs.vh`` under
"Record rings" and specified in the interface specification. Every MB record
that the parsers write fits in REC_MAX_MB_WORDS words.

The record writer (``lv_rec_wr``) still checks each record's type and length
and drops a record that fails, because the ring must never hold one that the
RE cannot walk. An MB record over REC_MAX_MB_WORDS sets ERRF_RING_LEN, and the
writer then drops the later MB records of its slice until the next slice,
error or end-of-picture record, so the slice ends at the last MB record
written. The parser goes on to the end of the slice data, and the RE conceals
the MBs that were dropped. Any other dropped record sets ERRF_RECORD.

The record writer (``lv_rec_wr``) does not write an MB record longer than
REC_MAX_MB_WORDS. It raises ``err_record`` once such a record has been taken,
holds it for the rest of the picture, and writes the records of the next
slice. The entropy decoder reports ``err_record`` as ERRF_RECORD, whereas the
interface specification (section 7.5) names ERRF_RING_LEN for this case.

2.4 CABAC MB parser
-------------------

The MB layer parser of the CABAC slice-data parser (``lv_cabac_mb``) holds the
parser state and picks its next value by the bin the arithmetic decoder
returns. The state after each value of the bin is formed by one module,
``lv_cabac_mb_next``, of which the parser holds one copy per value, and the
record words, which do not depend on the bin, by ``lv_cabac_mb_words``. Both
modules are combinational. The vector differences of the MB and their
magnitudes are kept by ``lv_cabac_mb_mvd``. The magnitudes, which only the
contexts of later components read, are written on the sign bin of a component,
whose value does not change them.

The parser state is one bus, whose fields are given in
``lv_cabac_mb_state.vh`` (``LV_MST_*``). ``lv_cabac_mb_next`` passes it to three
step modules, each of which forms the state after the bin for a group of
states, and takes the step of the present state's group. It then applies the
slice errors and the reset of a fresh MB, and forms the context of the next bin
and the position flags of the next MB. The modules are listed in the table
below.

.. table:: CABAC MB parser modules

   ====================== ==========================================================
   Module                 Function
   ====================== ==========================================================
   lv_cabac_mb            State register, slice parameters, neighbor registers,
                          overrun handling, line buffer and vector store writes
   lv_cabac_mb_next       Step select, slice errors, fresh MB, next context and
                          next MB position
   lv_cabac_mb_type       Steps of ``mb_skip_flag``, ``mb_type``, the intra modes,
                          ``intra_chroma_pred_mode``, ``sub_mb_type`` and the
                          partition state (``LV_MBS_PART``)
   lv_cabac_mb_motion     Steps of ``ref_idx`` and ``mvd``, with the UEG3 suffix
   lv_cabac_mb_flow       Steps of the slice start, the MB start, the coded block
                          pattern, ``mb_qp_delta``, the record words, the
                          residual, I_PCM, the slice end and the error record
   ====================== ==========================================================

The successor state is formed without the engine's advance, because every
result is taken only when the engine advances. The line buffer, vector store
and record writes and the slice done pulse are gated with the advance where
they are taken. The ports of ``lv_cabac_mb_next`` are given by group in the
table below.

.. table:: lv_cabac_mb_next ports

   ==================== ===== =====================================================
   Group                Dir   Signals
   ==================== ===== =====================================================
   BIN                  param Value of the bin this copy takes as decoded
   Bin and engine       in    ``bin1`` (second bypass bin), ``raw_bits``,
                              ``bw_overrun``, ``init_busy``, ``rec_idle``
   Slice                in    ``sd_start``, ``sd_first_mb``, ``sd_slice_qp`` and
                              the registered slice parameters
   Residual parser      in    ``resid_done`` and ``resid_error`` for this value
                              of the bin
   Neighbors            in    ``above_now``, ``above_reg``, ``entry_right``,
                              ``avail_left``, ``avail_above`` (the left entry
                              is in the state bus)
   Parser state         in    ``st``, the state bus, and the registers outside
                              it (``absmvd_reg``, the suffix error flag
                              ``suffix_failed``, the position flags and
                              ``emit_last_index``)
   State after the bin  out   ``st_after``, the same fields
   Writes               out   Line buffer read and write, vector store write,
                              record word valid, end and drop, residual start,
                              slice done
   Next operation       out   ``op_mode_after``, ``ctx_base_after``,
                              ``ctx_inc_after``, ``resid_selected_after``
   Next MB position     out   ``avail_left_after``, ``avail_above_after``,
                              ``bypass_hit_after``
   ==================== ===== =====================================================

The flags that tell whether the MB ends a row and whether the next MB lies
outside the picture are formed by ``lv_cabac_mb`` from its position registers
a cycle after the position moves. They are read only at the MB's end, which is
at least three cycles later.

The context of the next bin is ``ctx_base_after`` plus ``ctx_inc_after``. The
increment (0 to 3) comes from the neighbors, and the context store adds it
after its read. The increment of the first bin of a vector difference is
formed ahead from registers for every list, block and component (64 values),
and the location of the next component only picks one.

The record word of ``lv_cabac_mb_words`` is chosen as shown in the table below,
and is taken only with the valid of the bin's copy.

.. table:: lv_cabac_mb_words output word

   ================ ============ ================================================
   Parser state     Step         Word
   ================ ============ ================================================
   MB record        0            MB header from the MB fields
   MB record        1            Sub-partitions and reference indexes
   MB record        2            Prediction modes
   MB record        3 on         Vector difference pair of the step
   PCM samples      every        Two 32-bit sample groups, first byte lowest
   Other            any          Error record of the slice's error code
   ================ ============ ================================================

Once the MB types of an inter MB are known, the parser spends one cycle in a
state without a bin (``LV_MBS_PART``), in which it finds the first partition
with a reference index or a vector from registers. The context of the first
bin of the walk then does not wait for the type decode. This costs one cycle
for each inter MB that is not skipped.

The suffixes of vector differences (UEG3) and of coefficient levels (UEG0) are
decoded by one module, ``lv_cabac_ueg``, with the largest k as a parameter. It
takes one or two bypass bins, and forms its result for both values of the
second bin, which only picks one. It flags a suffix whose k passes the largest
k. A finished value above the largest value (32,768 for a vector difference,
32,767 for a level) is found by the parser on the sign bin that follows the
suffix, from its value register, and raised on that bin together with the
flag of the module.

2.5 CABAC residual parser
-------------------------

The residual parser (``lv_cabac_resid``) holds its state and, like the MB
parser, picks between two successor states formed by ``lv_cabac_resid_next``,
one copy per value of the bin. Its modules are listed in the table below.

.. table:: CABAC residual parser modules

   ====================== ==========================================================
   Module                 Function
   ====================== ==========================================================
   lv_cabac_resid         State registers, coefficient position stack, block after
                          a block end
   lv_cabac_resid_next    Successor state, record header and entry, next operation
   lv_cabac_resid_start   First two coded blocks of an MB and their first contexts,
                          registered
   lv_cabac_blk_next      Next coded block from a position, its category and the
                          context of its first bin
   lv_cabac_coef_ctx      Contexts of the significance map and level bins
   lv_cabac_ueg           UEGk suffix step, shared with the MB parser
   ====================== ==========================================================

The coded block after the current one, its category and the context of its
first bin (coded_block_flag, or the first significance bin of an 8x8 block)
are registered with the state. The first context is kept as a base and an
increment. The base of a coded_block_flag is 85 plus four times ctxBlockCat,
and its increment (0 to 3) comes from the neighbors' flags. The first
significance bin of an 8x8 block has base 402 and no increment. The large
banks are read at the base, each bank at the base's word or the one after it,
and the increment picks the bank after the read, as for the MB layer
contexts. The increment of every other residual context is zero. A block end
only selects these registers, so the next-block search and the neighbor flags
are off the path to the context banks. At a block end the block after the next one is found from registers,
because no flag is set in that cycle. The first two blocks of an MB are taken
from registers that ``lv_cabac_resid_start`` loads while the MB parser writes
its record words. The MB parser's cbp, transform and neighbor registers are
settled at least three cycles before the residual parser starts, so two
register stages are in time. The context of the first bin of an MB is chosen
by the MB parser's armed flag, which is formed from its registers and holds in
every cycle that can start the residual parser. The other contexts are formed
from the residual state before a start takes over, so the start itself does not
reach the banks. The successor state leaves out ``advance``, because every
result is taken only when the engine advances.

2.6 CAVLC parser and header modules
-----------------------------------

The CAVLC parser's next state, window consumption and record commands are
formed by ``lv_cavlc_ctrl``, and the I_PCM alignment and sample words by
``lv_cavlc_pcm``.

The parser decodes at most one element a cycle from the window. Three of its
paths are registered, and the table below lists them with their cost.

.. table:: CAVLC element timing

   ========================= ========================================== ==================
   Path                      Register                                   Cost
   ========================= ========================================== ==================
   Neighbor counts to        The coeff_token table (nC class) of the    A cycle at the
   coeff_token               next block is registered a cycle ahead     first block of an
                                                                        MB, and after a
                                                                        block that ends at
                                                                        its coeff_token
   Range checks of ue(v),    The code word and its bound are            None
   se(v) and te(v) elements  registered and compared in the next cycle
   8x8 interleave to the     Both entries of a record pair are picked   A cycle before
   record words              at once by rank among the heads and the    each command after
                             entries after them, the pair is formed a   a coefficient block
                             cycle after the picks, and the position of
                             each group's second entry and the run
                             after it are kept in registers
   ========================= ========================================== ==================

A block that ends at its coeff_token writes a count that the next block's
table may read, so that table is formed again in a cycle of its own. When a
range check fails, the element after the bad one still runs in the cycle of
the compare. It can only move the window or queue words of the MB in
progress, which the error record drops, and the older fault is the one
reported. The MB fields (``mb_type``, ``sub_mb_type``, ``ref_idx``,
``coded_block_pattern``, ``intra_chroma_pred_mode``) take the decode of codes
with up to 15 leading zeros only, because a longer code is out of range for
each of them and is refused by its range check. A skip run is held as its
code word, and the size of an escape's level suffix is registered with the
escape's prefix, so that neither waits for an adder on the window's path.

The parser states are listed once in ``lv_cavlc_states.vh``. In the slice header parser, ``lv_slice_field`` decodes
the field of the current state from the window head (fixed length, ue(v) and
se(v)), with the states in ``lv_slice_hdr_states.vh``. When DF_REDUNDANT_CNT
is set, a failed check of a field ahead of redundant_pic_cnt is held until the
count is read. A nonzero count then skips the slice without error, and a zero
count fails it with the flags of the first failed check. The entropy decoder
keeps the descriptor fields in ``lv_ed_desc``, forms and selects its record
words in ``lv_ed_words`` and holds the two slice-data parsers in ``lv_ed_sd``.
The reference lists are ranked by ``lv_ref_list``, which registers every
entry's sort key beside the key being ranked, so that the compares start from
registers.

The sequencer loads the bitstream reader's job (start, kind, address, length
and last byte) into registers as it enters a start state, so that neither a
state decode nor an address sum lies before the reader's job registers. The
last byte of the bitstream buffer is formed in three registered steps after
its descriptor fields arrive (the low half of the sum, the high half, then
less one), and that of the descriptor when the start is accepted.

3 Reconstruction engine (lv_engine)
===================================

.. table:: lv_engine ports

   ======================= ===== ==== ==========================================
   Port                    Dir   Bits Meaning
   ======================= ===== ==== ==========================================
   ref_wr_valid            in    1    Write one reference table entry
   ref_wr_index            in    4    DPB entry index
   ref_wr_base             in    40   Buffer base of the entry
   ref_wr_present          in    1    The entry names a valid buffer
   ref_wr_compressed       in    1    The compressed copy is present
   ref_wr_fenced           in    1    The buffer is the partner's current output
   ref_wr_error            in    1    The buffer carries the error flag
   s_start_valid           in    1    Start a picture
   s_start_ready           out   1    Accepted
   s_start_tag             in    4    Decode tag
   s_start_ring            in    2    Record ring of the picture's ED
   s_start_pos             in    32   Ring position of the picture's PIC record
   s_start_out_base        in    40   Output buffer base
   s_start_width_mbs       in    9    Width in MBs
   s_start_height_mbs      in    9    Height in MBs
   s_start_wd_limit        in    32   Watchdog budget in counted cycles
   s_start_fence_active    in    1    Fence-active flag
   s_start_conceal_ref     in    5    Concealment DPB entry or DC_NONE
   s_start_compressed      in    1    Write the compressed copy of this
                                        picture, as its slot was marked at
                                        admission (full build)
   ring_base               in    40   Base of the selected ring
   ring_size_log2          in    5    Size of the selected ring
   ring_ack_pos            in    32   Acknowledged position of the selected ring
   ring_final              in    1    The selected ring's ED is idle or finished
   ring_consumed_pos       out   32   Position up to which records are consumed
   ring_eop_seen           out   1    Pulse: the picture's EOP record is consumed
   partner_progress        in    11   Partner's published luma tile rows
   fence_clear             in    1    Pulse: clear the fence-active flag
   progress                out   11   Published luma tile rows
   cur_mb_addr             out   17   MB whose references are being fetched
   rws_other_stall         out   1    Stalled on anything but its L2 port
   rws_block               in    1    RWS holds this engine's L2 requests
   m_done_valid            out   1    Picture finished
   m_done_ready            in    1    Accepted
   m_done_tag              out   4    Tag
   m_done_result           out   8    RESULT_*
   m_done_flags            out   16   ERRF_*
   m_done_decoded          out   17   MBs decoded from records
   m_done_concealed        out   17   MBs concealed
   m_done_cycles           out   32   Counted cycles
   m_done_errmap           out   320  Error map, bit r for MB row r
   stall_rec, stall_fence  out   1    Stall reasons of this cycle
   stall_write, stall_read out   1    Stall reasons of this cycle
   mb_done                 out   1    Pulse: one MB written back
   m_rec_*                 --    --   Read port: records
   m_col_*                 --    --   Read port: co-located motion
   m_ref_*                 --    --   Read port: reference tiles, with
                                        m_ref_artile (section 4.1)
   m_wb_*                  --    --   Write port: pixels and motion
   m_rc_*                  --    --   Write port: compressed copy and size
                                        headers (full build)
   decomp_error            in    1    Pulse: the decompressor returned a
                                        gray tile (ERRF_DECOMP)
   ======================= ===== ==== ==========================================

The scheduler writes the reference table during dispatch, one entry a cycle,
and resolves the fence of each entry in the cycle it writes it
(``ref_wr_fenced``). A picture of the other engine whose done handshake
falls in that cycle counts as finished, so the entry is not fenced.

After a watchdog abort the engine reports as decoded the MBs that deblocking
took from their records and that lie before the write-back's fill boundary
(``fill_first_row``, ``fill_first_col``, section 3.13) in raster order. Every
other MB counts as concealed, and the error map marks every row that holds a
concealed or filled MB. The engine keeps a decoded count for each of the up
to 16 MB rows that deblocking has passed ahead of the write-back, and one
decoded bit per MB of those rows in a 64-bit-wide RAM. Whole rows before the
boundary row are added from their counts. The first ``fill_first_col`` bits
of the boundary row are read a word a cycle and counted, and the done
handshake waits until that count has been added.

3.1 MB information stream
-------------------------

The record reader sends one transfer per MB, concealed MBs included, on
``mbi_valid``, ``mbi_ready`` and ``mbi_data`` (MBI_W bits, fields MBI_*). The
engine broadcasts it to the units that need it through their own FIFOs. A
concealed MB with a valid concealment reference has kind KIND_P_SKIP and the
conceal bit set, and the MV unit then uses a zero vector on the concealment
entry. A concealed MB without one has kind KIND_I_16X16, DC prediction (mode 2),
no coded block pattern and the conceal bit set.

Before the first MB of a picture the record reader writes the 28 scaling-list
words of the PIC record through ``sl_wr_valid``, ``sl_wr_index`` (5 bits) and
``sl_wr_data`` (64 bits), and the picture's flat-scaling bit through
``sl_flat``. ``lv_iqit`` writes them into the bank of lists that the picture
before does not read, and a picture's first MB takes the lists written since
the first MB of the picture before. A picture whose PIC record was not stored
has no lists of its own and is scaled with flat lists. Its MB information
carries MBI_CIP 0 and zero chroma QP offsets, because the emitter returns its
picture fields to these values at every end of picture.

3.1.1 Lead of the motion path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The motion path (record reader, MV unit, tag check and miss issue) must lead
the pixel path (interpolation onward) by L = ceil(mean miss-to-fill latency /
96) + 2 MBs. At 550 cycles L is 8 (LEAD_MBS). Each MB's records are read once,
and every queue from the record reader and the MV unit to the pixel stages is
sized for L MBs, so that none of them holds the motion path back. The queues
are RAM FIFOs and are listed in the table below.

.. table:: Engine queues behind the motion path

   ==================== ============= ======================== ===============
   Queue                From          To                       Depth
   ==================== ============= ======================== ===============
   Coefficients         Record reader lv_iqit                  64 x L beats
   MB information       Record reader lv_iqit and lv_intra,    2 x L MBs
                                      one queue each
   Motion information   MV unit       lv_deblock               8 x L beats
                                                               (2 x L MBs)
   ==================== ============= ======================== ===============

Each RAM FIFO keeps its full flag in a register, which is set and cleared
with the pointers and equals their compare in every cycle. Its ready to the
writer therefore comes from a register, because the record reader's unpack
takes the coefficient queue's ready into its next state and its buffer read
address in the same cycle. The queue still takes a beat in every cycle in
which it is not full.

The copy of the MB information for the MV unit keeps eight entries, because
the MV unit is part of the motion path. The MB information broadcast stops at
its fullest queue, so no queue of it may be shallower than L MBs.

The engine's ``lead_mbs`` gives the lead in MBs in every cycle: the address
of the MB whose tile request last passed the tag check (``cur_mb_addr``)
less the number of MBs of the picture that have left the intra unit, and zero
when that difference is negative. Intra MBs make no tile request, so the
figure is meaningful on P and B pictures.

3.2 Coefficient stream
----------------------

The record reader expands each coded block to dense levels in scan order,
eight a beat, on ``coef_valid``, ``coef_ready`` and the fields below. A 4x4
block takes two beats and an 8x8 block eight. AC blocks keep their zigzag
positions 1 to 15, and position 0 is zero. Both chroma DC blocks of an MB
share one beat of category CAT_CHROMA_DC, with the Cb levels 0 to 3 in
entries 0 to 3 and the Cr levels in entries 4 to 7. The beat is sent when
either block is coded, and the entries of a block that is not coded are
zero. Blocks follow the order of the MB record, the chroma DC beat taking the
place of the two DC blocks. An I_PCM MB sends its 384 samples as 48 beats of
category CAT_PCM (luma raster, then Cb, then Cr). An MB without coded blocks
sends one beat of category CAT_NONE.

A fully coded MB therefore takes 49 beats with 4x4 or 8x8 luma transforms and
51 as Intra 16x16, whose luma DC block takes two beats.

.. table:: Coefficient stream signals

   ============== ==== =========================================================
   Signal         Bits Meaning
   ============== ==== =========================================================
   coef_valid     1    Beat valid
   coef_ready     1    Beat accepted
   coef_data      128  Eight levels, entry j in bits 16j+15:16j
   coef_cat       4    CAT_* of the block, CAT_CHROMA_DC (9), CAT_PCM or
                       CAT_NONE
   coef_idx       4    Block index within its category, 0 for CAT_CHROMA_DC
   coef_beat      3    Beat number within the block
   coef_blk_last  1    Last beat of the block
   coef_mb_last   1    Last beat of the MB
   ============== ==== =========================================================

3.2.1 Record reader (lv_rec_rd)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The record reader takes one ring beat of four words a cycle. Its sequencer
checks each record header, walks the record body and writes the body of a
picture, slice or MB record into one of two halves of its record buffer. As
the walk checks a block header it also writes the block's list entry (header
bits 63:49, the category, index and count) into the half's block list, which
holds LV_BLK_LIST_MAX (32) entries. An MB record with more blocks fails its
checks, and its blocks past the last entry are walked without being listed,
so the entry count never exceeds LV_BLK_LIST_MAX. A checked record becomes a job for the emitter, which sends the
streams of sections 3.1, 3.2 and 3.8 from the buffer and then frees the half.

A record that fails its checks sets ERRF_RECORD and drives no job, concealment
target or cover. When the picture record fails, no slice of the picture is
taken and every MB is concealed. An error record covers MBs only when it
follows a checked picture record, is one word long and holds an ERR_MB_ADDR
from the expected MB up to W*H. It may end a slice or stand alone in place of
a slice whose header failed. Its cover ends at the first record after it
other than a pad word, which begins the next slice or ends the picture. When
that record is a checked slice record or a covering error record, the cover
runs from ERR_MB_ADDR up to the record's first MB (the ERR_MB_ADDR of an
error record), and for an end-of-picture word up to W*H. Any other record
leaves the first MB of the next slice unknown, so the cover is then the MB at
ERR_MB_ADDR alone. A picture that ends without its end-of-picture word after
a read error counts as ending on such a record. Every other concealed MB sets
ERRF_MISSING_MB.

An end-of-picture word ends the picture even when it fails its checks,
because the walk must end. A header whose length lies outside the range of
its type (Lobby-VDEC Interface Specification, section 7.2), or whose type has
no body, is skipped as one word. Every MB header word is counted for the
comparison with EOP_MB_COUNT, whether it passes or not.

Covers that close before the next concealment run are kept as one range of
covered MBs from the expected MB on, and an MB past its first gap is not
tracked, because that gap already sets ERRF_MISSING_MB. This is exact while
the error records between two concealment runs rise in address, as the ED
writes them. Otherwise the reader can set ERRF_MISSING_MB for an MB that a
cover holds, but it never leaves the flag clear for a concealed MB that no
cover holds.

The MB position check compares the address in each MB header with the
expected address. The expected address and the one after it are both held in
registers, and an MB taken from a record moves the address one cycle later,
so the check reads registers only. Decoded MBs are counted a cycle late for
the same reason, and the consumed ring position trails the words taken by one
cycle except at the end of a picture.

The unpack walks the block list of an MB. It holds the entries of the block
in hand and of the two after it in registers and refills them from the list
as it moves on. The record reader keeps a copy of the first three entries of
each half, written with the list, and a walk loads its registers from the
copy of its half as it starts. In every cycle the unpack reads the four
buffer words that follow its position and scatters up to eight levels into
one of two dense blocks of 64 levels. A block of n levels therefore takes
ceil(n/8) reads, and its header takes none, because the position of the next
block follows from the count in the list. A Cb DC block and the Cr DC block
after it fill one dense block, in one read when the Cb levels, the Cr header
and the Cr levels fit in four words and in two otherwise. A dense block is
cleared as its last beat leaves, and the next block fills the other one in
the meantime.

Positions rise within a block, so the levels of beat k of a block lie in its
first k + 1 reads. Beat k therefore leaves as soon as read k + 1 of the
block has landed, before the rest of the block is read. The chroma DC beat waits for
the whole pair, because its Cr levels can come in a second read.

An MB without vector differences and other than I_PCM starts its walk as
its job is taken, which can be in the cycle of the last read of the MB
before. Its first read then follows that one by one cycle, and its first beat
is valid four cycles after its job is taken. An MB with vector differences
starts its walk after the last difference has been read, because both use
the one read port of the buffer. A record whose positions do not rise is not
rejected by the checks. Note that its late levels below a beat already sent
are dropped. The modules are listed in the table below.

.. table:: Record reader modules

   ==================== ========================================================
   Module               Function
   ==================== ========================================================
   lv_rec_rd            Record sequencer, checks and flags, first list entries
                        of each half
   lv_rec_ring          Ring prefetch, with the ring inputs registered
   lv_rec_walk          Body chunks, block walk, list entries and the held words
                        1 to 4, with two lv_rec_check for the MB and block
                        checks
   lv_rec_hdr           Picture, slice and list checks, DPB valid bits, the
                        slice in force and the used references
   lv_rec_job           Emitter jobs, concealment runs and slice numbers
   lv_rec_mbpos         Expected MB position and the picture's MB counts
   lv_rec_buf           Record buffer and block list
   lv_rec_emit          Job queue, MB information, motion syntax and scaling
                        lists
   lv_rec_unpack        Block walk of the list, dense blocks and the
                        coefficient stream
   ==================== ========================================================

The ring beat bounds the rate. An MB record of W words takes at least W/4
cycles and one more for its header word to enter the buffer, so the record
reader keeps pace with the 49 beats of a fully coded MB only while its
records hold at most 192 words.

3.3 Prediction stream
---------------------

The inter prediction unit sends, for every MB of an inter kind and every MB
concealed by copy, 24 beats of 16 predicted samples: the 16 luma 4x4 blocks in
decoding order, then the four Cb and the four Cr blocks. Samples of a beat are
in raster order within the block, sample j in bits ``8j+7:8j``.

.. table:: Prediction stream signals

   ============== ==== =========================================================
   Signal         Bits Meaning
   ============== ==== =========================================================
   pred_valid     1    Beat valid
   pred_ready     1    Beat accepted
   pred_data      128  Sixteen samples
   pred_blk       5    0 to 15 luma, 16 to 19 Cb, 20 to 23 Cr
   pred_mb_last   1    Last beat of the MB
   ============== ==== =========================================================

3.4 Motion information stream
-----------------------------

The MV unit sends four beats per MB, one per 8x8 quadrant, intra MBs included,
on ``mvi_valid``, ``mvi_ready``, ``mvi_data`` (MVI_W bits), ``mvi_quad`` (2 bits)
and ``mvi_mb_last``. A beat holds the list 0 and list 1 references of the
quadrant as {valid, DPB index} and, for each of its four 4x4 blocks in raster
order, the list 0 x and y and the list 1 x and y components, 16 bits each,
starting at bit 10. An unused list has its valid bit clear and zero vectors.
The deblocking unit derives boundary strengths from it.

3.5 Tile stream
---------------

Deblocking sends finished tiles to the write-back unit, half a tile a beat.

.. table:: Tile stream signals

   ============== ==== =========================================================
   Signal         Bits Meaning
   ============== ==== =========================================================
   tile_valid     1    Beat valid
   tile_ready     1    Beat accepted
   tile_data      256  Two tile rows of 16 bytes, byte b of row r at bits
                       8(16r+b)+7:8(16r+b)
   tile_plane     1    0 luma, 1 interleaved CbCr
   tile_x         9    Tile column
   tile_row       11   Tile row of the plane
   tile_half      1    0 for rows 0 and 1, 1 for rows 2 and 3
   tile_last      1    Last beat of the picture
   ============== ==== =========================================================

Tiles of one plane's tile row arrive in increasing column order from column
0, the two beats of a tile back to back, and the abort fill relies on it
(section 3.13). The write-back unit counts the tiles
of every row and publishes progress ``p``, the largest value
for which luma tile rows 0 to ``p-1``, chroma tile rows 0 to ``p/2-1`` (integer
division) and the motion records of MB rows 0 to ``p/4-1`` are all written and
acknowledged. A luma read of tile row ``r`` therefore waits for ``p > r``, a
chroma read of tile row ``c`` for ``p > 2c+1`` and a co-located read of MB row
``y`` for ``p > 4y+3``.

3.6 Motion record stream
------------------------

The MV unit sends the write-back unit one 128-byte motion record per MB,
intra and concealed MBs included, as four beats of 256 bits in MB address
order. The write-back unit stores record ``a`` at byte ``128a`` of the motion
area. An all-zero record stands for an intra MB with zero motion, and the
abort fill writes it.

.. table:: Motion record stream signals

   ============== ==== =========================================================
   Signal         Bits Meaning
   ============== ==== =========================================================
   mrec_valid     1    Beat valid
   mrec_ready     1    Beat accepted
   mrec_data      256  Bytes 32b to 32b+31 of the record in beat b
   mrec_mb_addr   17   MB address of the record
   mrec_beat      2    Beat number b
   mrec_last      1    Last beat of the record
   ============== ==== =========================================================

Beat ``q`` of a record describes 8x8 quadrant ``q`` of the MB in raster
order, in the fields below. The vector of a 4x4 block is the one a later
co-located read needs: list 0 when the block uses list 0, otherwise list 1.
Intra and concealed MBs leave every field zero.

.. table:: Motion record beat

   ============ ======= ======================================================
   Field        Bits    Contents
   ============ ======= ======================================================
   Vector k     32k+31: 4x4 block ``k`` of the quadrant in raster order, x in
                32k     the low 16 bits and y in the high 16 bits, signed
   POC          159:128 POC of the quadrant's reference picture
   ref_idx      164:160 Reference index of the quadrant in its list
   Long term    165     The reference is a long-term picture
   List         166     0 for list 0, 1 for list 1
   Inter        167     The quadrant is inter predicted
   ============ ======= ======================================================

3.7 Residual and reconstruction streams
---------------------------------------

The inverse transform unit sends the intra unit 24 residual beats per MB in
decoding order (16 luma 4x4 blocks, then four Cb and four Cr blocks), sample
``j`` of a block in raster order at bits ``16j+15:16j``, signed. A beat with
``res_zero`` set carries an all-zero block. For I_PCM the beats carry the
samples themselves, in the same block order, with ``res_pcm`` set. The intra
unit sends the deblocking unit 24 beats per MB in the same order, sixteen
8-bit samples a beat as in the prediction stream, with the MB information
held on ``rec_mbi`` throughout the MB.

.. table:: Residual and reconstruction stream signals

   ============== ==== =========================================================
   Signal         Bits Meaning
   ============== ==== =========================================================
   res_data       256  Sixteen residuals or PCM samples
   res_blk        5    Block number as in pred_blk
   res_zero       1    All residuals are zero
   res_pcm        1    The beat holds I_PCM samples
   res_mb_last    1    Last beat of the MB
   rec_data       128  Sixteen reconstructed samples
   rec_blk        5    Block number as in pred_blk
   rec_mb_last    1    Last beat of the MB
   rec_mbi        178  MB information of the MB
   ============== ==== =========================================================

3.8 Motion unit streams
-----------------------

The record reader sends the MV unit its motion syntax as 64-bit words on
``mvs_valid``, ``mvs_ready``, ``mvs_data``, ``mvs_kind`` (2 bits) and
``mvs_last``. A group of words ends with ``mvs_last``. The picture record
gives one MVS_DPB group of its words 0 to 17 (word 0, the current POC and the
16 DPB words), each slice record one MVS_SLICE group of all its words (word 0,
the four list words and the weight words of an explicit slice), and every
MB, concealed MBs included, one group that starts with an MVS_MB word and
continues with its vector difference words as MVS_MVD. The MVS_MB word is
word 1 of the MB record with MB_PRED0 and MB_PRED1 of word 0 in its unused
bits 43:42 (MVS_PRED0) and 41:40 (MVS_PRED1), and zero for a concealed MB.
Groups arrive in record order, so the MB groups pair one to one with the MV
unit's copy of the MB information stream.

The MV unit reads all vector differences of an MB before its partitions, so
list 1 differences, which follow every list 0 difference in the record, pair
with their partitions. A B_Skip or B_Direct_16x16 MB, and a direct sub-MB of
B_8x8, take the spatial or temporal direct motion of section 3.11.

The MV unit (``lv_mvd``) keeps the MB sequence, the vector differences and
the walk control, and is built from ``lv_mvd_tables`` (picture and slice
tables from the MVS_DPB and MVS_SLICE groups), ``lv_mvd_nbr`` (line buffer,
left column and neighbours A to D), ``lv_mvd_part`` (partition geometry,
lists and reference indices), ``lv_mvd_out`` (partition datapath, section
3.15), ``lv_mvd_col`` (co-located prefetch and collection), ``lv_mvd_direct``
and ``lv_mvd_dsf`` (direct motion and DistScaleFactor) and ``lv_mvd_emit``
(motion information and records). ``lv_mvd_out`` holds ``lv_mvd_pred`` (one
predictor per list) and ``lv_mvd_weight`` (partition weights). The record
reader is described in section 3.2.1.

The MV unit sends the reference fetch one transfer per partition or
sub-partition, and one 16x16 transfer with a zero vector for an MB concealed
by copy, on ``job_valid`` and ``job_ready`` with the fields below.

.. table:: Partition motion signals

   ============== ==== =========================================================
   Signal         Bits Meaning
   ============== ==== =========================================================
   job_pred       2    Lists used, bit 0 (JOB_PRED_L0) list 0 and bit 1
                       (JOB_PRED_L1) list 1, never zero
   job_entry      4    DPB entry of the list 0 reference
   job_mv_x       16   Horizontal list 0 vector in quarter samples, signed
   job_mv_y       16   Vertical list 0 vector in quarter samples, signed
   job_entry1     4    DPB entry of the list 1 reference
   job_mv1_x      16   Horizontal list 1 vector in quarter samples, signed
   job_mv1_y      16   Vertical list 1 vector in quarter samples, signed
   job_mb_x       9    MB column
   job_mb_y       9    MB row
   job_blk_x      2    Partition column in 4-sample units
   job_blk_y      2    Partition row in 4-sample units
   job_width      2    Width code, 0 for 4, 1 for 8 and 2 for 16 samples
   job_height     2    Height code, as job_width
   job_mb_last    1    Last partition of the MB
   ============== ==== =========================================================

3.9 Reference window stream
---------------------------

The reference fetch sends the inter prediction unit, for every partition,
the luma window and then the CbCr window of its reference area, one to three
window rows a beat, with the rows of both lists side by side in one beat. Samples
outside the picture are replaced by the nearest edge sample. A luma window
for a partition of width w and height h covers w + 5 by h + 5 samples
starting two samples left of and above the integer position of the vector.
A CbCr window covers w/2 + 1 pairs by h/2 + 1 rows starting at the integer
chroma position, Cb and Cr interleaved. Beats that a window does not fill,
and the row of a list that ``rw_pred`` does not name, carry don't-care
samples. The rows of a window are contiguous.

A window row of at most 10 bytes (a luma window of a 4-wide partition, or
the CbCr window of a partition 8 or 4 samples wide) is sent three rows a
beat, row k of the beat in bytes 10k to 10k + 9 of each list's data. A row of
11 to 16 bytes (a luma window of an 8-wide partition) is sent two rows a
beat, row k in bytes 16k to 16k + 15. Wider rows are sent one a beat. The
last beat of a window carries the rows that remain, and ``rw_rows`` gives
the count of every beat. The same rule holds for both lists of a beat, which
have one window size. The reference fetch sends every window by this rule
and the inter prediction unit takes its beats as they come.

.. table:: Reference window signals

   ============== ==== =========================================================
   Signal         Bits Meaning
   ============== ==== =========================================================
   rw_valid       1    Beat valid
   rw_ready       1    Beat accepted
   rw_pred        2    Lists of the partition, as job_pred
   rw_data0       256  List 0 row, 32 samples, column i in bits 8i+7:8i
   rw_data1       256  List 1 row, as rw_data0
   rw_plane       1    0 luma, 1 interleaved CbCr
   rw_rows        2    Window rows in the beat, 1 to 3
   rw_first       1    First row of a window
   rw_last        1    Last row of a window
   rw_mb_last     1    Last row of the MB's last CbCr window
   rw_frac0_x     3    List 0 fractional x: quarter samples for luma, eighths
                       for CbCr
   rw_frac0_y     3    List 0 fractional y, as rw_frac0_x
   rw_frac1_x     3    List 1 fractional x, as rw_frac0_x
   rw_frac1_y     3    List 1 fractional y, as rw_frac0_x
   rw_blk_x       2    Partition column in 4-sample luma units
   rw_blk_y       2    Partition row in 4-sample luma units
   rw_width       2    Partition width code, as job_width
   ============== ==== =========================================================

The inter prediction unit accepts one beat a cycle, filters the two lists in
two filter lanes and sends the MB's 24 prediction beats once ``rw_mb_last``
has been taken. A partition therefore takes one cycle a beat whether it uses
one list or two, plus one cycle for each beat of three CbCr rows of an 8-wide
partition that is not the first beat of its window.

The fields of a list that ``job_pred`` does not name are zero. A direct
partition or sub-MB is sent as the 16x16, 8x8 or 4x4 partitions that its
derived motion allows (section 3.11), each with its own lists.

3.9.1 Reference fetch lanes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference fetch has one lane per list and one L1 that both lanes share.
A lane walks the tiles of its list's windows, checks each against the L1,
queues the line that holds it and assembles window rows from the lines in
request order. A partition's windows enter both lanes at once when it uses
both lists, through an input queue of four windows per lane and a register
behind it, from which the walk takes its window. The window geometry takes
one window a cycle. Windows are numbered as they enter, and a lane sends the
tag checks of a window only when the other lane has no older window left in
that register, its walk or its tag check. The walk may take the window
before that, because it holds no line. The lanes keep up to 64
windows each between the tag check and the window rows, and up to 256 queued
line reads each, so the tag check runs ahead of interpolation by the miss
latency rather than by a count of MBs.

The L1 holds 256 tiles of 64 bytes, four ways of 64 sets. Its organization
is given below.

.. table:: Reference L1

   ============== ==============================================================
   Item           Value
   ============== ==============================================================
   Set            Tile row bits 2:0 XOR {entry bit 1, plane, 0}, then tile
                  column bits 2:0 XOR {entry bit 0, tile row bit 3, plane}
   Tag            Entry, plane, tile column bits 8:3, tile row bits 10:3
                  (19 bits)
   Line name      {way, set}, 8 bits
   Line state     Valid, fill outstanding, queued reads (9 bits)
   Data           One RAM pair per way (rows 0 and 1, rows 2 and 3), 64 words
                  of 256 bits each
   Misses         At most REF_MISSES (section 4.1) outstanding per engine,
                  up to 5 of them waiting for the read port
   Tiles held     Tag checks wait while 224 or more lines have queued reads
   Invalidation   Every line at each picture start
   ============== ==============================================================

Each lane checks one tile a cycle. A hit queues the line's name. A miss
takes a victim among the ways of its set that no queued read holds,
preferring an invalid one and otherwise starting from a way that advances
with every miss. It writes the tag, marks the line valid with its fill
outstanding, queues the line's name and queues the read for the port with a
free read ID (section 4.1) and the line's name. One miss is taken a cycle,
the lanes in turn, and only while the pool holds a free ID. A way that the
other lane hits in the same cycle is no victim. When every way of the set is
held, the tag check waits. The wait always ends, because of the window order
between the lanes: the reads that hold the set belong to windows that both
lanes have checked, whose rows can all be sent, or to the window being
checked, whose tiles of one plane fall in different sets, so they hold at
most one way.

No fill ever has to wait for older reads, because a line is taken only when
no queued read holds it. Fills may therefore return in any order. Each
answer beat is registered together with the line that its ID reserved, which
a table of the fetch gives, and written to that line in the next cycle, the
first beat to rows 0 and 1 and the beat with ``m_ref_rlast`` to rows 2 and
3. The last beat clears the line's outstanding fill and returns the ID to
the pool. The line of a kept last beat is decoded as the beat is registered,
into one-hot halves of its name (bits 7:4 and 3:0), and each line clears its
outstanding fill on one bit of each half. The clear lands in the same cycle
as the write, and no single net reaches all 256 lines. The read at the head
of a lane's queue waits while its line's fill is outstanding. Two lanes read
in the same cycle unless their lines are in the same way.

Each lane assembles its rows in three staging buffers of one tile row (up to
three tiles) each. The loader fills them in turn, a tile a cycle, while the
rows of the others are sent. A beat whose rows cross a tile row reads the
next buffer too and waits until it is loaded. The rows and buffers of a beat
are planned in one cycle and its bytes gathered in the next, and the buffers
that the beat releases (both, when a window's last beat crosses) become free
once it is gathered.

The cycles per MB of the fetch alone, with window rows taken in every cycle
and reads answered at a 200-cycle latency with 80% ready, are measured by
the ref_fetch testbench (``make test-ref_fetch``). Its bi_4x4 group of B_8x8
MBs of 4x4 sub-partitions takes 139.7 cycles per MB, against the 96 of the
engine's budget. Every window of such an MB goes through the tag check and
the loader at one tile a cycle, and the two lanes pass each window to the
tag check in turn, so the lanes are the limit rather than the window rows.

Such an MB needs about 100 tile reads per lane. Two tile reads a cycle per
lane would need a second tag and data read port on the L1, and a walk, read
queue and loader of two tiles a cycle. Reusing the tiles of the previous
sub-partitions is the smaller change, because neighbouring sub-partitions
share most of their tiles, and it leaves the L1 as it was. A version in which
each lane's assembler kept the fetched tiles of small windows (one or two
tile columns, at most four tile rows) in eight slots per plane, the walk
skipped the tiles those slots held, and the assembler had four staging
buffers and 128 windows, took 78.7 cycles on the bi_4x4 group and passed
every fetch and stream test, but missed the clock by 48.7 ps on the row
address of its tag check (Lobby-VDEC Performance, section 3.5). It is not
part of the design.

Each lane (``lv_ref_lane``) has the two signals below for its tag check.
Both refer to the tile request held at the tag check in the current cycle.

.. table:: Tag check signals of a lane

   ============== ==== =========================================================
   Signal         Bits Meaning
   ============== ==== =========================================================
   iter_plane     1    Plane of the request: 0 luma, 1 interleaved CbCr
   stall_fence    1    The request is valid and waits on a fence in this cycle
                       (output of the lane)
   ============== ==== =========================================================

The engine's ``cur_mb_addr`` is the address of the MB of the last tile
request that passed the tag check in either lane, and is zero from the start
of a picture to its first request.

3.10 Partition weight stream
----------------------------

The MV unit sends the inter prediction unit one transfer per job, in job
order, on ``pw_valid``, ``pw_ready`` and ``pw_data`` (PW_W bits). The inter
prediction unit queues up to 64 transfers and takes each one when the rows of
its partition reach the weighting stage, so the two streams need no common
handshake. It gives the
weighted sample prediction of the partition, so the inter prediction unit
holds no slice state. In the default mode the weights and offsets are zero and
the prediction is the single list's samples or the rounded average of both.
In the explicit mode they are the weight table entries of the partition's
reference indices. In the implicit mode, which applies to bi-predicted
partitions only, the log denominators are 5, the offsets zero, and the weights
are 64 - (DistScaleFactor >> 2) and DistScaleFactor >> 2, or 32 and 32 where
the standard falls back. A single-list partition of an implicit slice uses the
default mode.

.. table:: Partition weight fields

   ================== ======= ===============================================
   Field              Bits    Contents
   ================== ======= ===============================================
   PW_PRED            1:0     As job_pred
   PW_MODE            3:2     WMODE_DEFAULT, WMODE_EXPLICIT or WMODE_IMPLICIT
   PW_LUMA_LOG_WD     6:4     Luma logWD, 0 to 7
   PW_CHROMA_LOG_WD   9:7     Chroma logWD, 0 to 7
   PW_Y_W0, PW_Y_W1   18:10,  Luma weights of lists 0 and 1, -128 to 128
                      27:19
   PW_Y_O0, PW_Y_O1   35:28,  Luma offsets of lists 0 and 1, -128 to 127
                      43:36
   PW_CB_*            77:44   Cb weights and offsets, as luma
   PW_CR_*            111:78  Cr weights and offsets, as luma
   ================== ======= ===============================================

3.11 Co-located motion reads
----------------------------

For temporal direct, and for the colZeroFlag rule of spatial direct, the MV
unit reads the motion records of RefPicList1[0] through its own read port
``m_col_*``. Each read is one 128-byte record, four beats. Before it issues a
read of MB row ``y`` on a fenced entry while the fence is active, it waits
for ``partner_progress > 4y+3``, as for a reference tile (section 3.5).

The reads run ahead of the MV unit in MB address order, from the first MB of
the first B slice to the end of the picture, as far as a buffer of sixteen
records allows, so an MB seldom waits for its record. A B slice whose
RefPicList1[0] names another entry restarts the reads at its first MB, and
the beats of reads already issued are dropped as they return. The MV unit
takes the record of every MB of a B slice, and drops the records of MBs it
passed. The address of a record is the entry's base, plus the motion section
offset of section 5.1 of the specification, plus 128 times the MB address.

Direct motion follows the standard for frames. Spatial direct takes, per
list, the smallest non-negative reference index of neighbours A, B and C of
the MB (C replaced by D when not available), and both lists with index 0
and zero vectors when both are negative. A list with index 0 gets a zero
vector in a 4x4 block whose co-located block is colZero: RefPicList1[0] is
short-term and the co-located block is inter predicted with reference index
0 and both vector components in -1 to 1. Temporal direct takes refIdxL0 as
the lowest list 0 index whose picture has the co-located reference's POC and
long-term flag, 0 for an intra co-located block, and refIdxL1 = 0; the
vectors are mvCol scaled by DistScaleFactor, or mvCol and zero when the list
0 picture is long-term or has the POC of RefPicList1[0]. DistScaleFactor
comes from tb and td clipped to -128..127 and a constant table of
``(16384 + |td / 2|) / td``. With direct_8x8_inference the corner 4x4 block of
each co-located 8x8 quadrant gives the motion of the whole quadrant. A
direct 8x8 quadrant whose four blocks share their motion is sent as one 8x8
job, otherwise as four 4x4 jobs, and a B_Skip or B_Direct_16x16 MB whose
sixteen blocks share their motion as one 16x16 job.

The error outcomes of a co-located reference are those of section 9.1 of
the specification.

3.12 Compressed copy (lv_rc_comp)
---------------------------------

The compressor sits inside the write-back unit of every engine of the full
build. The edge build has none (section 3.14). When the
picture was started with CTRL_RC_EN set, the
write-back unit hands it every tile beat it takes, and a beat is taken only
when both can accept it. The compressor codes the two rows of a beat in one
cycle with two row coders of five pipeline stages, so it accepts a tile beat
every cycle (32 samples a cycle) while it has buffer room. It writes through
its own write port ``m_rc_*`` (fabric slot WID_RC0 plus the engine index),
one burst per segment and one single-beat burst per segment's size headers.
Its ports are listed below.

.. table:: lv_rc_comp ports

   ==================== ===== ==== ================================================
   Port                 Dir   Bits Meaning
   ==================== ===== ==== ================================================
   start                in    1    Pulse at picture start: clears the AXI error
   base                 in    40   Buffer base, held while the picture runs
   width_mbs            in    9    Width in MBs, held
   height_mbs           in    9    Height in MBs, held
   tile_pitch           in    16   P of the interface specification, section 5.1
   header_pitch         in    12   Q of the same section
   comp_luma_offset,    in    32   Section offsets from the base
   comp_chroma_offset
   header_luma_offset,  in    32   Section offsets from the base
   header_chroma_offset
   flush                in    1    Level: drop every segment not yet complete
   idle                 out   1    No tile, segment, burst or response is pending
   axi_error            out   1    A write response was not OKAY since start
   s_tile_*             in    --   Tile beats as in section 3.5, without last
   done_valid           out   1    Pulse: tiles of one tile row are written
   done_plane           out   1    Their plane
   done_row             out   11   Their tile row
   done_tiles           out   3    Their number, 1 to 4
   m_rc_*               --    --   Write port (section 1.1)
   ==================== ===== ==== ================================================

Each row is coded with the ``k`` that gives the shortest code, the smallest
on a tie, and a tile is stored raw when a row exceeds 128 bits or the tile
is not shorter than 512 bits (interface specification, section 6). A coded
or raw tile goes into a segment buffer entry, four tile slots of 64 bytes
with their headers and sizes. There are 32 entries, and any entry can take
any segment: a tile finds the open entry of its plane, tile row and segment
by tag, or opens the lowest free one. Tiles may therefore arrive in any
order as long as at most 32 segments are open at once. In decoding order
only the segments of the current MB row's tile rows and of the delayed
bottom rows of the MB row above are open. A tile that finds every entry
open waits.

When the last tile of a segment arrives (four, or fewer at the right edge),
the segment is queued for the drain. The drain issues the data burst of
ceil(size / 32) beats at the slot address, reads the tiles in column order
and packs them at byte granularity, with strobes clear past the last tile.
It then writes the segment's headers as one beat whose strobes cover exactly
the 4 bytes of each tile. Responses return in order on local ID 0, and once
both bursts of a segment are acknowledged the compressor reports its tiles
on ``done_*``. Up to 16 segments can wait for their responses.

On an abort the write-back unit raises ``flush``. The compressor stops
taking tiles, drops the segments that are not complete, finishes the bursts
already queued and then reports ``idle``. It stays idle until the next
picture starts, and the abort fill writes its compressed slots and headers
through the same port (section 3.13).

3.13 Write-back progress
------------------------

The write-back unit counts, per tile row, the raw tiles whose writes are
acknowledged and, for a picture with a compressed copy, the tiles that the
compressor reports on ``done_*``. A tile row counts toward progress only when
both counts reach the picture width. Motion records count as in section 3.5.

A size header row of 128 bytes shares a 256-byte block with the next row. A
row of a picture with a compressed copy also waits until the next row of its
plane has its compressed copy and headers acknowledged (the last row
excepted), so progress runs up to one tile row behind the largest value of
section 3.5. The rule dates from L2 fills of whole blocks, which could cache
the headers of row ``r+1`` on a read of row ``r``. Header reads now fetch
their own sector only (section 6.6 of the interface specification), and the
rule is kept because no test yet covers progress without it.

The abort fill writes only what was not written before it: the compressed
slots of the segments not written, as gray raw tiles, then their zero size
headers, then the raw tiles not written, then the missing motion records.
Only a picture with a compressed copy has its slots and headers filled, so
the edge build (``HAS_RC`` = 0) and a picture started without CTRL_RC_EN
start at the raw tiles. The fill starts once the burst unit and the
compressor are idle, so every write issued before it is acknowledged. The
tile counts above are kept across the start.

Because tiles of a row arrive in column order, the tiles of tile row ``t``
written before the fill are columns 0 to ``p(t)-1``, where ``p(t)`` is the
row's raw count, and its written segments are the first ``ceil(c(t)/4)``,
where ``c(t)`` is its compressor count. A row below the done count of its
plane reads as whole, and a row 16 or more past it as empty, because no tile
of it was taken. The fill reads the two counts of a row once, at the row's
start, and begins the row at column ``p(t)`` for raw tiles and at its first
unwritten segment for compressed slots and headers. A size header beat holds
the headers of two segments. When the first unwritten segment of a row is
odd, the first header beat of that row has the strobes of its upper 16 bytes
only. A tile or motion record of which only the first beats were taken when
the abort came is completed by the fill from its next beat. No byte written
before the fill is therefore written again.

An MB is complete when its raw tiles and, with a compressed copy, the
segments that hold them were all written before the fill. The fill writes a
raw or compressed tile of every MB that is not complete and of no other.
Complete MBs form a prefix of the picture in raster order, because
deblocking finishes the MBs in that order. Before it writes, the fill finds
the first MB that is not complete, MB row by MB row from the first MB row
that holds a tile row not yet done, in five cycles per MB row. It then raises
``fill_rows_valid`` for one cycle with ``fill_first_row``, the first MB row
that holds an MB not complete (H when there is none), and
``fill_first_col``, the number of complete MBs at the start of that row.
Both are held until the next fill. The engine counts as decoded the MBs
taken from their records that lie before that position, and every other MB
as concealed.

The compressed slots and headers of the fill leave by the copy port
``m_rc_*``, which the fill holds from its start while the compressor stays
idle. The raw rows start only once every copy write has been acknowledged
and the burst unit is idle again, so the port changes hands with no burst in
flight. Until then a row of a picture with a compressed copy still waits for
its compressor count, and from then on it counts by its raw tiles alone, so
a raw row of the fill counts only after its compressed slots and headers.

The write-back unit keeps up to 64 bursts waiting for their responses, which
covers 200 cycles of write latency at the tile rate.

3.14 Write-back organization
----------------------------

The write-back unit (``lv_writeback``) holds the picture state, the buffer
layout and the compressor, and three units of its own, listed below. The tile
and motion record streams enter through register slices, and the layout is
computed from the registered picture size, so no path of the write-back unit
starts at a port, and the ready of either stream is a flop.

.. table:: Units of the write-back unit

   ================== ==========================================================
   Unit               Function
   ================== ==========================================================
   ``lv_wb_source``   Tile and motion record input registers, choice between
                      tile beats, motion record beats and the abort fill,
                      record order, the tile beats handed to the compressor,
                      and the count boundary of the fill
   ``lv_wb_burst``    Addresses of the beats (one input stage and two address
                      stages), the bounds check, bursts of up to eight beats
                      within a 256-byte block, the write port, and the units
                      of each acknowledged or dropped burst in write order
   ``lv_wb_progress`` Counts per tile row of raw tiles, compressed tiles and
                      motion records, progress and ``mb_done``, and the
                      counts of a tile row read by the fill
   ================== ==========================================================

The parameter ``HAS_RC`` of ``lv_writeback``, ``lv_wb_source``,
``lv_wb_burst`` and ``lv_wb_progress`` is 1 in the full build and 0 in the
edge build, where ``lv_engine`` takes it from ``HAS_L2`` of ``lv_vdec_core``.
With ``HAS_RC`` = 0 the write-back unit has no compressor, no copy flag of
the picture and no compressed tile counts, and the address stage has no
header or compressed-copy offsets. Its ``m_rc_*`` outputs are held idle
(``m_rc_bready`` high) and ``stall_rc_write`` is low.

A beat passes from ``lv_wb_source`` to ``lv_wb_burst`` with a valid and a
ready. Its fields are the kind (luma, CbCr, motion or other), the section
(raw, compressed or header), the plane, tile row, column, beat index, the
last-beat flag of its tile or record, the data, the MB address and a flag
that clears the strobes of the lower 16 bytes, which only a header beat of
the fill sets. Every
acknowledged or dropped burst reports its kind, tile row and number of units
to ``lv_wb_progress`` in one cycle.

A burst whose address falls outside the output buffer is dropped, and the
unit then reports ERRF_WR_BOUNDS in ``m_done_flags`` at its done handshake.

The output ``stall_rc_write`` is high, a cycle late, while the tile or motion
record input is held because the next tile beat waits for room in the
compressor. The engine counts it as a stall on anything but its own L2 grant
(interface specification, section 8.6).

3.15 Partition datapath (lv_mvd_out)
------------------------------------

``lv_mvd_out`` takes one partition in the fetch step and computes it in the
next, while the following partition is fetched. A computed partition is
forwarded into the neighbours being fetched when it covers one of them. In the
compute step both predictors pick their median or directional candidate, and
the vector difference is added to every candidate while the pick settles. The
step writes the covered blocks of the current MB and pushes one job and, four
cycles later, one weight entry. The walk control of ``lv_mvd`` starts a
compute step only when the job FIFO has room and the weight FIFO has room for
every entry in the weight pipe. Its ports are given in the table below.

.. table:: Partition datapath ports

   ======================= ===== ==== ==========================================
   Port                    Dir   Bits Meaning
   ======================= ===== ==== ==========================================
   mb_start                in    1    Clear the blocks of the current MB
   is_p, is_skip, is_copy  in    1    MB kind (P, P_Skip, concealed by copy)
   conceal_ref             in    5    Concealment DPB entry
   mb_x, mb_y              in    9    MB position, for the jobs
   fetch_go                in    1    Take the partition and its neighbours
   compute_go              in    1    Compute the fetched partition
   scomp                   in    1    Spatial direct predictor step
   fetch_a .. fetch_d      in    77   Neighbours A to D: available, then a block
   part_*                  in    --   Geometry, lists, references, direct flag,
                                        shape and last flag of the partition
   mvd0_next, mvd1_next    in    32   Vector differences of the partition, zero
                                        for a list it does not use
   dir_block               in    76   Direct motion of the partition's block
   list0, list1            in    128  Reference lists of the slice
   wmode .. cur_poc        in    --   Weight tables and POCs for the weights
   cur_flat                out   1216 Blocks of the current MB in raster order
   decoded_reg             out   16   Blocks written in this MB
   fetch_last_reg          out   1    The fetched partition is the MB's last
   sref0_reg .. smv1_reg   out   --   Spatial direct references and predictors
   job_in_ready            out   1    The job FIFO takes a job
   pw_count, pw_pending    out   4, 3 Weight FIFO fill and entries in the pipe
   m_job_*                 --    --   Partition motion (section 3.8)
   m_pw_*                  --    --   Partition weights (section 3.3)
   ======================= ===== ==== ==========================================

4 Reference memory path
=======================

In the full build each engine's reference read port leads to its
decompressor (``lv_rc_decomp``), which reads the shared L2 (``lv_l2``), which
reads the fabric. In the edge build the port goes to the fabric directly.

4.1 Reference tile reads
------------------------

Every read on an engine's ``m_ref_*`` port is one whole tile: ``arlen`` is 1,
``araddr`` is the address of the tile in its raw plane (picture buffer,
section 5.2 of the interface specification) and ``m_ref_artile`` (RT_W bits)
names it, as below. The read's ID, ``m_ref_arid`` of REF_ID_W (7) bits, is
taken from the fetch's pool of REF_MISSES IDs when the miss is issued and
returns to the pool when the read's last beat has been written into the L1
line that the miss reserved. An ID is therefore unique among the reads of
the port in flight. The answer to a read is two beats, bytes 0 to 31 then
32 to 63, both with the read's ID in ``m_ref_rid`` and the second with
``m_ref_rlast``. The beats of one answer are never interleaved with those of
another, and answers to different reads may return in any order. The fetch
holds ``m_ref_rready`` high in every cycle, so no stage behind it holds a
tile for reordering.

.. table:: Reference read answers

   ============ ================================================================
   rresp        Meaning
   ============ ================================================================
   OKAY         The tile, or a flagged gray tile (``decomp_error`` pulses)
   SLVERR       A read of the tile had an error response, zero data; the engine
                records ERRF_AXI
   DECERR       The read was cancelled by the engine's abort without being read;
                data is don't-care and nothing is recorded
   ============ ================================================================

The pool hands out the IDs never used since reset from a counter and the
IDs given back from a FIFO of REF_MISSES entries, so it is full from the
first cycle after reset without a fill pass. A table of REF_MISSES entries
holds the L1 line that each ID in flight reserved. Whether the pool holds an
ID is kept in a register that follows the count after each cycle's take and
give.

The fetch reports ``ref_ids_idle`` while every ID is in its pool and no read
is presented. A picture of the engine ends, decoded or aborted, only once
``ref_ids_idle`` is high, and the engine's next picture start and any L2
invalidation wait for it. While ``ref_abort`` is high the fetch presents no
new read and writes no answer into the L1, and from its second cycle on it
takes no new miss. A read already presented stays until it is accepted.
Misses queued
behind the presented read are dropped one a cycle, in cycles without an
answer beat, and their IDs return to the pool a cycle later, as do the IDs
of the answers taken during the abort. SLVERR answers during an abort are
dropped with the others and record nothing. The line of a dropped answer or
miss keeps its fill outstanding, so no lane reads its stale data before the
engine clears the fetch. In the edge build the port reaches the
fabric through ``lv_ref_order``, which keeps the IDs of the reads in flight
in issue order, issues every read on one local ID and gives each answer its
ID back. It passes every error answer of the system (SLVERR, DECERR or
EXOKAY) on as SLVERR, because DECERR on the reference port means a read
cancelled by the abort.

REF_MISSES (``LV_REF_MISSES``) is 112. It follows from Little's law: a
bi-predicted MB of the IBBP streams misses on about 17 tiles, and a miss
took up to 588 cycles to its fill with the L2 and recompression on (the
fetch probe of ``make perf`` on perf_ibbp_cabac), so 17 x 588 / 96 = 104
misses must be outstanding for 96 cycles per MB. The figure is rounded up to
a multiple of 16, and it is never below 64.

.. table:: Reference tile fields

   ============ ======= ========================================================
   Field        Bits    Contents
   ============ ======= ========================================================
   RT_ROW       10:0    Tile row of the plane
   RT_X         19:11   Tile column, equal to the MB column
   RT_PLANE     20      0 luma, 1 interleaved CbCr
   RT_ENTRY     24:21   DPB entry of the reference
   ============ ======= ========================================================

The decompressor keeps its own copy of the reference table from the engine's
``ref_wr_*`` writes (base, present, compressed). It reads the compressed copy
when CTRL_RC_EN is set and the entry's compressed bit is set, and otherwise
the raw tile. It forms every address from the entry's base and the picture
size with the layout of the interface specification, section 5.1, never from
``araddr`` alone, so a corrupt size header cannot lead a read outside the
slot (section 6.5 of the interface specification).

4.2 L2 ports
------------

The L2 (``lv_l2``) has one read-only memory port per engine. In the full
build each engine's decompressor (section 4.7) drives it. A port read is one
to three 32-byte sectors of one 256-byte block (``s_arlen`` of 0 to 2), with
an ID of L2_ID_W bits. Bit L2_ID_HDR of the ID marks a header read, whose
low bits name a header cache entry of the decompressor; otherwise the low
REF_ID_W bits are the engine's read ID. An ID is unique among the reads of
the port in flight, so the L2 keeps its per-read state by ID.

The L2 returns each read's beats in address order, with the read's ID, as
consecutive transfers of the port that are never interleaved with another
read's beats, and returns different reads in any order. A read whose sectors
are all valid is read out at once, whatever misses of its port are pending.
A read fails with SLVERR and zero data on every beat when a fill of one of
its sectors had an error response. Each port has its own return buffer, so
a port that holds ``s_rready`` low holds neither the other port nor a bank.

Beside each read the port carries ``s_arend`` (L2_SEC_W bits), the last
sector of the block that a miss of the read fills, at or above the read's
last sector. A miss fetches, in one burst, every sector from the read's
first sector to ``s_arend`` that is neither valid nor requested, so the later
tiles of a segment hit or join the same fill. The decompressor uses the port
as below.

.. table:: Decompressor reads on the L2 port

   ============== ==================== ===========================================
   Read           Sectors              s_arend
   ============== ==================== ===========================================
   Header         The header sector    The header sector
   Compressed     One to three         The sector of the last byte of the data
   tile data                           of the segment's tiles inside the
                                       picture, from its headers
   Raw tile       Two                  7
   ============== ==================== ===========================================

The ports are listed below, with ``NP`` the number of engines.

.. table:: lv_l2 ports

   ======================= ===== ======== =========================================
   Port                    Dir   Bits     Meaning
   ======================= ===== ======== =========================================
   s_ar*, s_r*             --    --       Engine read ports, NP of each signal
   s_arid, s_rid           --    L2_ID_W  Read ID of each port, as above
   s_arend                 in    3 x NP   Last sector a miss of the read fills
   cur_mb_addr             in    17 x NP  MB whose references each engine fetches
   rws_other_stall         in    NP       The engine is stalled on anything but
                                          its own L2 port
   rws_block               out   NP       RWS holds the engine's new reads
   re_start                in    NP       Pulse: the engine starts a picture
   ctrl_l2_en              in    1        CTRL_L2_EN
   rws_active              in    1        The pair on the engines is RWS-eligible
   rws_thresh              in    32       R_RWS_THRESH
   l2_inval_valid          in    1        Invalidation request, held until ready
   l2_inval_ready          out   1        Pulse: every line of the range dropped
   l2_inval_base           in    40       Range base, 4,096-byte aligned
   l2_inval_pages          in    16       Range length in 4,096-byte pages
   m_*                     --    --       Read port to the fabric, requester RID_L2
   perf_hits, perf_misses  out   4        Lookups that hit or missed this cycle
   perf_fills              out   1        Fill burst issued this cycle
   ======================= ===== ======== =========================================

``rws_other_stall`` is high while the engine has no picture, waits for
records, waits on a fence of a reference read or of a co-located read, or is
held by write backpressure on the picture or on its compressed copy. The
engine counts no watchdog cycle while ``rws_block`` is high.

4.3 Organization
----------------

The L2 holds 256 KB in eight banks of 32 KB. A line is 128 bytes of four
32-byte sectors. Each sector has a valid bit, and a requested bit that is set
while a fill of the sector is outstanding. Both lines of a 256-byte block sit
in one bank, in one row of its tag RAM. The bank is address bits 10:8 XOR
bits 13:11, so the tiles of one column in successive tile rows of a
7,680-wide picture spread over all eight banks. The row is bits 15:11, the
half (line) bit 7 and the tag bits 39:16. Each half of a row is a four-way
set, so a bank has 32 rows of two sets, 64 sets in all. The table below gives
the arrays of one bank, each a one-port RAM behind ``lv_ram_sp``.

.. table:: Arrays of one bank

   ========== ===== ===== ==================================================
   Array      Words Bits  Word
   ========== ===== ===== ==================================================
   Tags       32    288   Eight entries of {valid, tag, miss entry,
                          4 requested bits, 4 valid bits}
   Data       1,024 256   One sector, addressed {row, half, way, sector}
   ========== ===== ===== ==================================================

The miss entry field of a line names the youngest miss entry that writes
sectors of it. It is read only while one of the line's requested bits is set.

Each bank has six miss entries (MSHRS), 48 in the L2. The entries are sized
per bank rather than pooled. The bank hash spreads the tiles of a 7,680-wide
column evenly over the eight banks, so an even share serves that case, and an
entry that belongs to its bank is read and written by the compare stage of
that bank alone. An entry holds the fields below.

.. table:: Miss entry

   =============== ==========================================================
   Field           Contents
   =============== ==========================================================
   State           Free, burst to issue, burst out, all beats in, fill in the
                   pipeline, replaying its reads
   Block           Row and tag
   Burst           First and last sector, and the sectors it writes
   Ways            The way of each half and which halves the entry holds
   Sequence        Allocation number, which orders two entries of a block
   Error           A beat of the burst had an error response
   Waiting reads   Up to eight (WAITERS), each {port, ID, first sector,
                   length, fill end}
   =============== ==========================================================

An entry holds the lines of its burst and every line touched by a read on its
list, so none of them is evicted while a read waits on it.

4.4 Lookup pipeline
-------------------

Each bank's tag pipeline takes one operation a cycle. T reads the tag row,
C compares and decides, and W writes the row back. W owns the
tag RAM in its cycle, so T waits while W writes. C sees the row that W writes
in the same cycle (forwarded). Whether W writes the row that C reads is
decided a cycle ahead, and the tags are compared in both the RAM row and the
forwarded row before the select. A row of an invalidation pass spends one
more cycle in a stage X between C and W, where its pages are compared with
the range from flops, and T issues nothing in the cycle after it issues such
a row. The outcome of a read is written into the miss entries and the ready
and retry queues by a stage E in the cycle after C, from registers. C counts
the waiting-list slot and the lines held by the outcome in E as taken, and
marks an allocated entry busy itself, so the next read sees it.

T takes, in this order, a row of an invalidation pass, the bank's oldest
fill once all its beats have arrived, a read waiting on an entry whose fill
has passed, a read of a retry queue that holds a pass, and then a new read of
the port with priority (section 4.6). A read enters only while the ready
queue and the retry queue of its port have room for its outcome and for the
outcomes of its port still in C and E, and a read whose port has no room is
passed by the others.

For a read, C finds the valid and requested sectors of the block from the
matching way of each half and decides as below.

.. table:: Lookup outcomes

   ======================================= ======================================
   Case                                    Action
   ======================================= ======================================
   Every sector of the read valid          Hit, into the ready queue of its port
   Every missing sector requested          The read joins the youngest entry of
                                           the lines it waits on, which then
                                           holds every line the read touches
   A missing sector neither valid nor      Miss. An entry is allocated with the
   requested                               read as its first waiting read, and a
                                           way in each half that needs one
   Miss with no free way in a half         Uncached, into the ready queue
   Miss with no free entry, or join to a   Retry queue of its port
   full list
   Read replayed from an entry whose       Error answer, into the ready queue
   burst had an error response
   ======================================= ======================================

The burst of a miss fetches every sector from the read's first sector to its
fill end (``s_arend``, or the read's last sector if that is higher) that is
neither valid nor requested. It runs from the first to the last of them, at
most eight beats, and the sectors in between that are valid or requested are
read again and dropped. The allocation sets the requested bits of the sectors
the burst writes and points their lines at the new entry. A replayed read
that finds no entry or list room goes uncached, so an entry never waits for
its own release.

Fills use one local ID on the fabric port, so they return in issue order, and
a bank issues its bursts and passes its fills in allocation order. The
youngest entry of a line therefore completes after every other entry of the
line, and a read listed on it finds the sectors of the older entries settled
when it is replayed. A fill passing C sets the valid bits of the sectors it
wrote and clears their requested bits. After an error response it clears the
requested bits only. Its entry then replays each waiting read through T, one
a cycle, and is released once its list is empty and the last replayed read
has left C. A waiting read whose port has no room in its ready queue is
handed back to the port instead (section 4.5), so a port that holds its data
keeps no entry from release. Each release gives every read in a retry queue
one more pass. A replay answers with SLVERR when the entry's burst had an
error response.
Otherwise it looks the read up again, so a read that also needed sectors of
an older failed fill fetches them again.

The compare stage of each bank (``lv_l2_bank``) raises ``do_join`` for one
cycle when the read in C joins the list of a pending entry, the second case
of the table above.

A way is free for allocation unless a live entry holds it, a hit waiting in a
ready queue reads it, or a port is reading a read of it. The victim is the
first free way from a pointer per bank that advances on every allocation.

4.5 Ready queues and return buffers
-----------------------------------

Each port accepts reads into a queue of two, whose oldest read is offered to
its bank. Each bank keeps a ready queue of four reads for each port. A port
takes one ready read at a time, round robin among the banks, so the beats of
one read leave back to back. For a hit it requests the sectors one a cycle
through a register, with a credit in its return buffer of eight beats for
each. The bank grants the data RAM after its fill writes, and a granted
sector reaches the return buffer two cycles later. Each bank registers the
command of its data RAM (enable, write, address and write data), so the
macros are driven from flops. A fill writes the data RAM two cycles after
each beat arrives. An error answer writes zero beats with SLVERR once the
port's earlier beats have landed.

An uncached read moves to the port's pass-through queue, and an uncached read
whose queue is full is passed by the ready reads of other banks. In L2 mode a
pass-through read is issued to the fabric only with room for all its beats in
the port's pass-through buffer of eight beats, so a port that holds
``s_rready`` low never holds the fabric's read data. The pass-through uses
local ID 2 for engine 0 and 3 for engine 1, and each port keeps the IDs of
its pass-through reads in issue order, up to 64, beside the fabric's ordered
answers.

Each port keeps the address, length and fill end of every read by its ID, in
a RAM of 2^L2_ID_W words written when the read is accepted. The IDs that the
banks hand back are listed in a second RAM of 2^L2_ID_W words, one a cycle
from the banks in turn, each with the error of its entry. An ID is listed at
most once, so the list never overflows. The port looks each listed read up
again ahead of new reads, and a read whose entry failed is answered with
SLVERR by that lookup. A handed-back read holds no line until that lookup, so
it can miss again. A port that holds ``s_rready`` low therefore holds only
its own return buffer, ready queues and list, and the other port and the
banks go on.

4.6 Bypass, invalidation and RWS
--------------------------------

Each port samples CTRL_L2_EN when its engine starts a picture. With the bit
clear the port passes every read to the fabric without a lookup, through its
pass-through queue, and the pass-through buffer holds the fabric's read data
when it is full.

An invalidation request makes one pass over the 32 rows of every bank in
parallel at once and clears each entry whose 4,096-byte page lies in the
range. The pass runs in every mode, and lookups of the other engine continue
during it. A fill outstanding into the range keeps its way, because its entry
holds the way, and finds the tag gone when it passes C. It is then dropped,
and its waiting reads look the line up again.

The L2 registers ``cur_mb_addr``, ``rws_other_stall``, ``rws_active`` and
``rws_thresh`` on entry, so ``rws_block`` follows them a cycle late, and the
priority below is registered once more. While ``rws_active`` is high, the port
with the smaller ``cur_mb_addr`` has priority at every bank, and otherwise the
priority alternates each cycle.
The engine whose address exceeds the other's by more than RWS_THRESH_MBS is
held (``rws_block``) unless the other engine's ``rws_other_stall`` is high.
A held port accepts no read, and the reads it has already accepted complete.
With one engine (NP of 1) the single port always has priority and is never
held, and the second pass-through ID is not used.

4.7 Decompressor (lv_rc_decomp)
-------------------------------

The full build has one decompressor per engine. It answers the engine's
tile reads (section 4.1) from the compressed copy or the raw plane, reads
the L2 through the port of section 4.2, and keeps one entry per read ID, so
reads complete in any order and each answer carries its own ID. Its ports
are listed below.

.. table:: lv_rc_decomp ports

   ==================== ===== ======== ============================================
   Port                 Dir   Bits     Meaning
   ==================== ===== ======== ============================================
   rc_enable            in    1        CTRL_RC_EN
   start_valid          in    1        The engine starts a picture
   start_width_mbs      in    9        Its width in MBs
   start_height_mbs     in    9        Its height in MBs
   ref_wr_*             in    --       The engine's reference table writes
                                       (section 3)
   ref_abort            in    1        The engine aborts its picture
   s_ref_*              --    --       Tile reads of the engine (section 4.1),
                                       IDs of REF_ID_W bits
   m_l2_*               --    --       Read port to the L2 (section 4.2), IDs of
                                       L2_ID_W bits
   m_l2_arend           out   3        Last sector a miss of the read fills
   decomp_error         out   1        Pulse: a bad tile was returned as gray
   ==================== ===== ======== ============================================

4.7.1 Tile reads
~~~~~~~~~~~~~~~~

A read is accepted once the layout of the started picture is known (seven
cycles after ``start_valid``) and while the request queue has room. Two
register stages look up the entry's base and flags and form the raw tile,
slot and header sector addresses from the picture layout of the interface
specification, section 5.1, never from ``araddr``. The read then passes the
request queue to the lookup stage, which handles one tile a cycle as
follows.

1. A raw read (CTRL_RC_EN clear, or an entry without a compressed copy)
   goes on to the issue stage.
2. A compressed read whose header sector is in the header cache goes on to
   the header check at once.
3. A compressed read whose header sector is being read is parked on that
   cache entry.
4. A compressed read that misses takes a free cache entry, queues one
   header read for it and is parked on it.
5. A compressed read that misses while no entry is free is parked on the
   overflow list and is looked up again once an entry is free.

Parked tiles are kept in the park RAM, one record per read ID, which holds
the tile's slot, column, header sector and a pointer that links the tiles
waiting on one entry, newest first. When a header sector lands, its list is
walked at one tile every two cycles and each tile goes to the header check.
Released tiles take the header check before new tiles, and new tiles whose
headers are cached go past a parked tile, so one header miss never holds
later tiles.

The header check reads the tile's segment headers from the cache entry and
applies the checks of the interface specification, section 6.5. A rejected
header makes the tile gray without a data read. Otherwise the tile's byte
offset in the slot is the sum of the earlier sizes, and the sectors from the
one holding its first byte to the one holding its last (one to three beats)
are read. The reads and their L2 IDs are listed below.

.. table:: Decompressor reads on the L2 port

   ============== ================================ ========== ================
   Read           m_l2_arid                        Beats      m_l2_arend
   ============== ================================ ========== ================
   Header         Bit L2_ID_HDR set, cache entry   1          Its own sector
                  in bits 3:0
   Compressed     The tile's read ID               1 to 3     Last sector of
   tile data                                                  the segment's
                                                              data inside the
                                                              picture
   Raw tile       The tile's read ID               2          7
   ============== ================================ ========== ================

The last sector of the segment's data is the sector of byte S - 1 of the
slot, where S is the sum of the sizes of the segment's tiles inside the
picture, or sector 7 when S reaches 256. Header reads go to the port ahead
of data reads. Every read lies inside the 256-byte block of its slot, header
sector or raw tile, whatever the headers hold. As a data read enters the
two-entry read queue in front of the port, the tile's coded flag, byte
offset and row lengths are written into the decode RAM at its read ID.

4.7.2 Returns and answers
~~~~~~~~~~~~~~~~~~~~~~~~~

Header beats are written into their cache entry. The beats of a data read
are gathered with the record of its ID from the decode RAM, aligned to the
tile's first byte and queued in a two-entry tile queue in front of the tile
register, which hands each tile to the lowest free of four tile decoders. Each
decoder has four row decoders that decode one sample a cycle, so a coded
tile takes 16 cycles and the four decoders together give 16 samples a
cycle. A decoded tile moves to the decoder's output register, so its row
decoders start the next tile at once, and a raw tile passes through. A new
read's first beat is taken while the gather register is free or its read is
moving into the tile queue, so ``m_l2_rready`` is low only while every
decoder is busy, the tile register and the tile queue are full and a complete
read waits. The queue lets the decoders keep running while header beats
return back to back and no tile arrives.

The decoders' output registers and a queue of answers that need no data
read are served in turn. Each answer is two beats, bytes 0 to 31 then 32 to
63, with the read's ID, and the answer ends the ID's entry. The answers are
listed below.

.. table:: Tile answers

   ================================ ======== ==================================
   Case                             rresp    Data
   ================================ ======== ==================================
   Tile decoded or raw              OKAY     The tile
   Bad tile                         OKAY     64 bytes of CMP_GRAY, and
                                             ``decomp_error`` pulses with the
                                             last beat
   Data read with an error beat     SLVERR   Zero
   Header read with an error        SLVERR   Zero, for every tile parked on
                                             the entry
   Cancelled by an abort            DECERR   Zero
   ================================ ======== ==================================

A row whose code does not end exactly at its header length, or which gives a
sample outside 0 to 255, makes its tile bad. The engine records ERRF_DECOMP
for a bad tile and ERRF_AXI for SLVERR.

4.7.3 Header cache
~~~~~~~~~~~~~~~~~~

The header cache holds sixteen header sectors of 32 bytes (two segments
each) in flops. An entry is held while its header read is in flight and
while any tile that found it or is parked on it has not yet copied its
headers, and only an entry that nothing holds is replaced, the first free
one from a pointer that advances on each replacement. A tile therefore
always reads the headers it was matched with. One header read is issued per
entry, however many tiles wait on it.

Every tag is dropped at each picture start of the engine and at every
reference table write, because the buffer behind an address may then hold
another picture. An entry whose header read is still in flight stays held
across the start, and its late answer is written into the untagged entry
and never used, so a late header answer never lands on a reused tile ID. A
header sector that returns with an error response is not kept, and a later
read of the same sector reads it again. Reads reach the decompressor only
after their fence has passed, so the cache holds only headers of rows that
are final.

4.7.4 Abort
~~~~~~~~~~~

``ref_abort`` is registered on entry. While it is high, every parked list
and the overflow list are walked at once, and tiles that reach the lookup or
the issue stage without a data read are answered with DECERR without being
read. A data read already in the read queue or on the port is completed,
and its tile is answered normally when it lands. Header reads in flight are completed
and their answers discarded as at a picture start. The engine starts its
next picture only when every ID is back in the fetch's pool, so no tile of
the aborted picture is open at a start.

5 Top level
===========

The full build is ``lv_vdec_full`` and the edge build ``lv_vdec_edge``. Each is
a wrapper that fixes the parameters of ``lv_vdec_core`` and has the ports
below, with ``DW`` equal to 256 in the full build and 128 in the edge build.

.. table:: Top-level ports

   ==================================== ===== ======= ===========================
   Port                                 Dir   Bits    Meaning
   ==================================== ===== ======= ===========================
   clk                                  in    1       Core and bus clock
   rst_n                                in    1       Synchronous reset, active low
   s_axil_awvalid                       in    1       Write address handshake
   s_axil_awready                       out   1       Accepted
   s_axil_awaddr                        in    16      Write address
   s_axil_awprot                        in    3       Ignored
   s_axil_wvalid                        in    1       Write data handshake
   s_axil_wready                        out   1       Accepted
   s_axil_wdata                         in    32      Write data
   s_axil_wstrb                         in    4       Byte strobes
   s_axil_bvalid                        out   1       Write response handshake
   s_axil_bready                        in    1       Accepted
   s_axil_bresp                         out   2       Write response
   s_axil_arvalid                       in    1       Read address handshake
   s_axil_arready                       out   1       Accepted
   s_axil_araddr                        in    16      Read address
   s_axil_arprot                        in    3       Ignored
   s_axil_rvalid                        out   1       Read data handshake
   s_axil_rready                        in    1       Accepted
   s_axil_rdata                         out   32      Read data
   s_axil_rresp                         out   2       Read response
   irq                                  out   1       Level interrupt
   m_axi_awvalid                        out   1       Write address handshake
   m_axi_awready                        in    1       Accepted
   m_axi_awid                           out   6       Write ID
   m_axi_awaddr                         out   40      Write address
   m_axi_awlen                          out   8       Beats minus one, at most 15
   m_axi_awsize                         out   3       log2(DW/8)
   m_axi_awburst                        out   2       INCR
   m_axi_awlock, m_axi_awcache,
   m_axi_awprot                         out   1, 4, 3 Zero, 4'b0011, zero
   m_axi_wvalid                         out   1       Write data handshake
   m_axi_wready                         in    1       Accepted
   m_axi_wdata                          out   DW      Write data
   m_axi_wstrb                          out   DW/8    Byte strobes
   m_axi_wlast                          out   1       Last beat
   m_axi_bvalid                         in    1       Write response handshake
   m_axi_bready                         out   1       Accepted
   m_axi_bid                            in    6       Response ID
   m_axi_bresp                          in    2       Response
   m_axi_arvalid                        out   1       Read address handshake
   m_axi_arready                        in    1       Accepted
   m_axi_arid                           out   6       Read ID
   m_axi_araddr                         out   40      Read address
   m_axi_arlen                          out   8       Beats minus one, at most 15
   m_axi_arsize                         out   3       log2(DW/8)
   m_axi_arburst                        out   2       INCR
   m_axi_arlock, m_axi_arcache,
   m_axi_arprot                         out   1, 4, 3 Zero, 4'b0011, zero
   m_axi_rvalid                         in    1       Read data handshake
   m_axi_rready                         out   1       Accepted
   m_axi_rid                            in    6       Read ID
   m_axi_rdata                          in    DW      Read data
   m_axi_rresp                          in    2       Response
   m_axi_rlast                          in    1       Last beat
   ==================================== ===== ======= ===========================

``lv_vdec_core`` has the parameters ``NUM_ED``, ``NUM_RE``, ``NUM_CTX``,
``HAS_L2``, ``AXI_DW``, ``MAX_WIDTH_MBS`` and ``MAX_HEIGHT_MBS`` with the values
of the build table in the architecture, so the proofs can instantiate it at 4
by 3 MBs.

5.1 Register unit (lv_regs)
---------------------------

``lv_regs`` holds the register map of the interface specification, section
3, behind the AXI4-Lite slave, with the context registers in
``lv_regs_ctx`` and the counters in ``lv_regs_perf``. A register write is
carried out in the first cycle in which its address and data are both held
and the previous response has been taken, so two writes are carried out at
least two cycles apart. The scheduler drives the events below, and the
register unit gives it every enable, ring and index as a register output.
The per-context vectors have NUM_CTX bits (32 in the full build).

.. table:: lv_regs scheduler inputs

   ================ ===== ==== ================================================
   Port             Dir   Bits Meaning
   ================ ===== ==== ================================================
   cons_adv_valid   in    1    RC_DESC_CONS of ``cons_adv_ctx`` advances by one
   stat_adv_valid   in    1    RC_STAT_WR of ``stat_adv_ctx`` advances by one
   flush_done       in    32   Level per context: the flush has ended
   ctx_active       in    32   CS_ACTIVE of each context
   sched_idle       in    1    GS_IDLE
   err_desc_axi     in    1    Sets GERR_DESC_AXI
   err_status_axi   in    1    Sets GERR_STATUS_AXI
   ================ ===== ==== ================================================

A context's ring registers are written only while CC_ENABLE and CS_ACTIVE
are both 0. A flush is taken only on a context that is enabled after the
write's own enable check, and CC_ENABLE is then held at 1 until
``flush_done``, so the rings of a flushing context stay fixed and legal. A
control write in the cycle of ``flush_done`` sees the context as disabled, as
the specification's completion rule requires. The admission unit raises
``ctx_active`` in the cycle after it takes a descriptor or a flush entry,
and it takes either only while CTRL_ENABLE and CC_ENABLE are set, so no ring
write can land between the take and CS_ACTIVE. The second picture of a
synchronous pair is taken without the enable check, so that a pair is never
split, and the context is held active for as long as that picture waits.
Otherwise a host that clears CC_ENABLE after the first picture's status
entry could rewrite the rings that the second picture then uses.

The register unit keeps the address and data of an AXI-Lite write in
registers until both have arrived, and executes the write one or more
cycles after the handshakes. The signals below hold the write in the cycle
it takes effect. A bit that the block sets in that cycle (R_CTX_PENDING
through ``stat_adv_valid``) or an index that it advances (``cons_adv_valid``)
meets the write in that cycle, as in the concurrent access table of the
interface specification, section 3.4.

.. table:: Register write signals

   ============== ==== =========================================================
   Signal         Bits Meaning
   ============== ==== =========================================================
   wr_exec        1    The held write takes effect in this cycle
   aw_addr_reg    16   Its address
   w_data_reg     32   Its data
   w_strb_reg     4    Its byte strobes
   ============== ==== =========================================================

6 Pixel units
=============

6.1 Deblocking (lv_deblock)
---------------------------

``lv_deblock`` takes the reconstruction and motion information streams of
section 3 and sends the tile stream of section 3.5. It is built from the units
below, one module a file. ``lv_deblock`` itself holds the input MB's
parameters, the line buffers, the parameters of the current and left MBs and
the sequence of each MB: line-buffer read, 48 filter operations, drain, then
output jobs.

.. table:: Deblocking units

   ==================== ========================================================
   Module               Function
   ==================== ========================================================
   lv_deblock_store     Four MB slots of 4x4 blocks, two arrays each
   lv_deblock_edge      Boundary strength and thresholds of each operation
   lv_deblock_bs        Boundary strength of one block pair
   lv_deblock_lines     Block reads, transposes and write-backs of the operations
   lv_deblock_filter    Two-stage filter of one line of eight samples
   lv_deblock_out       Tile output of finished slots and of the bottom row
   ==================== ========================================================

A slot holds blocks by row ``r`` (0 for block row -1 of the MB) and column
``c``. Block ``(r, c)`` is in the array of parity ``(r + c) mod 2``. The
address within the array is ``2r + c/2`` for luma, and ``10 + 3k + r`` for
chroma plane ``k`` (0 for Cb). A block word holds sample ``j`` of the block in
raster order at bits ``8j+7:8j``. Operations are numbered as below and issue
one a cycle. Each reads its p and q block two cycles after issue and writes
them back five cycles after issue. Two operations that touch the same block
are at least four apart.

.. table:: Filter operations

   ========= ============================================================
   Numbers   Operations, edge index major, then segment
   ========= ============================================================
   0-15      Luma vertical edges 0-3, rows of block row 0-3
   16-23     Chroma vertical edges 0 and 4, {edge, plane, segment}
   24-39     Luma horizontal edges 0-3, columns of block column 0-3
   40-47     Chroma horizontal edges 0 and 4, {edge, plane, segment}
   ========= ============================================================

The store ports are listed in the table below. The filter side reads and writes
one block of each parity a cycle, and the output side reads one word of both
arrays of a slot. Reads return a cycle later and hold until the next read.

.. table:: lv_deblock_store ports

   ============== ===== ==== ===================================================
   Port           Dir   Bits Meaning
   ============== ===== ==== ===================================================
   in_we          in    1    Write a reconstructed block
   in_slot        in    2    Input slot
   in_parity      in    1    Array of the block
   in_addr        in    4    Word of the block
   in_data        in    128  Block
   work_we        in    2    Write, one bit per parity
   work_wr_slot   in    4    Slot per parity
   work_wr_addr   in    8    Word per parity
   work_wr_data   in    256  Block per parity
   work_rd_en     in    2    Read, one bit per parity
   work_rd_slot   in    4    Slot per parity
   work_rd_addr   in    8    Word per parity
   work_rd_data   out   256  Block per parity
   out_rd_en      in    1    Read both arrays of a slot
   out_slot       in    2    Slot
   out_addr       in    4    Word
   out_rd_data    out   256  Blocks of parity 0 and 1
   ============== ===== ==== ===================================================

No array may see two writes or two reads in one cycle. The roles keep them
apart: an output job holds one of the two slots before the current one, the
input slot is the one after it, and a left block is read only when the MB has
a left neighbour. The checker of ``lv_deblock`` asserts the slot rules.

``lv_deblock_out`` runs one job at a time. A job reads the block rows of one
slot in pairs of words, luma rows -1 to 2 and chroma rows -1 and 0 as tiles and
luma row 3 and chroma row 1 into the line buffer. Without back-pressure it
takes its 12 tile beats and four cycles more (the first reads and the line
write). The two halves of its tile register are alternate tile
buffers, so one block row is read while the tile before it is sent. The line
rows go to a line word register of their own, so they are read while the last
tiles leave. The job writes the line word in the cycle after its last tile
beat, and the next job can start in that cycle. The bottom job reads the line
buffer column by column after the last MB of a picture. Its ports are given in
the table below.

.. table:: lv_deblock_out ports

   ============== ===== ==== ===================================================
   Port           Dir   Bits Meaning
   ============== ===== ==== ===================================================
   job_start      in    1    Start a job; taken only while busy is low
   job_slot       in    2    Slot of the finished MB
   job_x, job_y   in    9    MB column and row
   bottom_start   in    1    Start the bottom job
   busy           out   1    A job runs and is not writing its line word
   busy_slot      out   2    Slot of the running job
   busy_x         out   9    Column of the running job
   store_*        --    --   Output side of the store
   line_wr_*      out   --   Line-buffer write of the job's column
   line_rd_en     out   1    Line-buffer read of the bottom job, at the address
                             ``lv_deblock`` set in the cycle before
   line_rd_data   in    1024 Line-buffer word
   m_tile_*       --    --   Tile stream (section 3.5)
   ============== ===== ==== ===================================================

A line-buffer word holds luma blocks 0 to 3, then Cb blocks 0 and 1 and Cr
blocks 0 and 1, of the bottom block row of one MB column. An MB does not start
while its column's line is still to be written by a job, which happens only in
pictures one or two MBs wide.

``lv_deblock_edge`` takes the operation number at issue with the parameters of
the current, left and upper MBs, and gives the filter parameters four cycles
later: three strength bits and five tc0 bits per line, alpha, beta, the chroma
flag and whether the edge is filtered. ``lv_deblock_lines`` takes the same
operation number and gives the four lines in the same cycle. The filters'
results return to it a cycle later for the write-back.

6.2 Intra prediction (lv_intra)
-------------------------------

``lv_intra`` takes the MB information, residual and prediction streams of
section 3 and sends the reconstruction stream of section 3.7. It holds the
line buffers, the neighbor samples and modes of the current MB, the
reconstructed MB, and the sequence of each MB: line-buffer reads, three cycles
of plane and DC parameters, then prediction and reconstruction of the 24
blocks in decoding order. A 4x4 block takes one cycle of prediction and one of
reconstruction, and an 8x8 block two more cycles for its filtered edge. The
predictors are the modules below.

.. table:: Intra prediction units

   ==================== ========================================================
   Module               Function
   ==================== ========================================================
   lv_intra_plane       Plane parameters of the three planes and the 16x16 DC
   lv_intra_pred16      16x16 luma and chroma prediction of one 4x4 block
   lv_intra_edge4       Edge samples, predicted mode and prediction of a 4x4
                        block
   lv_intra_pred4       4x4 prediction from thirteen edge samples
   lv_intra_filter8     Reference filter of an 8x8 block
   lv_intra_pred8       8x8 prediction from the filtered edge
   ==================== ========================================================

Neighbor samples pass between the modules as buses of 8-bit samples, sample
``i`` at bits ``8i+7:8i``, with unavailable samples already replaced by 128.
``lv_intra_plane`` computes its sums, slopes and offsets on the three
``prep`` strobes, one a cycle, and holds them for the MB. Its ports and those
of ``lv_intra_edge4`` are given in the table below.

.. table:: lv_intra_plane and lv_intra_edge4 ports

   ===================== ===== ==== ==============================================
   Port                  Dir   Bits Meaning
   ===================== ===== ==== ==============================================
   top_luma_bus          in    128  Row above the MB
   left_luma_bus         in    128  Column left of the MB
   top_chroma_bus        in    128  Cb then Cr row above
   left_chroma_bus       in    128  Cb then Cr column to the left
   tr_luma_bus           in    64   Row above and right (edge4)
   tl_luma, tl_cb, tl_cr in    8    Corner samples
   prep                  in    3    Step strobes (plane)
   plane_a, _b, _c       out   60,  Luma, Cb and Cr parameters, 20 or 13 bits
                                    39   each (plane)
   dc16_reg              out   8    16x16 DC (plane)
   rec_luma_bus          in    2048 Reconstructed luma of the MB (edge4)
   cur_modes_bus         in    64   4x4 modes of the MB so far (edge4)
   modes_syntax_reg      in    64   Coded mode syntax of the MB (edge4)
   mode4                 out   4    Mode of the block (edge4)
   pred4                 out   128  Prediction of the block (edge4)
   ===================== ===== ==== ==============================================

6.3 Inverse transform (lv_iqit)
-------------------------------

``lv_iqit`` takes the coefficient stream of section 3.2 and sends the
residual stream of section 3.7. A walker over the 24 blocks of an MB issues
one item a cycle into the scaling pipeline: a coded beat, an uncoded block or
a DC beat. The scaled beats are gathered into 4x4 and 8x8 blocks for the
transforms, and the results leave in decoding order. The modules are listed
in the table below.

.. table:: Inverse transform units

   ==================== ========================================================
   Module               Function
   ==================== ========================================================
   lv_iqit_dequant      Scaling of eight levels a cycle
   lv_iqit_dc           Luma DC Hadamard and chroma DC 2x2 transforms
   lv_iqit_idct4        4x4 inverse transform, or PCM bypass
   lv_iqit_idct8        8x8 inverse transform engine
   lv_iqit_idct8_1d     One 8-point pass
   lv_iqit_order        4x4 result queue and output in decoding order
   ==================== ========================================================

``lv_iqit_dc`` takes the scaled beats of the DC kinds and holds the DC of
every block of the MB, luma in raster order, then Cb and Cr, 16 bits each.
The chroma DC beat is scaled as one item, its lanes 0 to 3 with the Cb
quantizer and first Cb weight and lanes 4 to 7 with those of Cr, and both 2x2
transforms take it at once. A block that uses a DC reads it when its last
beat leaves the scaling pipeline, which is two cycles after the DC beat at
the earliest. The walker issues the first chroma block in the cycle after the
chroma DC beat, and waits one cycle when that block is uncoded, because it
would read the DC a cycle early. The walker takes the next MB's information
in the cycle in which it issues the last item of the MB.

The luma DC of an Intra 16x16 MB has the same timing against luma block 0,
and the walker waits one cycle after the luma DC block only when block 0 is
uncoded. The walker issues one item a cycle, so an MB takes as many cycles as
its stream has beats, with one uncoded block counted as one beat, plus these
waits. A fully coded MB takes 49 cycles with 4x4 or 8x8 luma transforms and
51 as Intra 16x16.

``lv_iqit_order`` takes one entry per MB, whether its luma comes from the 8x8
engine, and the results of both transforms. Its ports are given in the table
below.

.. table:: lv_iqit_order ports

   ============== ===== ==== ===================================================
   Port           Dir   Bits Meaning
   ============== ===== ==== ===================================================
   mb_valid       in    1    Entry of one MB
   mb_ready       out   1    Room for the entry (four MBs)
   mb_t8x8        in    1    The MB's luma uses the 8x8 transform
   idct4_valid    in    1    4x4 result
   idct4_ready    out   1    Room in the eight-block queue
   idct4_data     in    263  {pcm, zero, block, residuals}
   idct8_valid    in    1    8x8 engine result
   idct8_ready    out   1    Taken
   idct8_data     in    256  Residuals of one 4x4 quarter
   idct8_blk      in    5    Block number
   idct8_zero     in    1    All residuals are zero
   m_res_*        --    --   Residual stream (section 3.7)
   ============== ===== ==== ===================================================

7 Admission size unit (lv_sched_size)
=====================================

The scheduler (``lv_sched``) keeps the dispatch to the engines and holds the
decoder dispatch (``lv_sched_ed``) and the picture table
(``lv_sched_table``), which contains the admission unit (``lv_sched_admit``)
and the status writer. The decoder dispatch claims a free decoder when a
descriptor fetch starts, copies the fetch's beats 0 to 14 into it a cycle
after they arrive, and starts it on the picture if the descriptor is
admitted. The admission unit captures and checks each
descriptor in ``lv_sched_desc``, which takes the buffer size in pages, the
ends of the output buffer and the bitstream, and the watchdog budget from
``lv_sched_size``. The unit registers every result and
needs no handshake, because the descriptor fields are held from the field
cycle to the decision. The page count and the range ends are ready within
the four cycles of the size state, and the budget six cycles after the
fields, while the decision comes more than 20 cycles after them. The budget is
R_WD_LIMIT times the MBs of the picture, saturated to 32 bits. It is built
from nibble slices of R_WD_LIMIT, summed over three cycles. The ports are
given in the table below.

.. table:: Admission size unit ports

   ======================= ===== ==== ==========================================
   Port                    Dir   Bits Meaning
   ======================= ===== ==== ==========================================
   width, height           in    9    Picture size in MBs
   out_addr                in    40   Output buffer base
   bs_addr                 in    40   Bitstream start
   bs_len                  in    32   Bitstream length in bytes
   wd_limit                in    32   R_WD_LIMIT
   pages_reg               out   16   Buffer size in 4,096-byte pages
   out_end_reg             out   41   End of the output buffer, carry in bit 40
   bs_end_reg              out   41   End of the bitstream, carry in bit 40
   budget_reg              out   32   Watchdog budget in counted cycles
   ======================= ===== ==== ==========================================
