# Calibration model checks

import numpy as np
import pytest

import cal_model
import pxt_model
from cal_model import CalFrame, CalSetup, SparseMemory, replace_row, write_list, write_map

OFFSET_BASE = 0x2000_0000
GAIN_BASE = 0x2100_0000
BAD_BASE = 0x2200_0000
STRIDE = 1024


def setup(width=32, height=8, x0=0, y0=0, bad_count=0, offset=100, gain=0x1000):
    return CalSetup(OFFSET_BASE, GAIN_BASE, STRIDE, BAD_BASE, bad_count, x0, y0, width, height,
                    offset, gain)


def test_convert_matches_global_formula():
    rng = np.random.default_rng(3)
    raw = rng.integers(0, 65536, 4000)
    offset = rng.integers(0, 65536, 4000)
    gain = rng.integers(0, 65536, 4000)
    got = cal_model.convert_pixels(raw, offset, gain)
    for k in range(0, 4000, 97):
        want = pxt_model.convert([raw[k]], offset[k], gain[k])[0]
        assert got[k] == want
    assert cal_model.convert_pixels([0xFFFF], [0], [0])[0] == 32767


def test_adjacent_bad_pixels():
    codes = list(range(0, 200, 1))
    out = replace_row(codes, {100, 101})
    # Both take the mean of 99 and 102, never the unreplaced neighbour
    assert out[100] == out[101] == (99 + 102 + 1) >> 1


def test_long_run_and_row_ends():
    codes = [10 * x for x in range(40)]
    run = set(range(5, 20))
    out = replace_row(codes, run)
    # Pixels more than eight before the run's end take the left value, the last eight the mean
    for x in range(5, 12):
        assert out[x] == codes[4]
    for x in range(12, 20):
        assert out[x] == (codes[4] + codes[20] + 1) >> 1
    out = replace_row(codes, {0, 39})
    assert out[0] == codes[1]
    assert out[39] == codes[38]
    out = replace_row(codes, set(range(0, 12)))
    assert out[:3] == codes[:3]
    assert out[4] == codes[12]


def test_mean_floor_and_flags():
    assert replace_row([-3, 0, 0], {1})[1] == -1
    assert replace_row([32767, 0, 32767], {1})[1] == 32767
    assert replace_row([-32768, 0, 32767], {1})[1] == 0
    assert replace_row([-32768, 0, -32767], {1})[1] == -32767


def test_map_words_and_bursts():
    s = setup(width=16, x0=3, y0=2)
    words = cal_model.row_map_words(OFFSET_BASE, s, 0)
    assert words[0] == OFFSET_BASE + 2 * STRIDE
    assert len(words) == (3 + 16 + 3) // 4
    s = setup(width=512, x0=1, y0=0)
    words = cal_model.row_map_words(OFFSET_BASE, s, 0)
    assert len(words) == 129
    bursts = cal_model.burst_split(words)
    assert all(len(b) <= 16 for b in bursts)
    assert all(b[0] % 128 == 0 or b is bursts[0] for b in bursts)


def test_list_rules():
    memory = SparseMemory()
    entries = [(5, 0), (3, 1), (40, 1), (7, 3), (9, 2), (8, 3), (8, 3), (1, 9), (2, 4)]
    count = write_list(memory, BAD_BASE, entries)
    s = setup(width=32, height=8, bad_count=count)
    bad, errors = cal_model.gather_list(memory, s)
    # (9, 2) and (2, 4) follow higher rows and are ignored, (40, 1) lies outside the window
    assert bad == {0: {5}, 1: {3}, 3: {7, 8}}
    assert not errors


def test_list_word_error_rows():
    memory = SparseMemory()
    entries = [(1, 2), (2, 2), (3, 5), (4, 6), (5, 7), (6, 7)]
    write_list(memory, BAD_BASE, entries)
    memory.failing.add(BAD_BASE + 8)
    s = setup(width=16, height=8, y0=1, bad_count=len(entries))
    bad, errors = cal_model.gather_list(memory, s)
    assert errors == {1}
    assert bad == {1: {1, 2}, 6: {5, 6}}
    memory.failing = {BAD_BASE}
    bad, errors = cal_model.gather_list(memory, s)
    assert errors == {0}


def test_frame_with_maps_and_origin():
    memory = SparseMemory()
    rng = np.random.default_rng(5)
    sensor_offsets = rng.integers(90, 110, (20, 40))
    sensor_gains = rng.integers(0x0C00, 0x1400, (20, 40))
    write_map(memory, OFFSET_BASE, STRIDE, sensor_offsets)
    write_map(memory, GAIN_BASE, STRIDE, sensor_gains)
    s = setup(width=16, height=8, x0=5, y0=3)
    raw = rng.integers(0, 4000, (8, 16))
    frame = CalFrame(s, memory)
    codes = frame.codes(raw)
    for y in range(8):
        for x in range(16):
            want = pxt_model.convert([raw[y, x]], sensor_offsets[y + 3, x + 5], sensor_gains[y + 3, x + 5])[0]
            assert codes[y, x] == want
    memory.failing.add(GAIN_BASE + (3 + 2) * STRIDE + 8)
    frame = CalFrame(s, memory)
    assert frame.error_rows == {2}
    codes = frame.codes(raw)
    assert list(codes[2]) == list(pxt_model.convert(raw[2], 100, 0x1000))


