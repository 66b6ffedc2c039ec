# Tracker coast, origin shift and state job checks

import pxt_model as pm

CONFIG = pm.TrackConfig(mode=0, ion_count=4, width=128, height=32)


def ion(x, y, species=0):
    return pm.Ion(x=int(x * 256), y=int(y * 256), species=species)


def test_coast_limit_per_species():
    tracker = pm.Tracker()
    params = pm.TrackParams(coast_limit=pm.coast_limits(0xFF020301))
    assert params.coast_limit == (1, 3, 2, 255)
    chain = [ion(10, 8, 0), ion(20, 8, 1), ion(30, 8, 2), ion(40, 8, 3)]
    tracker.process(0, CONFIG, params, chain)

    # Go dark together and note the frame of each loss
    lost_at = {}
    for frame_num in range(1, 300):
        result = tracker.process(frame_num, CONFIG, params, [])
        for site in result.lost_sites:
            lost_at.setdefault(frame_num, []).append(site)
        if frame_num == 1:
            assert [t.coast for t in tracker.tracks] == [1, 1, 1, 1]
    print("losses by frame:", lost_at)

    # Species 0 at frame 2, species 2 at frame 3, species 1 at frame 4, species 3 never
    assert lost_at == {2: [0], 3: [1], 4: [0]}
    assert [t.species for t in tracker.tracks] == [3]
    assert tracker.tracks[0].coast == 255


def test_coast_limit_int_holds_for_every_species():
    params = pm.TrackParams(coast_limit=2)
    assert [params.limit_of(species) for species in range(4)] == [2, 2, 2, 2]


def test_coasting_velocity_held_at_zero():
    tracker = pm.Tracker()
    params = pm.TrackParams(alpha=0x80, beta=0x40, coast_limit=(10,) * 4)
    config = pm.TrackConfig(mode=0, ion_count=1, width=128, height=32)
    tracker.process(0, config, params, [ion(20, 10)])
    tracker.process(1, config, params, [ion(22, 11)])
    track = tracker.tracks[0]
    assert (track.x, track.y, track.vx, track.vy) == (5376, 2688, 128, 64)

    # First dark frame moves by the held velocity once, then the track stands still
    result = tracker.process(2, config, params, [])
    assert (track.x, track.y, track.vx, track.vy) == (5504, 2752, 0, 0)
    assert result.words[4] == 5504 | 2752 << 32
    site = result.job.sites[0]
    assert (site.pred_x, site.pred_y) == (5504, 2752)
    for frame_num in range(3, 9):
        result = tracker.process(frame_num, config, params, [])
        assert (track.x, track.y, track.vx, track.vy) == (5504, 2752, 0, 0)
        assert result.job.sites[0].pred_x == 5504
        assert result.words[5] >> 48 & 0xFF == frame_num - 1

    # Back on its ion: the update starts from zero velocity
    tracker.process(9, config, params, [ion(21.5, 10.75)])
    assert (track.vx, track.vy) == (0, 0)
    assert (track.x, track.y) == (5504, 2752)
    tracker.process(10, config, params, [ion(23.5, 10.75)])
    assert (track.x, track.vx) == (5504 + 256, 128)


def test_origin_shift_moves_tracks_before_prediction():
    tracker = pm.Tracker()
    params = pm.TrackParams(alpha=0x80, beta=0x40, coast_limit=(5,) * 4, skip_site=0x4000,
                            skip_ion=0x4000)
    config = pm.TrackConfig(mode=0, ion_count=2, width=128, height=32, x0=100, y0=50)
    tracker.process(0, config, params, [ion(20, 10), ion(40, 12)])
    tracker.process(1, config, params, [ion(21, 10), ion(40, 12)])
    before = [(t.x, t.y, t.vx, t.vy) for t in tracker.tracks]
    assert before == [(5248, 2560, 64, 0), (10240, 3072, 0, 0)]

    # Window moves by (+4, -2): tracks shift by (-4, +2) pixels, velocity untouched
    moved = pm.TrackConfig(mode=0, ion_count=2, width=128, height=32, x0=104, y0=48)
    result = tracker.process(2, moved, params, [])
    assert not result.status & pm.STATUS_TRACKS_CLEARED
    after = [(t.x, t.y, t.vx, t.vy) for t in tracker.tracks]
    assert after == [(5248 - 1024 + 64, 2560 + 512, 0, 0), (10240 - 1024, 3072 + 512, 0, 0)]
    assert [(s.pred_x, s.pred_y) for s in result.job.sites] == [(4288, 3072), (9216, 3584)]
    assert (result.job.x0, result.job.y0) == (104, 48)

    # The ions seen on the moved window join the shifted tracks at zero cost
    result = tracker.process(3, moved, params, [ion(16.75, 12), ion(36, 14)])
    assert result.matched == 2 and result.total_cost == 0

    # Same origin again: no shift
    result = tracker.process(4, moved, params, [ion(16.75, 12), ion(36, 14)])
    assert result.total_cost == 0


