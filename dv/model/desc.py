# Layer descriptor encoding and validation

import struct
from dataclasses import dataclass, field, replace

from . import regs

DESC_BYTES = 64

# Reserved bits per word
RESERVED_MASKS = {
    0: (1 << 3) | (0xF << 12) | (0xFF << 24),
    1: 0x3 << 30,
    2: 0x1F << 27,
    3: 0x1F << 11,
    5: 0xFF << 24,
    6: 0xFF << 24,
}


@dataclass
class Descriptor:
    agg: int = regs.AGG_SUM
    fmt: int = regs.FMT_INT8
    self_loop: int = 0
    mlp_next: int = 0
    sampled: int = 0
    readout: int = regs.RO_NONE
    act: int = regs.ACT_NONE
    chained: int = 0
    samples: int = 0
    nv: int = 1
    agg_shift: int = 0
    flen_in: int = 1
    out_shift: int = 0
    flen_out: int = 1
    hidden: int = 0
    self_weight: int = 0
    agg_mult: int = 1
    out_mult: int = 1
    ro_first: int = 0
    ro_last: int = 0
    colptr: int = 0
    rowidx: int = 0
    coef: int = 0
    selfcoef: int = 0
    x_in: int = 0
    w: int = 0
    bias: int = 0
    x_out: int = 0
    ro_ptr: int = 0
    # Raw bits ORed into a word after packing, to build illegal descriptors
    extra_bits: dict = field(default_factory=dict)

    def words(self):
        words = [0] * 16
        words[0] = ((self.agg & 0x7) | (self.fmt & 1) << 4 | (self.self_loop & 1) << 5
                    | (self.mlp_next & 1) << 6 | (self.sampled & 1) << 7
                    | (self.readout & 3) << 8 | (self.act & 1) << 10
                    | (self.chained & 1) << 11 | (self.samples & 0xFF) << 16)
        words[1] = (self.nv & 0xFFFFFF) | (self.agg_shift & 0x3F) << 24
        words[2] = ((self.flen_in & 0x7FF) | (self.out_shift & 0x1F) << 11
                    | (self.flen_out & 0x7FF) << 16)
        words[3] = (self.hidden & 0x7FF) | (self.self_weight & 0xFFFF) << 16
        words[4] = (self.agg_mult & 0xFFFF) | (self.out_mult & 0xFFFF) << 16
        words[5] = self.ro_first & 0xFFFFFF
        words[6] = self.ro_last & 0xFFFFFF
        for index, name in enumerate(("colptr", "rowidx", "coef", "selfcoef", "x_in",
                                      "w", "bias", "x_out", "ro_ptr"), start=7):
            words[index] = getattr(self, name) & 0xFFFFFFFF
        for index, bits in self.extra_bits.items():
            words[index] |= bits
        return words

    def encode(self):
        return struct.pack("<16I", *self.words())

    @property
    def esize(self):
        return 2 if self.fmt == regs.FMT_BF16 else 1

    def copy(self, **changes):
        return replace(self, **changes)


def decode(raw):
    words = struct.unpack("<16I", bytes(raw))
    desc = Descriptor(
        agg=words[0] & 7, fmt=(words[0] >> 4) & 1, self_loop=(words[0] >> 5) & 1,
        mlp_next=(words[0] >> 6) & 1, sampled=(words[0] >> 7) & 1,
        readout=(words[0] >> 8) & 3, act=(words[0] >> 10) & 1,
        chained=(words[0] >> 11) & 1, samples=(words[0] >> 16) & 0xFF,
        nv=words[1] & 0xFFFFFF, agg_shift=(words[1] >> 24) & 0x3F,
        flen_in=words[2] & 0x7FF, out_shift=(words[2] >> 11) & 0x1F,
        flen_out=(words[2] >> 16) & 0x7FF, hidden=words[3] & 0x7FF,
        self_weight=(words[3] >> 16) & 0xFFFF, agg_mult=words[4] & 0xFFFF,
        out_mult=(words[4] >> 16) & 0xFFFF, ro_first=words[5] & 0xFFFFFF,
        ro_last=words[6] & 0xFFFFFF, colptr=words[7], rowidx=words[8], coef=words[9],
        selfcoef=words[10], x_in=words[11], w=words[12], bias=words[13],
        x_out=words[14], ro_ptr=words[15])
    extra = {index: words[index] & mask for index, mask in RESERVED_MASKS.items()
             if words[index] & mask}
    desc.extra_bits = extra
    return desc


def _reserved_clear(desc):
    words = desc.words()
    return all(words[index] & mask == 0 for index, mask in RESERVED_MASKS.items())


def _codes_legal(desc, first):
    if desc.agg > regs.AGG_MIN:
        return False
    if desc.sampled and desc.agg == regs.AGG_SUM_COEF:
        return False
    if first and desc.chained:
        return False
    return True


def _aligned(desc):
    if any(getattr(desc, name) % 128 for name in ("x_in", "x_out", "w", "bias")):
        return False
    if any(getattr(desc, name) % 4 for name in ("colptr", "rowidx", "coef", "ro_ptr")):
        return False
    return desc.selfcoef % 2 == 0


def _in_range(desc):
    if desc.nv < 1:
        return False
    if not (1 <= desc.flen_in <= 1024 and 1 <= desc.flen_out <= 1024):
        return False
    if desc.sampled and not 1 <= desc.samples <= 64:
        return False
    if not desc.sampled and desc.samples != 0:
        return False
    if desc.mlp_next and not 1 <= desc.hidden <= 1024:
        return False
    if not desc.mlp_next and desc.hidden != 0:
        return False
    if desc.readout != regs.RO_NONE and not desc.ro_first <= desc.ro_last < desc.nv:
        return False
    return desc.agg_shift <= 47


def _chain_ok(first, second):
    if not second.chained or second.mlp_next:
        return False
    if second.readout != regs.RO_NONE or first.readout != regs.RO_NONE:
        return False
    return (second.nv == first.nv and second.fmt == first.fmt
            and second.flen_in == first.hidden and first.flen_out == first.hidden)


def _single_checks(desc, first):
    if not _reserved_clear(desc):
        return regs.FAULT_DESC_RSV
    if not _codes_legal(desc, first):
        return regs.FAULT_DESC_CODE
    if not _aligned(desc):
        return regs.FAULT_DESC_ALIGN
    if not _in_range(desc):
        return regs.FAULT_DESC_RANGE
    return regs.FAULT_NONE


def validate_pair(desc, next_desc=None):
    """Return (fault code, 0 for this descriptor or 1 for the chained one).

    next_desc is the following ring entry when it is posted, else None. The
    chained descriptor's own checks come before the consistency of the pair;
    the specification leaves that order open, so tests never fail both.
    """
    code = _single_checks(desc, True)
    if code != regs.FAULT_NONE or not desc.mlp_next:
        return code, 0
    if next_desc is None:
        return regs.FAULT_DESC_CHAIN, 0
    code = _single_checks(next_desc, False)
    if code != regs.FAULT_NONE:
        return code, 1
    if not _chain_ok(desc, next_desc):
        return regs.FAULT_DESC_CHAIN, 0
    return regs.FAULT_NONE, 0


def validate(desc, next_desc=None):
    """Return the fault code of the static checks of a descriptor and its chain, or FAULT_NONE."""
    return validate_pair(desc, next_desc)[0]
