"""Fit-window and ion beats as packed integers"""

from fit_frames import MAX_SIZE

BEAT_SOF, BEAT_ITEM, BEAT_EOF = 0, 1, 2

# Packed struct fields, most significant first, with their widths
STATUS_FIELDS = [("reserved", 1), ("tracks_cleared", 1), ("ion_overflow", 1),
                 ("cand_overflow", 1), ("cal_error", 1), ("aborted", 1)]
CFG_FIELDS = [("mode", 2), ("ion_count", 7), ("species_count", 3), ("tmpl_size", 16),
              ("psf_width", 32), ("fit_iters", 3), ("win_x0", 16), ("win_y0", 16),
              ("win_width", 10), ("win_height", 8), ("tmpl_set", 1), ("rot_center_x", 24),
              ("rot_center_y", 24), ("rot_step", 24)]
CTX_FIELDS = [("frame_num", 32), ("bank", 1), ("cfg", sum(w for _, w in CFG_FIELDS)),
              ("status", len(STATUS_FIELDS))]
CTX_BITS = sum(w for _, w in CTX_FIELDS)
FIT_ION_FIELDS = [("species", 2), ("scores", 64), ("best_score", 16), ("margin", 16),
                  ("x", 9), ("y", 7), ("amplitude", 16), ("background", 16)]
FIT_ROW_FIELDS = [("row", 4), ("last", 1), ("valid", MAX_SIZE), ("pix", 16 * MAX_SIZE)]
FIT_BEAT_FIELDS = [("kind", 2), ("ctx", CTX_BITS),
                   ("ion", sum(w for _, w in FIT_ION_FIELDS)),
                   ("row", sum(w for _, w in FIT_ROW_FIELDS))]
FLAG_FIELDS = [("unfitted", 1), ("converged", 1), ("clipped", 1), ("reserved", 1)]
MOTION_FIELDS = [("vx", 14), ("vy", 14), ("estimated", 1), ("converged", 1), ("clipped", 1),
                 ("singular", 1), ("saturated", 1)]
ION_FIELDS = [("x", 18), ("y", 18), ("species", 2), ("best_score", 16), ("margin", 16),
              ("scores", 64), ("flags", 4), ("motion", sum(w for _, w in MOTION_FIELDS))]
ION_BEAT_FIELDS = [("kind", 2), ("ctx", CTX_BITS), ("ion", sum(w for _, w in ION_FIELDS))]
FIT_BEAT_BITS = sum(w for _, w in FIT_BEAT_FIELDS)
ION_BEAT_BITS = sum(w for _, w in ION_BEAT_FIELDS)


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def pack_array(items, width):
    """Packed array with element 0 in the low bits."""
    word = 0
    for i, item in enumerate(items):
        word |= (int(item) & ((1 << width) - 1)) << (width * i)
    return word


def unpack_array(word, width, count):
    return [(word >> (width * i)) & ((1 << width) - 1) for i in range(count)]


def make_ctx(frame_num, cfg, species_count, bank=0, status=None, mode=0, ion_count=None,
             tmpl_set=0):
    """Frame context word of a FitConfig."""
    cfg_word = pack(CFG_FIELDS, {
        "mode": mode,
        "ion_count": 64 if ion_count is None else ion_count,
        "species_count": species_count,
        "tmpl_size": pack_array(cfg.tmpl_size, 4),
        "psf_width": pack_array(cfg.psf_code, 8),
        "fit_iters": cfg.fit_iters,
        "win_width": cfg.win_width,
        "win_height": cfg.win_height,
        "tmpl_set": tmpl_set,
    })
    return pack(CTX_FIELDS, {"frame_num": frame_num, "bank": bank, "cfg": cfg_word,
                             "status": pack(STATUS_FIELDS, status or {})})


# Context fields that the fitter reads from the SOF beat
FIT_CFG_READS = ("tmpl_size", "psf_width", "fit_iters", "win_width", "win_height")