def test_origin_shift_saturates_and_skips_cleared_frames():
    tracker = pm.Tracker()
    params = pm.TrackParams(coast_limit=(255,) * 4)
    config = pm.TrackConfig(mode=0, ion_count=1, x0=0, y0=0)
    tracker.process(0, config, params, [ion(5, 5)])
    far = pm.TrackConfig(mode=0, ion_count=1, x0=0xFFFF, y0=0)
    result = tracker.process(1, far, params, [])
    assert (tracker.tracks[0].x, tracker.tracks[0].y) == (-(1 << 19), 5 * 256)
    assert result.words[4] & 0x3FFFF == 0
    back = pm.TrackConfig(mode=0, ion_count=1, x0=0, y0=0xFFFF)
    tracker.process(2, back, params, [])
    assert (tracker.tracks[0].x, tracker.tracks[0].y) == ((1 << 19) - 1, -(1 << 19))

    # A frame that clears the tracks starts from the ions, whatever the origin did
    cleared = pm.TrackConfig(mode=0, ion_count=2, x0=300, y0=7)
    result = tracker.process(3, cleared, params, [ion(9, 4)])
    assert result.status & pm.STATUS_TRACKS_CLEARED
    assert (tracker.tracks[0].x, tracker.tracks[0].y) == (9 * 256, 4 * 256)
    assert result.job.cleared and result.job.sites[0].fresh


def test_state_job_origins_and_fresh_marks():
    tracker = pm.Tracker()
    params = pm.TrackParams(coast_limit=(0, 4, 4, 4), skip_site=0x100, skip_ion=0x100)
    config = pm.TrackConfig(mode=0, ion_count=5, width=128, height=32, x0=3, y0=4)
    chain = [ion(10, 8, 1), ion(20, 8, 0), ion(30, 8, 1), ion(40, 8, 1)]
    result = tracker.process(7, config, params, chain)
    job = result.job
    assert (job.frame_num, job.mode, job.ion_count, job.x0, job.y0, job.cleared) == (7, 0, 5, 3, 4, True)
    assert [s.fresh for s in job.sites] == [True] * 4
    assert [s.species for s in job.sites] == [1, 0, 1, 1]

    # Site 1 (species 0, limit 0) is lost; a new ion enters between sites 2 and 3
    result = tracker.process(8, config, params, [chain[0], chain[2], ion(35, 8, 2), chain[3]])
    assert result.lost_sites == [1]
    job = result.job
    assert not job.cleared
    assert [(s.site, s.origin, s.fresh) for s in job.sites] == [
        (0, 0, False), (1, 2, False), (2, 0, True), (3, 3, False)]
    assert [s.species for s in job.sites] == [1, 1, 2, 1]
    for site, track in zip(job.sites, tracker.tracks):
        assert (site.pred_x, site.pred_y) == (track.x + track.vx, track.y + track.vy)
        assert not site.confirmed and site.conf_species == 0

    # An empty frame sends a job with coasting sites in the same order
    result = tracker.process(9, config, params, [])
    assert [(s.origin, s.fresh) for s in result.job.sites] == [(0, False), (1, False), (2, False),
                                                               (3, False)]


def test_state_job_carries_confirmed_species():
    tracker = pm.Tracker()
    params = pm.TrackParams(coast_limit=(3,) * 4)
    config = pm.TrackConfig(mode=0, ion_count=2, width=64, height=16)
    search = pm.SearchParams(acquire_margin=0x100, acquire_frames=2)
    scores = ((0x7000, 0x1000, 0x8000, 0x8000), (0x1000, 0x7000, 0x8000, 0x8000))
    for frame_num in range(4):
        ions = [pm.Ion(x=10 * 256, y=8 * 256, species=0, score=0x7000, margin=0x6000,
                       unfitted=False, scores=scores[0]),
                pm.Ion(x=30 * 256, y=8 * 256, species=1, score=0x7000, margin=0x6000,
                       unfitted=False, scores=scores[1])]
        result = tracker.process(frame_num, config, params, ions, search=search)
        flags = [result.answer.site_flags(site) for site in range(2)]
        job_flags = [(int(s.confirmed), s.conf_species) for s in result.job.sites]
        assert job_flags == [tuple(f) for f in flags], (frame_num, job_flags, flags)
    assert job_flags == [(1, 0), (1, 1)]
