# ============================================================================
# test_tlm.py : scheduling model against hand-worked cases
# ============================================================================
import os
import struct
import sys
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tlm  # noqa: E402

D = tlm.D
REJ = {name[4:]: value for name, value in D.items() if name.startswith("REJ_")}


def make_desc(slot=0, base=0x100000, width=5, height=3, dpb=(), conceal=None, bs_len=100,
              magic=None, chroma=1, init_qp=26, qp_offset=0, num_dpb=None, nal_type=1,
              frame_mbs_only=1, flags=0, frame_num=0, nal_ref_idc=0, scaling=None,
              bs_addr=0x200000):
    """A descriptor built by hand. dpb is a list of (slot, mark)."""
    data = bytearray(D["DESC_BYTES"])

    def word(offset, value):
        struct.pack_into("<I", data, offset, value & 0xFFFF_FFFF)

    word(D["D_MAGIC"], D["DESC_MAGIC_VALUE"] if magic is None else magic)
    word(D["D_FLAGS"], (frame_mbs_only << D["DF_FRAME_MBS_ONLY"]) | flags)
    word(D["D_GEOMETRY"], width | (height << 16))
    word(D["D_SPS"], (chroma << D["DS_CHROMA_FMT"][1]) | (nal_type << D["DS_NAL_TYPE"][1]) |
         (nal_ref_idc << D["DS_NAL_REF_IDC"][1]))
    word(D["D_FRAME_NUM"], frame_num)
    word(D["D_BS_ADDR_LO"], bs_addr)
    word(D["D_BS_ADDR_HI"], bs_addr >> 32)
    if scaling is not None:
        data[D["D_SCALING"]:D["D_SCALING"] + 224] = bytes(scaling)
    word(D["D_PPS"], init_qp << D["DP_INIT_QP"][1])
    word(D["D_QPOFS"], qp_offset & 31)
    word(D["D_OUT_SLOT"], slot)
    word(D["D_OUT_BASE_LO"], base)
    word(D["D_OUT_BASE_HI"], base >> 32)
    word(D["D_BS_LEN"], bs_len)
    word(D["D_NUM_DPB"], len(dpb) if num_dpb is None else num_dpb)
    for index, (ref_slot, mark) in enumerate(dpb):
        word(D["D_DPB0"] + 8 * index, ref_slot | (mark << D["DE_MARK"][1]))
    word(D["D_CONCEAL"], D["DC_NONE"] if conceal is None else conceal)
    return tlm.Descriptor.from_bytes(data)


def run(descs, outcomes=None, ctx=0):
    model = tlm.Model()
    model.configure(ctx)
    for number, desc in enumerate(descs):
        model.queue(ctx, desc, (outcomes or {}).get(number))
    return model.run()