def test_model_counts_cal_errors():
    model = pxt_model.PxtModel()
    memory = SparseMemory()
    model.cal_memory = memory
    write_map(memory, OFFSET_BASE, STRIDE, np.full((16, 64), 100))
    write_map(memory, GAIN_BASE, STRIDE, np.full((16, 64), 0x1000))
    memory.failing.add(OFFSET_BASE + 4 * STRIDE)
    for addr, value in ((pxt_model.RING_SLOTS, 8), (pxt_model.SH_WIN_SIZE, 8 << 16 | 16), (pxt_model.CTRL, 3),
                        (pxt_model.CAL_OFFSET_BASE, OFFSET_BASE), (pxt_model.CAL_GAIN_BASE, GAIN_BASE),
                        (pxt_model.CAL_STRIDE, STRIDE), (pxt_model.CAL_CTRL, 1)):
        assert not model.write(addr, value)
    model.push_frame(np.full((8, 16), 300))
    counters = model.counters()
    assert counters["CNT_CAL_ERRORS"] == 1
    assert model.irq_status & pxt_model.IRQ_CAL_ERROR
    kinds = [pxt_model.decode_event(event) for event in model.events()]
    assert any(kind == pxt_model.EV_ERROR and payload == pxt_model.ERR_CAL for kind, _, payload, _ in kinds)
    assert model.records()[0][2][1] & pxt_model.STATUS_CAL_ERROR


def failing_row_model(failing_row):
    model = pxt_model.PxtModel()
    memory = SparseMemory()
    model.cal_memory = memory
    write_map(memory, OFFSET_BASE, STRIDE, np.full((16, 64), 100))
    write_map(memory, GAIN_BASE, STRIDE, np.full((16, 64), 0x1000))
    memory.failing.add(OFFSET_BASE + failing_row * STRIDE)
    for addr, value in ((pxt_model.RING_SLOTS, 8), (pxt_model.SH_WIN_SIZE, 8 << 16 | 16), (pxt_model.CTRL, 3),
                        (pxt_model.CAL_OFFSET_BASE, OFFSET_BASE), (pxt_model.CAL_GAIN_BASE, GAIN_BASE),
                        (pxt_model.CAL_STRIDE, STRIDE), (pxt_model.CAL_CTRL, 1)):
        assert not model.write(addr, value)
    return model


def error_causes(model):
    return [(payload, frame) for kind, _, payload, frame in map(pxt_model.decode_event, model.events())
            if kind == pxt_model.EV_ERROR]


def test_start_with_last_on_failed_row_0():
    model = failing_row_model(0)
    model.push_beats([(300, 1, 1)])
    assert error_causes(model) == [(pxt_model.ERR_CAL, 0), (pxt_model.ERR_SHORT_LINE, 0)]
    assert model.counters()["CNT_CAL_ERRORS"] == 1

    # The same pixel aborting a cut frame: the older frame's abort first
    model.push_beats([(300, 1, 0)] + [(300, 0, 0)] * 4 + [(300, 1, 1)])
    assert error_causes(model)[2:] == [(pxt_model.ERR_CAL, 1), (pxt_model.ERR_SOF_MID_LINE, 1),
                                       (pxt_model.ERR_CAL, 2), (pxt_model.ERR_SHORT_LINE, 2)]


def test_short_line_on_first_pixel_of_failed_row():
    model = failing_row_model(3)
    line = [(300, 0, 0)] * 15 + [(300, 0, 1)]
    model.push_beats([(300, 1, 0)] + line[1:] + line * 2 + [(300, 0, 1)])
    assert model.counters()["CNT_CAL_ERRORS"] == 0
    assert error_causes(model) == [(pxt_model.ERR_SHORT_LINE, 0)]
    model.push_beats([(300, 1, 0)] + line[1:] + line * 2 + [(300, 0, 0), (300, 0, 1)])
    assert model.counters()["CNT_CAL_ERRORS"] == 1
    assert error_causes(model)[1:] == [(pxt_model.ERR_CAL, 1), (pxt_model.ERR_SHORT_LINE, 1)]


def test_abort_ends_the_row_for_replacement():
    codes = [100, 32767, 200, 300, 400]
    assert replace_row(codes, {2}, end=3)[:3] == [100, 32767, 32767]
    assert replace_row(codes, {2}, end=4)[:3] == [100, 32767, (32767 + 300 + 1) >> 1]
    assert replace_row(codes, {0, 1}, end=1)[:1] == [100]


if __name__ == "__main__":
    raise SystemExit(pytest.main([__file__, "-v"]))
