"""Packed types of the matcher ports, as laid out in pxt_pkg."""


class Packed:
    """A packed struct: fields listed from the most significant down."""

    def __init__(self, *fields):
        self.fields = {}
        lsb = 0
        for name, width in reversed(fields):
            self.fields[name] = (lsb, width)
            lsb += width
        self.width = lsb

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            lsb, width = self.fields[name]
            word |= (int(value) & ((1 << width) - 1)) << lsb
        return word

    def unpack(self, word):
        return {name: (word >> lsb) & ((1 << width) - 1)
                for name, (lsb, width) in self.fields.items()}

    def get(self, word, name):
        lsb, width = self.fields[name]
        return (word >> lsb) & ((1 << width) - 1)

    def replace(self, word, **values):
        for name, value in values.items():
            lsb, width = self.fields[name]
            word &= ~(((1 << width) - 1) << lsb)
            word |= (int(value) & ((1 << width) - 1)) << lsb
        return word

    def diff(self, got, want):
        """Names of the fields in which got differs from want, most significant first."""
        return [name for name in reversed(self.fields)
                if self.get(got, name) != self.get(want, name)]


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_array(values, width):
    word = 0
    for k, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (k * width)
    return word


def unpack_array(word, count, width):
    return [(word >> (k * width)) & ((1 << width) - 1) for k in range(count)]


BEAT_SOF, BEAT_ITEM, BEAT_EOF = 0, 1, 2
NUM_BANKS = 2
SEG_PIXELS = 32
MAX_SPECIES = 4
MAX_TMPL = 9

STATUS = Packed(("reserved", 1), ("tracks_cleared", 1), ("ion_overflow", 1),
                ("cand_overflow", 1), ("cal_error", 1), ("aborted", 1))
CFG = Packed(("mode", 2), ("ion_count", 7), ("species_count", 3), ("tmpl_size", 16),
             ("psf_width", 32), ("fit_iters", 3), ("win_x0", 16), ("win_y0", 16),
             ("win_width", 10), ("win_height", 8), ("tmpl_set", 1), ("rot_center_x", 24),
             ("rot_center_y", 24), ("rot_step", 24))
CTX = Packed(("frame_num", 32), ("bank", 1), ("cfg", CFG.width), ("status", STATUS.width))
CAND = Packed(("x", 9), ("y", 7), ("peak", 24), ("background", 16))
CAND_BEAT = Packed(("kind", 2), ("ctx", CTX.width), ("cand", CAND.width))
SEG_REQ = Packed(("bank", 1), ("row", 9), ("x", 11))
SEG_RESP = Packed(("aborted", 1), ("pix_valid", 32), ("pix", 32 * 16))
BANK_STATE = Packed(("busy", 1), ("complete", 1), ("aborted", 1), ("cal_error", 1), ("rows", 8))
LIVE = Packed(("cal_enable", 1), ("cal_offset", 16), ("cal_gain", 16), ("box_width", 4),
              ("gauss_tap", 32), ("det_threshold", 24), ("match_threshold", 16),
              ("track_alpha", 8), ("track_beta", 8), ("coast_limit", 32),
              ("skip_site_cost", 16), ("skip_ion_cost", 16), ("acquire_margin", 16),
              ("acquire_frames", 4), ("reorder_margin", 16), ("reorder_frames", 4),
              ("converge_threshold", 16), ("state", 356))
TMPL_REQ = Packed(("write", 1), ("set", 1), ("species", 2), ("row", 4), ("col", 4),
                  ("data", 16))
FIT_ION = Packed(("species", 2), ("scores", 64), ("best_score", 16), ("margin", 16), ("x", 9),
                 ("y", 7), ("amplitude", 16), ("background", 16))
FIT_ROW = Packed(("row", 4), ("last", 1), ("valid", 9), ("pix", 9 * 16))
FIT_BEAT = Packed(("kind", 2), ("ctx", CTX.width), ("ion", FIT_ION.width), ("row", FIT_ROW.width))


def ctx_diff(got, want):
    """Names of the context fields in which got differs from want, as cfg.<field> for the cfg."""
    names = []
    for name in CTX.diff(got, want):
        inner = {"cfg": CFG, "status": STATUS}.get(name)
        if inner is None:
            names.append(name)
        else:
            names += [f"{name}.{field}"
                      for field in inner.diff(CTX.get(got, name), CTX.get(want, name))]
    return names


assert CTX.width == 225 and CAND_BEAT.width == 283 and LIVE.width == 601
assert FIT_BEAT.width == 531 and TMPL_REQ.width == 28