class Admission(unittest.TestCase):
    def test_intact_ipp(self):
        statuses = run([make_desc(slot=0), make_desc(slot=1, dpb=[(0, 1)], conceal=0),
                        make_desc(slot=2, dpb=[(0, 1), (1, 1)], conceal=1)])
        self.assertEqual([s.result for s in statuses], [D["RESULT_DECODED"]] * 3)
        self.assertEqual([s.words[0] & 0xFFFF for s in statuses], [0, 1, 2])
        self.assertEqual([s.words[D["ST_WORD_DECODED"]] for s in statuses], [15] * 3)
        self.assertEqual([s.words[D["ST_WORD_FLAGS"]] for s in statuses], [0] * 3)
        # cycle counts are not predicted, everything else is compared
        self.assertEqual(statuses[0].masks[D["ST_WORD_ED_CYCLES"]], 0)
        self.assertEqual(statuses[0].masks[D["ST_WORD_MAP0"]], tlm.ALL)

    def reject_of(self, desc, earlier=()):
        statuses = run(list(earlier) + [desc])
        self.assertEqual(statuses[-1].result, D["RESULT_REJECTED"])
        return statuses[-1].reject

    def test_each_reason(self):
        self.assertEqual(self.reject_of(make_desc(magic=0x12345678)), REJ["MAGIC"])
        self.assertEqual(self.reject_of(make_desc(width=0)), REJ["GEOMETRY"])
        self.assertEqual(self.reject_of(make_desc(width=481)), REJ["GEOMETRY"])
        self.assertEqual(self.reject_of(make_desc(height=271)), REJ["GEOMETRY"])
        self.assertEqual(self.reject_of(make_desc(chroma=2)), REJ["UNSUPPORTED"])
        self.assertEqual(self.reject_of(make_desc(frame_mbs_only=0)), REJ["UNSUPPORTED"])
        self.assertEqual(self.reject_of(make_desc(init_qp=52)), REJ["FIELD_RANGE"])
        self.assertEqual(self.reject_of(make_desc(qp_offset=13)), REJ["FIELD_RANGE"])
        self.assertEqual(self.reject_of(make_desc(nal_type=7)), REJ["FIELD_RANGE"])
        self.assertEqual(self.reject_of(make_desc(slot=32)), REJ["OUT_SLOT"])
        self.assertEqual(self.reject_of(make_desc(base=0x100800)), REJ["OUT_ALIGN"])
        self.assertEqual(self.reject_of(make_desc(slot=1, dpb=[(0, 1)])), REJ["REF_INVALID"])
        self.assertEqual(self.reject_of(make_desc(slot=0, dpb=[(0, 1)]), [make_desc(slot=0)]),
                         REJ["REF_SELF"])
        self.assertEqual(self.reject_of(make_desc(num_dpb=17)), REJ["DPB_COUNT"])
        self.assertEqual(self.reject_of(make_desc(bs_len=0)), REJ["BITSTREAM"])
        self.assertEqual(self.reject_of(make_desc(slot=1, dpb=[(0, 1)], conceal=1),
                                        [make_desc(slot=0)]), REJ["CONCEAL_REF"])
        desc = make_desc()
        desc.axi_error = True
        self.assertEqual(self.reject_of(desc), REJ["AXI"])

    def test_unused_dpb_entries_are_not_checked(self):
        # an entry marked unused may name any slot, the output slot included
        statuses = run([make_desc(slot=3, dpb=[(3, 0), (9, 0)])])
        self.assertEqual(statuses[0].result, D["RESULT_DECODED"])

    def test_rejected_output_poisons_later_references(self):
        # P1 is rejected, so slot 1 is invalid and P2 referring to it is rejected too,
        # while P3 referring only to the IDR still decodes
        statuses = run([make_desc(slot=0),
                        make_desc(slot=1, dpb=[(0, 1)], bs_len=0),
                        make_desc(slot=2, dpb=[(0, 1), (1, 1)]),
                        make_desc(slot=3, dpb=[(0, 1)])])
        self.assertEqual([(s.result, s.reject) for s in statuses],
                         [(D["RESULT_DECODED"], 0), (D["RESULT_REJECTED"], REJ["BITSTREAM"]),
                          (D["RESULT_REJECTED"], REJ["REF_INVALID"]), (D["RESULT_DECODED"], 0)])

    def test_rewritten_slot_becomes_valid_again(self):
        statuses = run([make_desc(slot=0), make_desc(slot=1, bs_len=0),
                        make_desc(slot=1), make_desc(slot=2, dpb=[(1, 1)])])
        self.assertEqual(statuses[3].result, D["RESULT_DECODED"])

    def test_concealed_reference_reports_ref_error(self):
        outcome = {1: {"result": D["RESULT_CONCEALED"], "flags": 1 << D["ERRF_OVERRUN"]}}
        statuses = run([make_desc(slot=0), make_desc(slot=1, dpb=[(0, 1)]),
                        make_desc(slot=2, dpb=[(1, 1)]), make_desc(slot=3, dpb=[(0, 1)])],
                       outcome)
        self.assertEqual(statuses[1].result, D["RESULT_CONCEALED"])
        self.assertEqual(statuses[1].masks[D["ST_WORD_DECODED"]], 0)
        self.assertEqual(statuses[1].total, 15)
        self.assertEqual(statuses[2].words[D["ST_WORD_FLAGS"]], 1 << D["ERRF_REF_ERROR"])
        self.assertEqual(statuses[3].words[D["ST_WORD_FLAGS"]], 0)

    def test_timeout_leaves_valid_buffer_with_error(self):
        outcome = {0: {"result": D["RESULT_TIMEOUT"], "flags": 1 << D["ERRF_WD_RE"]}}
        statuses = run([make_desc(slot=0), make_desc(slot=1, dpb=[(0, 1)])], outcome)
        self.assertEqual(statuses[0].result, D["RESULT_TIMEOUT"])
        self.assertEqual(statuses[1].result, D["RESULT_DECODED"])
        self.assertEqual(statuses[1].words[D["ST_WORD_FLAGS"]], 1 << D["ERRF_REF_ERROR"])


