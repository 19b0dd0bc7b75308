# ============================================================================
# tlm.py : transaction-level model of scheduling and status
# ============================================================================
"""Transaction-level reference model of the command and scheduler side:
descriptor admission checks, buffer table, per-context ordering, sync and
async dispatch, flush, and the status entry of every descriptor.

Timing is not modelled. A prediction is a set of per-context status
sequences plus rules that an observed global dispatch order must obey.
L2 traffic and RWS are predicted by l2model.py and compressed sizes by
rcmodel.py, beside this scheduling part."""

import os
import struct
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import defs    # noqa: E402
import picbuf  # noqa: E402

D = defs.load()

STATUS_WORDS = D["STATUS_BYTES"] // 4
ALL = 0xFFFF_FFFF
CYCLE_WORDS = (D["ST_WORD_ED_CYCLES"], D["ST_WORD_RE_CYCLES"])


def field(word, bits):
    high, low = bits
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


# ----------------------------------------------------------------------------
# Descriptor view
# ----------------------------------------------------------------------------
class Descriptor:
    """Fields of a 1,024-byte descriptor that scheduling looks at."""

    @classmethod
    def from_bytes(cls, data, axi_error=False):
        desc = cls()
        desc.raw = bytes(data)

        def word(offset):
            return struct.unpack_from("<I", data, offset)[0]

        desc.magic = word(D["D_MAGIC"])
        desc.flags = word(D["D_FLAGS"])
        geometry = word(D["D_GEOMETRY"])
        desc.width = field(geometry, D["DG_WIDTH"])
        desc.height = field(geometry, D["DG_HEIGHT"])
        desc.sps = word(D["D_SPS"])
        desc.pps = word(D["D_PPS"])
        desc.qpofs = word(D["D_QPOFS"])
        desc.poc = word(D["D_POC"])
        desc.frame_num = word(D["D_FRAME_NUM"])
        desc.out_slot = word(D["D_OUT_SLOT"])
        desc.out_base = word(D["D_OUT_BASE_LO"]) | (word(D["D_OUT_BASE_HI"]) << 32)
        desc.conceal = field(word(D["D_CONCEAL"]), D["DC_REF"])
        desc.bs_addr = word(D["D_BS_ADDR_LO"]) | (word(D["D_BS_ADDR_HI"]) << 32)
        desc.bs_len = word(D["D_BS_LEN"])
        desc.num_dpb = word(D["D_NUM_DPB"]) & 0x1F
        desc.scaling = bytes(data[D["D_SCALING"]:D["D_SCALING"] + 224])
        desc.dpb = []
        for index in range(min(desc.num_dpb, D["MAX_DPB"])):
            offset = D["D_DPB0"] + index * D["D_DPB_STRIDE"]
            entry = word(offset)
            desc.dpb.append({"slot": field(entry, D["DE_SLOT"]),
                             "mark": field(entry, D["DE_MARK"]),
                             "idx": field(entry, D["DE_FRAME_IDX"]),
                             "poc": word(offset + 4)})
        desc.axi_error = axi_error
        return desc

    @property
    def mbs(self):
        return self.width * self.height

    def flag(self, name):
        return field(self.flags, (D["DF_" + name], D["DF_" + name]))