def random_ctx(rng, cfg, status=None):
    """Frame context of a FitConfig, with every field that the fitter only passes on drawn from rng.

    The status bits are drawn too, since the fitter reads none of them on
    the SOF beat. ``status`` overrides single bits.
    """
    read = unpack(CFG_FIELDS, unpack(CTX_FIELDS, make_ctx(0, cfg, 0))["cfg"])
    cfg_fields = {name: rng.getrandbits(width) for name, width in CFG_FIELDS}
    cfg_fields.update((name, read[name]) for name in FIT_CFG_READS)
    status_fields = {name: rng.getrandbits(width) for name, width in STATUS_FIELDS}
    status_fields.update(status or {})
    return pack(CTX_FIELDS, {"frame_num": rng.getrandbits(32), "bank": rng.getrandbits(1),
                             "cfg": pack(CFG_FIELDS, cfg_fields),
                             "status": pack(STATUS_FIELDS, status_fields)})


def redraw_status(ctx, rng, **bits):
    """The context with a new random status, aborted clear unless ``bits`` sets it."""
    status = {name: rng.getrandbits(width) for name, width in STATUS_FIELDS}
    status["aborted"] = 0
    status.update(bits)
    return with_status(ctx, **status)


def ctx_diff(got, want):
    """Names of the context fields in which got differs from want, as cfg.<field> for the cfg."""
    got_fields = unpack(CTX_FIELDS, got)
    want_fields = unpack(CTX_FIELDS, want)
    names = []
    for name, _ in CTX_FIELDS:
        inner = {"cfg": CFG_FIELDS, "status": STATUS_FIELDS}.get(name)
        if inner is None:
            if got_fields[name] != want_fields[name]:
                names.append(name)
            continue
        got_inner = unpack(inner, got_fields[name])
        want_inner = unpack(inner, want_fields[name])
        names += [f"{name}.{field}" for field, _ in inner if got_inner[field] != want_inner[field]]
    return names


def ctx_status(ctx):
    return unpack(STATUS_FIELDS, unpack(CTX_FIELDS, ctx)["status"])


def with_status(ctx, **bits):
    fields = unpack(CTX_FIELDS, ctx)
    status = unpack(STATUS_FIELDS, fields["status"])
    status.update(bits)
    fields["status"] = pack(STATUS_FIELDS, status)
    return pack(CTX_FIELDS, fields)


def fit_ion_word(ion):
    return pack(FIT_ION_FIELDS, {
        "species": ion.species,
        "scores": pack_array(ion.scores, 16),
        "best_score": ion.best_score,
        "margin": ion.margin,
        "x": ion.x,
        "y": ion.y,
        "amplitude": ion.amplitude,
        "background": ion.background,
    })


def frame_beats(ctx, ions, windows, cfg, eof_ctx=None):
    """Every beat of one frame: SOF, the window rows of each ion, EOF."""
    beats = [pack(FIT_BEAT_FIELDS, {"kind": BEAT_SOF, "ctx": ctx})]
    for ion, (pix, valid) in zip(ions, windows):
        ion_word = fit_ion_word(ion)
        size = cfg.tmpl_size[ion.species]
        for r in range(size):
            row = pack(FIT_ROW_FIELDS, {
                "row": r,
                "last": int(r == size - 1),
                "valid": pack_array([int(valid[r, c]) if c < size else 0
                                     for c in range(MAX_SIZE)], 1),
                "pix": pack_array([int(pix[r, c]) if c < size and valid[r, c] else 0
                                   for c in range(MAX_SIZE)], 16),
            })
            beats.append(pack(FIT_BEAT_FIELDS, {"kind": BEAT_ITEM, "ctx": ctx,
                                                 "ion": ion_word, "row": row}))
    beats.append(pack(FIT_BEAT_FIELDS, {"kind": BEAT_EOF,
                                        "ctx": ctx if eof_ctx is None else eof_ctx}))
    return beats


def decode_ion_beat(word):
    """An output beat as a dict: kind, ctx and, on an item, the ion fields."""
    beat = unpack(ION_BEAT_FIELDS, word)
    ion = unpack(ION_FIELDS, beat["ion"])
    ion["scores"] = tuple(unpack_array(ion["scores"], 16, 4))
    ion["flags"] = unpack(FLAG_FIELDS, ion["flags"])
    ion["motion"] = unpack(MOTION_FIELDS, ion["motion"])
    beat["ion"] = ion
    return beat