class SpecificationRules(unittest.TestCase):
    def reject_of(self, desc, earlier=(), **model_args):
        model = tlm.Model(**model_args)
        model.configure(0)
        for number, item in enumerate(list(earlier) + [desc]):
            model.queue(0, item)
        return model.run()[-1].reject

    def test_first_failing_check_wins(self):
        # geometry and output slot both bad: geometry comes first
        self.assertEqual(self.reject_of(make_desc(width=0, slot=40)), REJ["GEOMETRY"])
        # field range before the output slot
        self.assertEqual(self.reject_of(make_desc(init_qp=60, slot=40)), REJ["FIELD_RANGE"])
        # DPB count before the reference checks
        self.assertEqual(self.reject_of(make_desc(num_dpb=20, dpb=[(0, 1)])), REJ["DPB_COUNT"])
        # bitstream before the concealment check
        self.assertEqual(self.reject_of(make_desc(bs_len=0, conceal=4)), REJ["BITSTREAM"])

    def test_reference_checks_entry_by_entry(self):
        first = make_desc(slot=0)
        # entry 0 invalid, entry 1 self: the first entry decides
        self.assertEqual(self.reject_of(make_desc(slot=2, dpb=[(7, 1), (2, 1)]), [first]),
                         REJ["REF_INVALID"])
        self.assertEqual(self.reject_of(make_desc(slot=2, dpb=[(2, 1), (7, 1)]), [first]),
                         REJ["REF_SELF"])
        # a valid slot of another buffer size; 5 and 6 MBs wide give the same size
        self.assertEqual(self.reject_of(make_desc(slot=2, dpb=[(0, 1)], width=9), [first]),
                         REJ["REF_INVALID"])
        self.assertEqual(self.reject_of(make_desc(slot=2, dpb=[(0, 1)], width=6), [first]),
                         REJ["NONE"])

    def test_field_range_conditions(self):
        idr = 1 << D["DF_IDR"]
        ref = 1 << D["DF_REFERENCE"]
        cases = [
            make_desc(flags=idr, nal_type=1),
            make_desc(nal_type=5, nal_ref_idc=1, flags=ref),
            make_desc(nal_type=5, flags=idr, nal_ref_idc=0),
            make_desc(nal_type=5, flags=idr | ref, nal_ref_idc=1, frame_num=1),
            make_desc(nal_ref_idc=1),
            make_desc(flags=ref),
            make_desc(frame_num=16),
            make_desc(dpb=[(0, 3)]),
            make_desc(flags=1 << D["DF_SCALING"], scaling=[16] * 223 + [0]),
            make_desc(flags=3 << D["DF_WBIPRED"][1]),
        ]
        for desc in cases:
            self.assertEqual(self.reject_of(desc), REJ["FIELD_RANGE"])
        good = make_desc(nal_type=5, flags=idr | ref | (1 << D["DF_SCALING"]), nal_ref_idc=2,
                         scaling=[16] * 224)
        self.assertEqual(self.reject_of(good), REJ["NONE"])
        self.assertEqual(self.reject_of(make_desc(frame_num=15)), REJ["NONE"])

    def test_address_limits(self):
        self.assertEqual(self.reject_of(make_desc(base=(1 << 40) - 4096)), REJ["OUT_ALIGN"])
        self.assertEqual(self.reject_of(make_desc(bs_addr=(1 << 40) - 50)), REJ["BITSTREAM"])
        self.assertEqual(self.reject_of(make_desc(bs_addr=(1 << 40) - 100)), REJ["NONE"])

    def test_edge_build_limits(self):
        self.assertEqual(self.reject_of(make_desc(width=121), max_width_mbs=120,
                                        max_height_mbs=68), REJ["GEOMETRY"])
        self.assertEqual(self.reject_of(make_desc(width=120, height=68), max_width_mbs=120,
                                        max_height_mbs=68), REJ["NONE"])

    def test_rejected_status_words_are_zero(self):
        statuses = run([make_desc(bs_len=0)])
        self.assertEqual(statuses[0].masks, [tlm.ALL] * tlm.STATUS_WORDS)
        self.assertEqual(statuses[0].words[1:], [0] * (tlm.STATUS_WORDS - 1))

    def test_error_flag_propagates_until_idr(self):
        idr = (1 << D["DF_IDR"]) | (1 << D["DF_REFERENCE"])
        outcome = {0: {"result": D["RESULT_TIMEOUT"], "flags": 1 << D["ERRF_WD_RE"],
                       "all_concealed": True}}
        statuses = run([make_desc(slot=0),
                        make_desc(slot=1, dpb=[(0, 1)]),
                        make_desc(slot=2, dpb=[(1, 1)]),
                        make_desc(slot=3, nal_type=5, flags=idr, nal_ref_idc=1),
                        make_desc(slot=4, dpb=[(3, 1)])], outcome)
        ref_error = 1 << D["ERRF_REF_ERROR"]
        self.assertEqual([s.words[D["ST_WORD_FLAGS"]] for s in statuses],
                         [1 << D["ERRF_WD_RE"], ref_error, ref_error, 0, 0])
        self.assertEqual([s.clean for s in statuses], [False, False, False, True, True])
        # a timed-out picture filled in full: every MB concealed, every row in the map
        self.assertEqual(statuses[0].words[D["ST_WORD_CONCEALED"]], 15)
        self.assertEqual(statuses[0].words[D["ST_WORD_MAP0"]], 0b111)

    def test_concealment_reference_alone_carries_the_error(self):
        outcome = {1: {"result": D["RESULT_CONCEALED"], "flags": 1 << D["ERRF_ENTROPY"]}}
        statuses = run([make_desc(slot=0), make_desc(slot=1, dpb=[(0, 1)]),
                        make_desc(slot=2, dpb=[(0, 1), (1, 0)], conceal=0),
                        make_desc(slot=3, dpb=[(0, 1), (1, 1)], conceal=1)], outcome)
        self.assertEqual(statuses[2].words[D["ST_WORD_FLAGS"]], 0)
        self.assertEqual(statuses[3].words[D["ST_WORD_FLAGS"]], 1 << D["ERRF_REF_ERROR"])