# ----------------------------------------------------------------------------
# Status entry
# ----------------------------------------------------------------------------
class Status:
    """Expected status entry: 16 words with a compare mask each, an optional
    total that decoded plus concealed MBs must reach, and the descriptor's
    picture size in MBs."""

    def __init__(self, ctx, seq, index, result, reject=0, flags=0, decoded=0, concealed=0,
                 errmap=0, width=0, height=0):
        self.clean = False
        self.ctx = ctx
        self.seq = seq
        self.width = width
        self.height = height
        self.words = [0] * STATUS_WORDS
        self.masks = [ALL] * STATUS_WORDS
        self.total = 0
        self.anyof = 0
        self.words[0] = (index & 0xFFFF) | (result << 16) | (reject << 24)
        self.words[D["ST_WORD_FLAGS"]] = flags
        self.words[D["ST_WORD_DECODED"]] = decoded
        self.words[D["ST_WORD_CONCEALED"]] = concealed
        for word in range(10):
            self.words[D["ST_WORD_MAP0"] + word] = (errmap >> (32 * word)) & ALL
        for word in CYCLE_WORDS:
            self.masks[word] = 0

    @property
    def result(self):
        return field(self.words[0], D["ST_W0_RESULT"])

    @property
    def reject(self):
        return field(self.words[0], D["ST_W0_REJECT"])

    def loosen_counts(self, total):
        """Leave the split of decoded and concealed MBs open, check the sum."""
        self.masks[D["ST_WORD_DECODED"]] = 0
        self.masks[D["ST_WORD_CONCEALED"]] = 0
        self.total = total

    def loosen_map(self):
        for word in range(10):
            self.masks[D["ST_WORD_MAP0"] + word] = 0

    def __repr__(self):
        return "Status(ctx=%d seq=%d result=%d reject=%d flags=%x dec=%d conc=%d)" % (
            self.ctx, self.seq, self.result, self.reject, self.words[1], self.words[2],
            self.words[3])


# ----------------------------------------------------------------------------
# Buffer table
# ----------------------------------------------------------------------------
class Slot:
    def __init__(self):
        self.valid = False
        self.base = 0
        self.size = 0
        self.error = False
        self.uncertain = False


class Context:
    def __init__(self, number):
        self.number = number
        self.enable = False
        self.sync = False
        self.entries = 0
        self.queue = []            # (index, descriptor, outcome)
        self.next_index = 0
        self.slots = [Slot() for _ in range(D["NUM_SLOTS"])]
        self.statuses = []


# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------
class Model:
    def __init__(self, num_ctx=D["MAX_CTX"], max_width_mbs=D["MAX_WIDTH_MBS"],
                 max_height_mbs=D["MAX_HEIGHT_MBS"], num_re=D["MAX_RE"]):
        self.contexts = [Context(n) for n in range(num_ctx)]
        self.max_width = max_width_mbs
        self.max_height = max_height_mbs
        self.num_re = num_re
        self.admitted = []         # (ctx, index) in one legal admission order

    def configure(self, ctx, enable=True, sync=False, entries=64):
        context = self.contexts[ctx]
        context.enable = enable
        context.sync = sync
        context.entries = entries

    def queue(self, ctx, desc, outcome=None):
        """Queue a descriptor. outcome, for a picture that is admitted, says
        what decoding will meet: None (intact), or a dict with result, flags,
        and loose=True when the decoded and concealed split is open."""
        context = self.contexts[ctx]
        context.queue.append((context.next_index, desc, outcome))
        context.next_index += 1

    def flush(self, ctx):
        """Every descriptor still queued for ctx ends with a flushed status."""
        context = self.contexts[ctx]
        for index, desc, _ in context.queue:
            status = Status(ctx, len(context.statuses), index, D["RESULT_FLUSHED"],
                            width=desc.width, height=desc.height)
            status.masks = [ALL] * STATUS_WORDS
            context.statuses.append(status)
        context.queue = []

    # admission checks in the order of the specification's table
    def check(self, context, desc):
        if desc.axi_error:
            return D["REJ_AXI"]
        if desc.magic != D["DESC_MAGIC_VALUE"]:
            return D["REJ_MAGIC"]
        if not (1 <= desc.width <= self.max_width and 1 <= desc.height <= self.max_height):
            return D["REJ_GEOMETRY"]
        sps = desc.sps
        if field(sps, D["DS_CHROMA_FMT"]) != 1 or field(sps, D["DS_BIT_DEPTH_L"]) != 0 or \
                field(sps, D["DS_BIT_DEPTH_C"]) != 0 or not desc.flag("FRAME_MBS_ONLY"):
            return D["REJ_UNSUPPORTED"]
        if not self.fields_in_range(desc):
            return D["REJ_FIELD_RANGE"]
        if desc.out_slot > D["NUM_SLOTS"] - 1:
            return D["REJ_OUT_SLOT"]
        size = picbuf.buffer_size(desc.width, desc.height)
        if desc.out_base % D["BUF_BASE_ALIGN"] or desc.out_base + size > 1 << 40:
            return D["REJ_OUT_ALIGN"]
        if desc.num_dpb > D["MAX_DPB"]:
            return D["REJ_DPB_COUNT"]
        for entry in desc.dpb:
            if entry["mark"] == D["MARK_UNUSED"]:
                continue
            if entry["slot"] == desc.out_slot:
                return D["REJ_REF_SELF"]
            slot = context.slots[entry["slot"]]
            if not slot.valid or slot.size != size:
                return D["REJ_REF_INVALID"]
        if desc.bs_len == 0 or desc.bs_addr + desc.bs_len > 1 << 40:
            return D["REJ_BITSTREAM"]
        if desc.conceal != D["DC_NONE"]:
            if desc.conceal >= desc.num_dpb or \
                    desc.dpb[desc.conceal]["mark"] == D["MARK_UNUSED"]:
                return D["REJ_CONCEAL_REF"]
        return D["REJ_NONE"]

    @staticmethod
    def fields_in_range(desc):
        sps = desc.sps
        nal_type = field(sps, D["DS_NAL_TYPE"])
        nal_ref_idc = field(sps, D["DS_NAL_REF_IDC"])
        log2_fn = field(sps, D["DS_LOG2_FN"])
        if nal_type not in (1, 5):
            return False
        if log2_fn > 12 or field(sps, D["DS_LOG2_POC"]) > 12:
            return False
        if field(sps, D["DS_POC_TYPE"]) > 2:
            return False
        if field(desc.pps, D["DP_INIT_QP"]) > 51:
            return False
        for bits in (D["DQ_CQP_OFFSET"], D["DQ_CQP_OFFSET2"]):
            if not -12 <= signed(field(desc.qpofs, bits), 5) <= 12:
                return False
        if field(desc.flags, D["DF_WBIPRED"]) > 2:
            return False
        frame_num = desc.frame_num & 0xFFFF
        if frame_num >= 1 << (log2_fn + 4):
            return False
        if desc.flag("IDR") != (nal_type == 5):
            return False
        if desc.flag("IDR") and (frame_num != 0 or nal_ref_idc == 0):
            return False
        if desc.flag("REFERENCE") != (nal_ref_idc != 0):
            return False
        if any(e["mark"] == 3 for e in desc.dpb):
            return False
        if desc.flag("SCALING") and 0 in desc.scaling:
            return False
        return True

    def run(self):
        """Admit every queued descriptor, round-robin over contexts, and
        return all status entries in per-context order."""
        pending = True
        while pending:
            pending = False
            for context in self.contexts:
                if not context.enable or not context.queue:
                    continue
                pending = True
                index, desc, outcome = context.queue.pop(0)
                self.admit(context, index, desc, outcome)
        out = []
        for context in self.contexts:
            out += context.statuses
        return out

    def admit(self, context, index, desc, outcome):
        seq = len(context.statuses)
        reason = self.check(context, desc)
        if reason != D["REJ_NONE"]:
            if reason not in (D["REJ_AXI"], D["REJ_MAGIC"]):
                context.slots[desc.out_slot & 0x1F].valid = False
            status = Status(context.number, seq, index, D["RESULT_REJECTED"], reject=reason,
                            width=desc.width, height=desc.height)
            status.masks = [ALL] * STATUS_WORDS
            context.statuses.append(status)
            return
        self.admitted.append((context.number, index))
        refs = [e for e in desc.dpb if e["mark"] != D["MARK_UNUSED"]]
        if desc.conceal != D["DC_NONE"]:
            refs.append(desc.dpb[desc.conceal])
        ref_error = any(context.slots[e["slot"]].error for e in refs)
        ref_uncertain = any(context.slots[e["slot"]].uncertain for e in refs)
        flags = (1 << D["ERRF_REF_ERROR"]) if ref_error else 0
        result = D["RESULT_DECODED"]
        outcome = outcome or {}
        result = outcome.get("result", result)
        flags |= outcome.get("flags", 0)
        if outcome.get("mb_record_words", 0) > D["REC_MAX_MB_WORDS"]:
            # the record writer drops the record and ends the slice, so its
            # MBs are concealed; whether they count as missing is left open
            result = D["RESULT_CONCEALED"]
            flags |= 1 << D["ERRF_RING_LEN"]
            outcome = dict(outcome, flags_mask=outcome.get("flags_mask", ALL) &
                           ~(1 << D["ERRF_MISSING_MB"]))
        decoded = desc.mbs if result == D["RESULT_DECODED"] else 0
        concealed = 0
        errmap = 0
        if outcome.get("all_concealed"):
            concealed = desc.mbs
            errmap = (1 << desc.height) - 1
        status = Status(context.number, seq, index, result, flags=flags, decoded=decoded,
                        concealed=concealed, errmap=errmap, width=desc.width,
                        height=desc.height)
        if outcome.get("loose") or (result != D["RESULT_DECODED"] and
                                    not outcome.get("all_concealed")):
            status.loosen_counts(desc.mbs)
            status.loosen_map()
        if "flags_mask" in outcome:
            status.masks[D["ST_WORD_FLAGS"]] = outcome["flags_mask"]
        if "anyof" in outcome:
            status.anyof = outcome["anyof"]
        if outcome.get("any_result"):
            status.masks[0] &= ~(0xFF << D["ST_W0_RESULT"][1])
        if ref_uncertain:
            # a reference whose own flags were left open may or may not carry the
            # error flag, so this picture's ERRF_REF_ERROR is left open too
            status.masks[D["ST_WORD_FLAGS"]] &= ~(1 << D["ERRF_REF_ERROR"])
        if outcome.get("unchecked"):
            status.masks = [0] * STATUS_WORDS
            status.total = 0
            status.anyof = 0
        context.statuses.append(status)
        slot = context.slots[desc.out_slot]
        slot.valid = True
        slot.base = desc.out_base
        slot.size = picbuf.buffer_size(desc.width, desc.height)
        # the error flag is set when the status is written, from what the
        # picture actually reported; with loose flags the worst case is taken
        open_result = status.masks[0] != ALL
        open_flags = status.masks[D["ST_WORD_FLAGS"]] != ALL
        slot.error = result != D["RESULT_DECODED"] or (flags != 0 and not ref_uncertain)
        slot.uncertain = not slot.error and (open_result or open_flags)
        status.clean = result == D["RESULT_DECODED"] and flags == 0 and \
            status.masks[D["ST_WORD_FLAGS"]] == ALL and status.masks[0] == ALL


# ----------------------------------------------------------------------------
# Dispatch order rules
# ----------------------------------------------------------------------------
def check_dispatch(order, pairs=()):
    """Problems with an observed global dispatch order, a list of
    (ctx, index, engine) in start order. pairs lists (ctx, first, second) of
    sync pairs that were admitted as one unit. Empty when legal."""
    problems = []
    last = {}
    for ctx, index, _ in order:
        if ctx in last and index <= last[ctx]:
            problems.append("ctx %d index %d started after index %d" % (ctx, index, last[ctx]))
        last[ctx] = index
    position = {(ctx, index): pos for pos, (ctx, index, _) in enumerate(order)}
    engine = {(ctx, index): eng for ctx, index, eng in order}
    for ctx, first, second in pairs:
        a, b = (ctx, first), (ctx, second)
        if a not in position or b not in position:
            problems.append("sync pair %d,%d of ctx %d not dispatched" % (first, second, ctx))
        elif position[b] != position[a] + 1:
            problems.append("sync pair %d,%d of ctx %d not consecutive" % (first, second, ctx))
        elif engine[a] == engine[b]:
            problems.append("sync pair %d,%d of ctx %d on one engine" % (first, second, ctx))
    return problems