class OpenOutcomes(unittest.TestCase):
    def test_open_flags_leave_later_ref_error_open(self):
        # picture 1 may or may not fail; picture 2 refers to it, picture 3 to
        # picture 2, picture 4 only to the intact IDR
        loose = {1: {"any_result": True, "flags": 0, "flags_mask": 0, "loose": True}}
        statuses = run([make_desc(slot=0), make_desc(slot=1, dpb=[(0, 1)]),
                        make_desc(slot=2, dpb=[(1, 1)]), make_desc(slot=3, dpb=[(2, 1)]),
                        make_desc(slot=4, dpb=[(0, 1)])], loose)
        ref_error = 1 << D["ERRF_REF_ERROR"]
        self.assertEqual(statuses[2].masks[D["ST_WORD_FLAGS"]] & ref_error, 0)
        self.assertEqual(statuses[3].masks[D["ST_WORD_FLAGS"]] & ref_error, 0)
        self.assertEqual(statuses[4].masks[D["ST_WORD_FLAGS"]], tlm.ALL)
        self.assertEqual([s.clean for s in statuses], [True, False, False, False, True])

    def test_known_failure_stays_exact(self):
        failed = {1: {"result": D["RESULT_CONCEALED"], "flags": 1 << D["ERRF_MISSING_MB"]}}
        statuses = run([make_desc(slot=0), make_desc(slot=1, dpb=[(0, 1)]),
                        make_desc(slot=2, dpb=[(1, 1)])], failed)
        self.assertEqual(statuses[2].masks[D["ST_WORD_FLAGS"]], tlm.ALL)
        self.assertEqual(statuses[2].words[D["ST_WORD_FLAGS"]], 1 << D["ERRF_REF_ERROR"])


class OrderAndFlush(unittest.TestCase):
    def test_flush_of_queued_descriptors(self):
        model = tlm.Model()
        model.configure(2)
        model.queue(2, make_desc(slot=0))
        model.run()
        model.queue(2, make_desc(slot=1, dpb=[(0, 1)]))
        model.queue(2, make_desc(slot=2, dpb=[(0, 1)]))
        model.flush(2)
        statuses = model.run()
        self.assertEqual([(s.seq, s.words[0] & 0xFFFF, s.result) for s in statuses],
                         [(0, 0, D["RESULT_DECODED"]), (1, 1, D["RESULT_FLUSHED"]),
                          (2, 2, D["RESULT_FLUSHED"])])

    def test_contexts_keep_their_own_order_and_buffers(self):
        model = tlm.Model()
        for ctx in (0, 5):
            model.configure(ctx)
        # the same slot number in two contexts names two different buffers
        model.queue(0, make_desc(slot=0, base=0x100000))
        model.queue(5, make_desc(slot=1, dpb=[(0, 1)], base=0x200000))
        model.queue(0, make_desc(slot=1, dpb=[(0, 1)], base=0x300000))
        statuses = model.run()
        by_ctx = {}
        for status in statuses:
            by_ctx.setdefault(status.ctx, []).append(status)
        self.assertEqual([s.result for s in by_ctx[0]], [D["RESULT_DECODED"]] * 2)
        self.assertEqual([(s.result, s.reject) for s in by_ctx[5]],
                         [(D["RESULT_REJECTED"], REJ["REF_INVALID"])])
        self.assertEqual(model.admitted, [(0, 0), (0, 1)])

    def test_disabled_context_admits_nothing(self):
        model = tlm.Model()
        model.queue(1, make_desc())
        self.assertEqual(model.run(), [])

    def test_dispatch_rules(self):
        # context 0 in sync mode: a lone first picture, then the pair 1 and 2
        legal = [(0, 0, 0), (1, 0, 1), (0, 1, 0), (0, 2, 1), (1, 1, 0)]
        self.assertEqual(tlm.check_dispatch(legal, pairs=[(0, 1, 2)]), [])
        # out of descriptor order within a context
        self.assertTrue(tlm.check_dispatch([(0, 1, 0), (0, 0, 1)]))
        # a sync pair split by another context's picture
        split = [(0, 1, 0), (1, 0, 1), (0, 2, 0)]
        self.assertTrue(tlm.check_dispatch(split, pairs=[(0, 1, 2)]))
        # a sync pair on one engine
        self.assertTrue(tlm.check_dispatch([(0, 1, 0), (0, 2, 0)], pairs=[(0, 1, 2)]))


if __name__ == "__main__":
    unittest.main()
