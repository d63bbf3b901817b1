import random
from dataclasses import replace

import pytest

from tn_model import (
    PEND_DEPTH,
    Color,
    Drop,
    GlbCfg,
    Meta,
    ModelError,
    PauseChecker,
    PgCfg,
    QCfg,
    SchCfg,
    Scheduler,
    TnModel,
    alpha,
    cells_of,
    headroom_cells,
)


def small_model(**kwargs):
    return TnModel(num_ports=4, num_cells=4096, num_classes=4, **kwargs)


def test_alpha_codes():
    assert alpha(0, 1280) == 10
    assert alpha(6, 1001) == 500
    assert alpha(7, 1001) == 1001
    assert alpha(10, 100) == 800
    assert alpha(15, 100) == 800
    assert alpha(0, 127) == 0


def test_cells_of():
    assert cells_of(1) == 1
    assert cells_of(128) == 1
    assert cells_of(129) == 2
    assert cells_of(9216) == 72
    assert cells_of(20000) == 72


def test_headroom_example():
    assert headroom_cells(100, 3840) == 351
    assert headroom_cells(0, 0) == -(-2 * (2 * 9236 + 84) // 149) + 8


def test_meta_layout():
    meta = Meta(mcast=True, dest=0xABC, tc=5, color=3, ecn=True, pg=6)
    word = meta.pack()
    assert word >> 21 == 1
    assert word >> 9 & 0xFFF == 0xABC
    assert word >> 6 & 7 == 5
    assert word >> 4 & 3 == 3
    assert word >> 3 & 1 == 1
    assert word & 7 == 6
    assert word < 1 << 22
    assert Meta.unpack(word) == meta


def test_upper_class_bit_ignored_with_four_classes():
    model = small_model()
    verdict = model.admit(0, Meta(dest=1, tc=6, pg=5), 64)
    assert verdict.admit
    assert verdict.queue == 1 * 4 + 2
    assert model.ing_cells(0, 1) == 1


def test_charge_order_and_return_order():
    model = small_model()
    pg = [PgCfg(lossless=True, min=2, headroom=50, xoff=3, xon=1)] * 4
    model.commit(pg_cfg=pg)
    for _ in range(2):
        model.charge(0, 0)
    assert model.ing_parts(0, 0) == (2, 0, 0)
    for _ in range(3):
        model.charge(0, 0)
    assert model.ing_parts(0, 0) == (2, 3, 0)
    assert model.xoff(0, 0)
    model.charge(0, 0)
    assert model.ing_parts(0, 0) == (2, 3, 1)
    assert model.headroom_used() == 1
    assert model.shared_used() == 3

    model.free(0, 0, 2)
    assert model.ing_parts(0, 0) == (2, 2, 0)
    model.free(0, 0, 4)
    assert model.ing_parts(0, 0) == (0, 0, 0)
    with pytest.raises(ModelError):
        model.free(0, 0)


def test_lossy_doom_drops_as_ingress_and_releases():
    model = small_model()
    model.commit(glb=GlbCfg(shared_size=16 + 64), pg_cfg=[PgCfg(min=4, alpha=7)] * 4,
                 q_cfg=[QCfg(min=4096)] * 4)
    # free shared is 64 after the margin, so the group stops at 4 + 64 cells
    admitted = 0
    while True:
        verdict = model.admit(0, Meta(dest=1), 1024)
        if not verdict.admit:
            break
        admitted += 1
    assert verdict.reason == Drop.INGRESS
    assert model.drop_count(Drop.INGRESS) == 1
    assert model.q_drop_count(1 * 4) == 1
    imin, ishr, _ = model.ing_parts(0, 0)
    assert imin == 4
    # the packet that met doom left nothing charged
    assert imin + ishr == admitted * 8


def test_lossy_doom_threshold_is_exact():
    model = small_model()
    model.commit(glb=GlbCfg(shared_size=16 + 40), pg_cfg=[PgCfg(min=0, alpha=7)] * 4,
                 q_cfg=[QCfg(min=4096)] * 4)
    for _ in range(4):
        assert model.admit(0, Meta(dest=1), 128 * 5).admit
    # 20 shared, free 36 minus 16 is 20, so the next cell is doomed
    assert model.doomed(0, 0)
    verdict = model.admit(0, Meta(dest=2), 64)
    assert verdict.reason == Drop.INGRESS
    assert verdict.cells == 0


def test_decision_order():
    model = small_model()
    assert model.admit(0, Meta(dest=9, mcast=True), 64, Drop.ERROR).reason == Drop.ERROR
    assert model.admit(0, Meta(dest=9, mcast=True), 20000).reason == Drop.OVERSIZE
    assert model.admit(0, Meta(dest=1), 20000, Drop.ERROR).reason == Drop.OVERSIZE
    assert model.admit(0, Meta(dest=1, mcast=True), 64).reason == Drop.BAD_DEST
    assert model.admit(0, Meta(dest=4), 64).reason == Drop.BAD_DEST
    model.set_flush(2, True)
    assert model.admit(0, Meta(dest=2), 64).reason == Drop.FLUSH
    model.set_flush(2, False)
    assert model.admit(0, Meta(dest=2), 64).admit
    assert model.drop_count(Drop.BAD_DEST) == 2
    assert model.q_drop_count(2 * 4) == 1
    assert model.free_count() == 4096 - 1


def test_doom_is_counted_before_error_and_oversize():
    model = small_model()
    model.commit(glb=GlbCfg(shared_size=16), pg_cfg=[PgCfg(min=2, alpha=7)] * 4)
    assert model.admit(0, Meta(dest=1), 256).admit
    assert model.admit(0, Meta(dest=1), 64, Drop.ERROR).reason == Drop.INGRESS
    assert model.admit(0, Meta(dest=1), 20000).reason == Drop.INGRESS
    assert model.drop_count(Drop.INGRESS) == 2


def test_error_and_oversize_release_their_cells():
    model = small_model()
    verdict = model.admit(1, Meta(dest=0), 20000)
    assert verdict.reason == Drop.OVERSIZE
    assert verdict.cells == 72
    verdict = model.admit(1, Meta(dest=0), 300, Drop.ERROR)
    assert verdict.cells == 3
    assert model.idle()


def test_queue_cell_threshold_per_color():
    shared = 16 + 128
    # nothing is in the shared pool, so the limits are 10 + 128, 64 and 32
    limits = {Color.GREEN: 138, Color.YELLOW: 74, Color.RED: 42, 3: 42}
    for color, limit in limits.items():
        model = small_model()
        model.commit(glb=GlbCfg(shared_size=shared),
                     q_cfg=[QCfg(min=10, alpha=(7, 6, 5))] * 4,
                     pg_cfg=[PgCfg(min=4096)] * 4)
        cells = 0
        while True:
            verdict = model.admit(0, Meta(dest=3, color=color), 128)
            if not verdict.admit:
                break
            cells += 1
        assert cells == limit
        assert verdict.reason == Drop.QUEUE_CELLS


def test_queue_overshoot_is_one_packet():
    model = small_model()
    model.commit(q_cfg=[QCfg(min=10, alpha=(0, 0, 0))] * 4, pg_cfg=[PgCfg(min=4096)] * 4)
    assert model.admit(0, Meta(dest=1), 128 * 9).admit
    assert model.admit(0, Meta(dest=1), 9216).admit
    assert model.q_cells(4) == 81
    assert model.admit(0, Meta(dest=1), 64).reason == Drop.QUEUE_CELLS
    assert model.q_cells(4) <= model.queue_limit(4, Color.GREEN)


def test_queue_descriptor_threshold():
    model = small_model()
    model.commit(q_cfg=[QCfg(min=4096, desc_min=3, desc_alpha=0)] * 4,
                 pg_cfg=[PgCfg(min=4096)] * 4)
    free = model.desc_cap - 16
    extra = alpha(0, free)
    for _ in range(3 + extra):
        assert model.admit(0, Meta(dest=2), 64).admit
    assert model.admit(0, Meta(dest=2), 64).reason == Drop.QUEUE_DESC


def test_descriptor_pool_and_reserve():
    model = TnModel(num_ports=4, num_cells=4096, num_classes=4)
    model.commit(q_cfg=[QCfg(min=1 << 20, desc_min=1 << 20),
                        QCfg(lossless=True)] * 2,
                 pg_cfg=[PgCfg(min=1 << 20)] * 4,
                 glb=GlbCfg(shared_size=0, desc_reserve=10))
    lossy = 0
    while model.admit(0, Meta(dest=lossy % 4, tc=0), 1).admit:
        lossy += 1
    assert lossy == model.desc_cap - 10
    assert model.drop_count(Drop.DESC_POOL) == 1
    lossless = 0
    while model.admit(1, Meta(dest=0, tc=1), 1).admit:
        lossless += 1
    assert lossless == 10
    assert model.desc_used() == model.desc_cap


def test_reserve_above_capacity_drops_every_lossy_packet():
    model = small_model()
    model.commit(glb=GlbCfg(shared_size=1000, desc_reserve=0xFFFF))
    assert model.admit(0, Meta(dest=0), 64).reason == Drop.DESC_POOL


def test_ecn_mark_uses_count_before_the_packet():
    model = small_model()
    model.commit(q_cfg=[QCfg(min=4096, mark=3)] * 4)
    marks = [model.admit(0, Meta(dest=1, ecn=True), 128).mark for _ in range(5)]
    assert marks == [False, False, False, True, True]
    assert not model.admit(0, Meta(dest=1, ecn=False), 128).mark
    assert model.q_mark_count(4) == 2


def test_two_packets_for_the_last_cell():
    model = small_model()
    model.commit(q_cfg=[QCfg(min=3, alpha=(0, 0, 0))] * 4, pg_cfg=[PgCfg(min=4096)] * 4,
                 glb=GlbCfg(shared_size=100))
    assert model.admit(0, Meta(dest=1), 256).admit
    first = model.admit(2, Meta(dest=1), 128)
    second = model.admit(3, Meta(dest=1), 128)
    assert first.admit and not second.admit
    assert second.reason == Drop.QUEUE_CELLS


def lossless_setup(model, headroom):
    lossless = PgCfg(lossless=True, min=8, headroom=headroom, xoff=32, xon=4, alpha=0)
    lossy = PgCfg(min=8, alpha=15)
    model.commit(pg_cfg=[lossless, lossy, lossy, lossy],
                 q_cfg=[QCfg(lossless=True)] + [QCfg(min=4096)] * 3,
                 glb=GlbCfg(shared_size=200))


def fill_shared(model):
    sent = 0
    while model.admit(1, Meta(dest=2, tc=1, pg=1), 128).admit:
        sent += 1
    return sent


def test_xoff_hysteresis_holds_until_headroom_empty():
    model = small_model()
    lossless = Meta(dest=1, tc=0, pg=0)
    lossless_setup(model, headroom=40)
    for _ in range(8):
        assert model.admit(0, lossless, 128).admit
    assert not model.xoff(0, 0)

    # a lossy neighbor uses up the pool, the lossless group's class stays paused
    neighbor = fill_shared(model)
    assert model.xoff(0, 0)
    for _ in range(10):
        assert model.admit(0, lossless, 128).admit
    assert model.ing_parts(0, 0) == (8, 0, 10)

    # the pool frees up, but the headroom is still charged
    for _ in range(neighbor):
        model.send(2 * 4 + 1)
    assert not model._xoff_set(0, 0)
    assert model.xoff(0, 0)
    for sent in range(10):
        assert model.xoff(0, 0)
        model.send(1 * 4 + 0)
    assert model.ing_parts(0, 0) == (8, 0, 0)
    assert not model.xoff(0, 0)

    # a second episode finds the whole headroom
    fill_shared(model)
    assert model.xoff(0, 0)
    for _ in range(40):
        assert model.admit(0, lossless, 128).admit
    verdict = model.admit(0, lossless, 128)
    assert verdict.reason == Drop.HEADROOM
    assert model.drop_count(Drop.HEADROOM) == 1


def test_xoff_held_while_headroom_charged():
    model = small_model()
    lossless_setup(model, headroom=40)
    fill_shared(model)
    for _ in range(9):
        model.admit(0, Meta(dest=1, tc=0, pg=0), 128)
    assert model.ing_parts(0, 0) == (8, 0, 1)
    model.send(2 * 4 + 1)
    while model.queues[2 * 4 + 1]:
        model.send(2 * 4 + 1)
    assert model.xoff(0, 0)


def test_xoff_rise_names_the_crossing_cell():
    model = small_model()
    lossless_setup(model, headroom=40)
    verdict = model.admit(0, Meta(dest=1, tc=0, pg=0), 128 * 50)
    # eight cells of minimum, then the shared part reaches 1/128 of the free pool
    limit = min(32, (200 - 16) >> 7)
    assert verdict.xoff_rises == [(8 + limit - 1, 0, 0)]


def test_xoff_from_used_up_pool_and_descriptors():
    model = small_model()
    pg = [PgCfg(lossless=True, min=2, xoff=1000, xon=1000, headroom=100,
                desc_xoff=5, desc_xon=2)] * 4
    model.commit(pg_cfg=pg, q_cfg=[QCfg(lossless=True)] * 4, glb=GlbCfg(shared_size=16))
    model.admit(0, Meta(dest=1, pg=1, tc=1), 256)
    assert model.xoff(0, 1)
    model = small_model()
    model.commit(pg_cfg=pg, q_cfg=[QCfg(lossless=True)] * 4, glb=GlbCfg(shared_size=2000))
    for _ in range(5):
        model.admit(0, Meta(dest=1, pg=1, tc=1), 1)
    assert model.xoff(0, 1)
    for _ in range(3):
        model.send(5)
    assert model.xoff(0, 1)
    model.send(5)
    assert not model.xoff(0, 1)


def test_lossy_group_never_raises_xoff():
    model = small_model()
    model.commit(glb=GlbCfg(shared_size=0))
    for _ in range(40):
        model.admit(0, Meta(dest=1), 64)
    assert not any(model.xoff(0, g) for g in range(4))


def test_drain_returns_everything():
    rng = random.Random(3)
    model = small_model()
    model.commit(q_cfg=[QCfg(min=64, alpha=(7, 6, 5))] * 4, glb=GlbCfg(shared_size=2000))
    for _ in range(500):
        meta = Meta(dest=rng.randrange(5), tc=rng.randrange(4), pg=rng.randrange(4),
                    color=rng.randrange(4), ecn=rng.random() < 0.5)
        model.admit(rng.randrange(4), meta, rng.randrange(1, 9300),
                    Drop.ERROR if rng.random() < 0.05 else Drop.NONE)
    for port in range(4):
        while (queue := model.select(port)) is not None:
            model.send(queue)
    assert model.idle()


def test_order_check_per_ingress_port():
    model = small_model()
    model.admit(0, Meta(dest=1), 64, tag="a")
    model.admit(1, Meta(dest=1), 64, tag="b")
    model.admit(0, Meta(dest=1), 64, tag="c")
    model.dequeue(4, "b")
    with pytest.raises(ModelError):
        model.dequeue(4, "c")


def test_strict_priority_between_groups():
    model = small_model()
    sch = [[SchCfg(quantum=1000, group=c % 2) for c in range(4)] for _ in range(4)]
    model.commit(sch_cfg=sch, q_cfg=[QCfg(min=4096)] * 4)
    for cls in range(4):
        for _ in range(3):
            model.admit(0, Meta(dest=2, tc=cls), 100)
    served = []
    while (queue := model.select(2)) is not None:
        served.append(queue % 4)
        model.send(queue)
    assert set(served[:6]) == {1, 3}
    assert set(served[6:]) == {0, 2}


def test_pause_removes_a_class():
    model = small_model()
    model.commit(q_cfg=[QCfg(min=4096)] * 4)
    model.admit(0, Meta(dest=3, tc=2), 100)
    assert model.select(3, paused={2}) is None
    model.set_flush(3, True)
    assert model.select(3, paused={2}) == 3 * 4 + 2


def test_strict_priority_over_queues_that_may_be_served():
    rng = random.Random(13)
    model = TnModel(num_ports=4, num_cells=8192, num_classes=8)
    sch = [[SchCfg(quantum=rng.randrange(64, 4097), group=rng.randrange(4)) for _ in range(8)]
           for _ in range(4)]
    model.commit(sch_cfg=sch, q_cfg=[QCfg(min=4096)] * 8, glb=GlbCfg(shared_size=0))
    for _ in range(4000):
        if rng.random() < 0.6:
            model.admit(0, Meta(dest=1, tc=rng.randrange(8)), rng.randrange(64, 1519))
        paused = set(rng.sample(range(8), rng.randrange(4)))
        servable = [c for c in range(8) if model.queues[8 + c] and c not in paused]
        queue = model.select(1, paused=paused)
        if not servable:
            assert queue is None
            continue
        assert queue % 8 in servable
        assert sch[1][queue % 8].group == max(sch[1][c].group for c in servable)
        model.send(queue)


def test_minimum_rate_tier_comes_first_and_is_not_charged():
    scheduler = Scheduler(4)
    cfg = [SchCfg(quantum=1000, group=g) for g in (0, 0, 1, 1)]
    served = []
    for _ in range(4):
        cls = scheduler.select(cfg, [0, 1, 2, 3], below_min={0, 1})
        served.append(cls)
        scheduler.charge(cls, 1500, False)
    assert served == [0, 1, 0, 1]
    assert scheduler.deficit == [0, 0, 0, 0]

    # a paused queue is never served for its minimum rate
    assert scheduler.select(cfg, [1, 2, 3], below_min={0}) in (2, 3)


def test_equal_deficits_take_turns():
    scheduler = Scheduler(4)
    cfg = [SchCfg(quantum=1000)] * 4
    served = []
    for _ in range(8):
        cls = scheduler.select(cfg, [0, 1, 2, 3])
        served.append(cls)
        scheduler.charge(cls, 100, False)
    assert served == [0, 1, 2, 3, 0, 1, 2, 3]


def test_deficit_of_emptied_and_held_queues():
    scheduler = Scheduler(4)
    cfg = [SchCfg(quantum=1000)] * 4

    # the charge of queue 0 takes the group below zero, so every servable queue is credited
    assert scheduler.select(cfg, [0, 1, 2]) == 0
    scheduler.charge(0, 300, False)
    assert scheduler.deficit == [700, 1000, 1000, 0]

    # an emptied queue loses a positive deficit
    assert scheduler.select(cfg, [0, 1, 2]) == 1
    scheduler.charge(1, 200, True)
    assert scheduler.deficit == [700, 0, 1000, 0]

    assert scheduler.select(cfg, [0, 2]) == 2
    scheduler.charge(2, 1500, False)
    assert scheduler.deficit == [700, 0, -500, 0]

    # queue 2 is now paused, and emptied queue 0 keeps its negative deficit
    assert scheduler.select(cfg, [0]) == 0
    scheduler.charge(0, 1500, True)
    assert scheduler.deficit == [-800, 0, -500, 0]

    # the next credit pays off the debt of queue 0 and leaves held queue 2 alone
    assert scheduler.select(cfg, [0, 1]) == 1
    assert scheduler.deficit == [200, 1000, -500, 0]


def test_emptied_queue_through_the_model():
    model = small_model()
    model.commit(q_cfg=[QCfg(min=4096)] * 4)
    model.admit(0, Meta(dest=1, tc=0), 100)
    model.admit(0, Meta(dest=1, tc=1), 100)
    model.admit(0, Meta(dest=1, tc=1), 100)
    model.send(model.select(1))
    model.send(model.select(1))
    deficit = model.schedulers[1].deficit
    assert deficit[0] == -100 and deficit[1] == 1436

    # the last packet empties queue 1, which gives up its positive deficit
    model.send(model.select(1))
    assert deficit[1] == 0


def share_error(trace, quanta, window=256 * 1024):
    """Largest difference from quantum / sum of quanta over every run of packets from
    one packet on that first reaches the window."""
    weight = [q / sum(quanta) for q in quanta]
    sent = [0] * len(quanta)
    total = 0
    end = 0
    worst = 0.0
    for cls, nbytes in trace:
        while total < window and end < len(trace):
            sent[trace[end][0]] += trace[end][1]
            total += trace[end][1]
            end += 1
        if total < window:
            break
        worst = max(worst, max(abs(s / total - w) for s, w in zip(sent, weight)))
        sent[cls] -= nbytes
        total -= nbytes
    return worst


def random_quanta(seed):
    rng = random.Random(seed)
    low = rng.randrange(64, 257)
    quanta = [low, 16 * low] + [rng.randrange(low, 16 * low + 1) for _ in range(2)]
    rng.shuffle(quanta)
    return tuple(quanta)


SHARE_CASES = [
    ((256,) * 7 + (4096,), (1518, 1519)),
    ((256,) * 3 + (4096,), (1518, 1519)),
    ((256,) * 3 + (4096,), (64, 1519)),
    ((64, 1024, 64, 64), (64, 1519)),
] + [(random_quanta(seed), (64, 1519)) for seed in range(4)]


@pytest.mark.parametrize("quanta, sizes", SHARE_CASES)
def test_dwrr_shares(quanta, sizes):
    rng = random.Random(sum(quanta))
    classes = 8 if len(quanta) > 4 else 4
    model = TnModel(num_ports=4, num_cells=8192, num_classes=classes)
    sch = [[SchCfg(quantum=q, group=0) for q in quanta] for _ in range(4)]
    model.commit(sch_cfg=sch, q_cfg=[QCfg(min=1 << 20)] * classes,
                 pg_cfg=[PgCfg(min=1 << 20)] * classes, glb=GlbCfg(shared_size=0))
    trace = []
    for _ in range(3000):
        for cls in range(classes):
            while len(model.queues[cls]) < 4:
                model.admit(0, Meta(dest=0, tc=cls), rng.randrange(*sizes))
        desc = model.send(model.select(0))
        trace.append((desc.queue, desc.nbytes))
    assert share_error(trace, quanta) <= 0.02


def test_pause_checker():
    checker = PauseChecker()
    checker.sample(10, 0, 1, True)
    checker.start(10, 0, 1)
    checker.start(11, 0, 1)
    checker.start(15, 0, 1)
    assert not checker.violations
    checker.start(20, 0, 1)
    assert checker.violations == [(20, 0, 1, 3)]
    checker.sample(30, 0, 1, False)
    checker.start(31, 0, 1)
    checker.sample(40, 0, 1, True)
    checker.start(41, 0, 1)
    assert checker.worst == 3
    assert len(checker.violations) == 1


def test_random_bounds():
    rng = random.Random(11)
    model = TnModel(num_ports=16, num_cells=32768, num_classes=8)
    q = [QCfg(min=32, alpha=(rng.randrange(3, 9),) * 3) for _ in range(8)]
    model.commit(q_cfg=q, glb=GlbCfg(shared_size=20000))
    for _ in range(3000):
        meta = Meta(dest=rng.randrange(16), tc=rng.randrange(8), pg=rng.randrange(8),
                    color=rng.randrange(3))
        free = model.free_shared()
        verdict = model.admit(rng.randrange(16), meta, rng.choice([64, 129, 1518, 9216]))
        if verdict.admit:
            assert model.q_cells(verdict.queue) <= model.queue_limit(verdict.queue, meta.color,
                                                                     free)
        if rng.random() < 0.3:
            port = rng.randrange(16)
            queue = model.select(port, paused={rng.randrange(8)})
            if queue is not None:
                model.send(queue)
    assert model.free_count() + sum(model.ing_cells(p, g) for p in range(16)
                                    for g in range(8)) == 32768


def test_deferred_release():
    model = small_model(defer_release=True)
    model.admit(0, Meta(dest=0), 500, Drop.ERROR)
    assert model.ing_cells(0, 0) == 4
    assert model.release() == 1
    assert model.idle()


def test_commit_copies_configuration():
    model = small_model()
    pg = [PgCfg(min=3)] * 4
    model.commit(pg_cfg=pg)
    pg[0] = replace(pg[0], min=99)
    assert model.pg_cfg[0].min == 3


def mcast_model(**kwargs):
    model = small_model(**kwargs)
    model.commit(q_cfg=[QCfg(min=4096)] * 4, pg_cfg=[PgCfg(min=4096)] * 4,
                 glb=GlbCfg(shared_size=0))
    return model


def test_group_table_write_and_read():
    model = small_model()
    assert model.read_group(5) == 0
    model.write_group(5, 0xFFFF)
    assert model.read_group(5) == 0xF
    model.write_group(5, 0x6)
    assert model.read_group(5) == 0x6
    model.write_group(4096, 0x1)
    assert model.read_group(4096) == 0


def test_group_checks():
    model = TnModel(num_ports=4, num_cells=4096, num_classes=4, num_groups=256)
    model.write_group(3, 0x3)
    assert model.admit(0, Meta(mcast=True, dest=7), 64).reason == Drop.BAD_DEST
    assert model.admit(0, Meta(mcast=True, dest=256), 64).reason == Drop.BAD_DEST
    assert model.admit(0, Meta(mcast=True, dest=3), 64).admitted == [0, 1]
    assert model.drop_count(Drop.BAD_DEST) == 2
    assert not any(model.q_drop_count(q) for q in range(16))
    assert model.free_count() == 4096 - 1


def test_broadcast_counts():
    model = mcast_model()
    model.write_group(1, 0xF)
    verdict = model.admit(2, Meta(mcast=True, dest=1, tc=3, pg=1), 300)
    assert verdict.admit and verdict.pending
    assert verdict.admitted == [0, 1, 2, 3]
    assert model.ing_cells(2, 1) == 3
    assert model.free_count() == 4096 - 3
    for egress in range(4):
        assert model.q_cells(egress * 4 + 3) == 3
        assert model.q_desc(egress * 4 + 3) == 1
    assert model.ing_desc(2, 1) == 4
    assert model.desc_used() == 4
    assert model.pend_used() == 1
    assert model.pend_count(2, 1) == 1
    assert model.pend_class_count(2, 3) == 1


def test_cells_freed_after_last_copy():
    model = mcast_model()
    model.write_group(1, 0xB)
    model.admit(0, Meta(mcast=True, dest=1), 200, tag="m")
    model.send(3 * 4, "m")
    assert model.pend_used() == 0
    assert model.free_count() == 4096 - 2
    model.send(0, "m")
    assert model.free_count() == 4096 - 2
    model.send(1 * 4, "m")
    assert model.free_count() == 4096
    assert model.idle()
    with pytest.raises(ModelError):
        model.send(1 * 4)


def test_copy_checks_flush_and_watchdog():
    model = mcast_model()
    model.write_group(2, 0xF)
    model.set_flush(1, True)
    model.set_watchdog_drop(3 * 4 + 2, True)
    verdict = model.admit(0, Meta(mcast=True, dest=2, tc=2), 64)
    assert verdict.admitted == [0, 2]
    assert verdict.copies[1].reason == Drop.FLUSH
    assert verdict.copies[3].reason == Drop.WATCHDOG
    assert model.drop_count(Drop.FLUSH) == 1
    assert model.drop_count(Drop.WATCHDOG) == 1
    assert model.q_drop_count(1 * 4 + 2) == 1
    assert model.q_drop_count(3 * 4 + 2) == 1
    assert model.desc_used() == 2


def test_every_copy_dropped_releases_the_packet():
    model = mcast_model()
    model.write_group(2, 0x5)
    model.set_flush(0, True)
    model.set_flush(2, True)
    verdict = model.admit(1, Meta(mcast=True, dest=2), 1000)
    assert not verdict.admit
    assert verdict.reason == Drop.FLUSH
    assert model.drop_count(Drop.FLUSH) == 2
    assert model.pend_used() == 0
    assert model.idle()


def test_queue_checks_and_marks_per_copy():
    model = small_model()
    model.commit(q_cfg=[QCfg(min=4, alpha=(0, 0, 0), mark=2)] * 4,
                 pg_cfg=[PgCfg(min=4096)] * 4, glb=GlbCfg(shared_size=0))
    model.write_group(9, 0x7)
    model.admit(3, Meta(dest=0), 256)
    model.admit(3, Meta(dest=1), 512)
    verdict = model.admit(3, Meta(mcast=True, dest=9, ecn=True), 128)
    assert verdict.admitted == [0, 2]
    assert verdict.copies[0].mark and not verdict.copies[2].mark
    assert verdict.copies[1].reason == Drop.QUEUE_CELLS
    assert model.q_mark_count(0) == 1
    assert model.q_drop_count(4) == 1
    assert model.drop_count(Drop.QUEUE_CELLS) == 1


def test_queue_descriptor_check_per_copy():
    model = small_model()
    model.commit(q_cfg=[QCfg(min=4096, desc_min=1, desc_alpha=0)] * 4,
                 pg_cfg=[PgCfg(min=4096)] * 4, glb=GlbCfg(shared_size=0))
    model.write_group(1, 0x3)
    while model.admit(0, Meta(dest=1), 64).admit:
        model.replicate()
    verdict = model.admit(0, Meta(mcast=True, dest=1), 64)
    assert verdict.admitted == [0]
    assert verdict.copies[1].reason == Drop.QUEUE_DESC


def test_descriptor_pool_counts_every_remaining_copy():
    model = small_model()
    model.commit(q_cfg=[QCfg(min=1 << 20, desc_min=1 << 20)] * 4,
                 pg_cfg=[PgCfg(min=1 << 20)] * 4, glb=GlbCfg(shared_size=0))
    while model.desc_used() < model.desc_cap - 3:
        model.admit(0, Meta(dest=model.desc_used() % 4), 1)
        model.replicate()
    model.write_group(1, 0xF)
    verdict = model.admit(1, Meta(mcast=True, dest=1), 64)
    assert verdict.reason == Drop.DESC_POOL
    assert model.drop_count(Drop.DESC_POOL) == 1
    assert not any(model.q_drop_count(q) for q in range(16))
    model.write_group(1, 0x7)
    assert model.admit(1, Meta(mcast=True, dest=1), 64).admit
    assert model.desc_used() == model.desc_cap


def test_pending_reserve():
    model = mcast_model()
    model.commit(pg_cfg=[PgCfg(min=4096), PgCfg(min=4096, lossless=True)] * 2,
                 glb=GlbCfg(shared_size=0, pend_reserve=4))
    model.write_group(1, 0x2)
    for _ in range(PEND_DEPTH - 4):
        assert model.admit(0, Meta(mcast=True, dest=1, pg=0), 1).admit
    verdict = model.admit(0, Meta(mcast=True, dest=1, pg=0), 1)
    assert verdict.reason == Drop.PENDING_FULL
    assert not model.pending_full_irq
    for _ in range(4):
        assert model.admit(2, Meta(mcast=True, dest=1, pg=1, tc=1), 1).admit
    verdict = model.admit(2, Meta(mcast=True, dest=1, pg=1, tc=1), 1)
    assert verdict.reason == Drop.PENDING_FULL
    assert model.pending_full_irq
    assert model.drop_count(Drop.PENDING_FULL) == 2
    assert not any(model.q_drop_count(q) for q in range(16))

    # unicast of another port is not diverted and never needs an entry
    assert not model.admit(3, Meta(dest=1), 64).pending
    assert model.admit(3, Meta(dest=1), 64).admit


def test_unicast_diverted_behind_pending_multicast():
    model = mcast_model()
    model.write_group(1, 0x6)
    model.admit(0, Meta(mcast=True, dest=1, tc=2), 64, tag="m")
    assert model.admit(0, Meta(dest=2, tc=2), 64, tag="u").pending
    assert not model.admit(0, Meta(dest=2, tc=1), 64).pending
    assert not model.admit(1, Meta(dest=2, tc=2), 64).pending
    assert model.pend_used() == 2
    assert model.pend_class_count(0, 2) == 2

    # the diverted packet cannot leave ahead of the multicast copy
    with pytest.raises(ModelError):
        model.dequeue(2 * 4 + 2, "u")
    model.send(2 * 4 + 2, "m")
    assert model.pend_class_count(0, 2) == 1
    model.send(2 * 4 + 2, "u")
    assert model.pend_used() == 0
    assert not model.admit(0, Meta(dest=2, tc=2), 64).pending


def test_replication_order_and_counts():
    model = mcast_model()
    model.write_group(1, 0xD)
    model.write_group(2, 0x2)
    model.admit(1, Meta(mcast=True, dest=1), 64, tag="a")
    model.admit(2, Meta(mcast=True, dest=2), 64, tag="b")
    moved = model.replicate(2)
    assert [d.queue for d in moved] == [0, 8]
    assert model.pend_used() == 2
    assert model.pend_count(1, 0) == 1
    moved = model.replicate(2)
    assert [(d.tag, d.queue) for d in moved] == [("a", 12), ("b", 4)]
    assert model.pend_used() == 0
    assert model.pend_count(1, 0) == 0


def test_sending_a_copy_replicates_the_copies_ahead():
    model = mcast_model()
    model.write_group(1, 0xF)
    model.admit(0, Meta(mcast=True, dest=1), 64, tag="a")
    model.admit(1, Meta(mcast=True, dest=1), 64, tag="b")
    model.send(0, "b")
    assert model.pend_used() == 1
    assert len(model.pending_copies()) == 3
    assert model.pending_copies(3)[0].tag == "b"


def test_pending_count_raises_xoff():
    model = mcast_model()
    lossless = PgCfg(lossless=True, min=4096, pend_xoff=3, pend_xon=1)
    model.commit(pg_cfg=[lossless] * 4)
    model.write_group(1, 0x2)
    for _ in range(2):
        model.admit(0, Meta(mcast=True, dest=1), 64)
    assert not model.xoff(0, 0)
    model.admit(0, Meta(mcast=True, dest=1), 64)
    assert model.xoff(0, 0)
    model.replicate(2)
    assert model.pend_count(0, 0) == 1
    assert model.xoff(0, 0)
    model.replicate(1)
    assert not model.xoff(0, 0)


def test_flush_discards_pending_copy_once():
    model = mcast_model()
    model.write_group(1, 0x3)
    model.admit(2, Meta(mcast=True, dest=1), 300, tag="m")
    model.set_flush(1, True)
    gone = model.discard(1)
    assert [d.tag for d in gone] == ["m"]
    assert model.drop_count(Drop.FLUSH) == 1
    assert model.q_drop_count(4) == 1
    assert model.pend_used() == 0
    assert model.free_count() == 4096 - 3
    model.send(0, "m")
    assert model.idle()


def test_group_rewrite_keeps_admitted_copies():
    model = mcast_model()
    model.write_group(4, 0x3)
    old = model.admit(0, Meta(mcast=True, dest=4), 64)
    model.write_group(4, 0xC)
    new = model.admit(0, Meta(mcast=True, dest=4), 64)
    assert old.admitted == [0, 1]
    assert new.admitted == [2, 3]
    assert [len(model.queues[e * 4]) for e in range(4)] == [1, 1, 1, 1]


def test_random_multicast_drain():
    rng = random.Random(5)
    model = TnModel(num_ports=16, num_cells=32768, num_classes=8, num_groups=64)
    model.commit(q_cfg=[QCfg(min=64)] * 8, glb=GlbCfg(shared_size=20000, pend_reserve=8))
    for group in range(64):
        model.write_group(group, rng.randrange(1 << 16))
    for step in range(4000):
        port = rng.randrange(16)
        if rng.random() < 0.4:
            meta = Meta(mcast=True, dest=rng.randrange(70), tc=rng.randrange(8),
                        pg=rng.randrange(8), ecn=rng.random() < 0.5)
        else:
            meta = Meta(dest=rng.randrange(17), tc=rng.randrange(8), pg=rng.randrange(8))
        model.admit(port, meta, rng.choice([64, 129, 1518, 9216]))
        if rng.random() < 0.5:
            model.replicate(2)
        if rng.random() < 0.05:
            flushed = rng.randrange(16)
            model.set_flush(flushed, step % 2 == 0)
        egress = rng.randrange(16)
        queue = model.select(egress)
        if queue is not None:
            model.send(queue)
    for port in range(16):
        model.discard(port)
    assert model.idle()
    assert model.drop_count(9) == 0


def test_broadcast_losses_add_up():
    rng = random.Random(9)
    model = TnModel(num_ports=4, num_cells=4096, num_classes=4, num_groups=256)
    model.commit(q_cfg=[QCfg(min=8, alpha=(3, 3, 3))] * 4,
                 glb=GlbCfg(shared_size=600, desc_reserve=3900, pend_reserve=1000))
    model.write_group(1, 0xF)
    delivered = [0] * 4
    sent = 0
    for _ in range(3000):
        verdict = model.admit(rng.randrange(4), Meta(mcast=True, dest=1), rng.choice([8, 200]))
        sent += 1
        if rng.random() < 0.3:
            model.replicate(rng.randrange(1, 4))
        egress = rng.randrange(4)
        if (queue := model.select(egress)) is not None:
            model.send(queue)
            delivered[egress] += 1
    for egress in range(4):
        while (queue := model.select(egress)) is not None:
            model.send(queue)
            delivered[egress] += 1
    packet_drops = sum(model.drop_count(r) for r in (Drop.INGRESS, Drop.PENDING_FULL,
                                                     Drop.DESC_POOL))
    assert packet_drops and model.drop_count(Drop.QUEUE_CELLS)
    for egress in range(4):
        assert sent - delivered[egress] == model.q_drop_count(egress * 4) + packet_drops
    assert sum(model.q_drop_count(e * 4) for e in range(4)) == (
        model.drop_count(Drop.QUEUE_CELLS) + model.drop_count(Drop.QUEUE_DESC))
    assert model.idle()


def test_profiles_select_settings_per_port_and_queue():
    model = small_model()
    model.commit(pg_cfg=[PgCfg()] * 5 + [PgCfg(min=2)],
                 pg_profile=[[0, 1, 2, 3], [5, 1, 2, 3], [0, 1, 2, 3], [0, 1, 2, 3]])
    model.admit(1, Meta(dest=0), 128 * 3)
    model.admit(0, Meta(dest=0), 128 * 3)
    assert model.ing_parts(1, 0) == (2, 1, 0)
    assert model.ing_parts(0, 0) == (3, 0, 0)

    model.commit(q_cfg=[QCfg()] * 6 + [QCfg(min=1, alpha=(0, 0, 0))],
                 q_profile=[6 if q == 2 * 4 else q % 4 for q in range(16)],
                 glb=GlbCfg(shared_size=0))
    model.write_group(1, 0x5)
    model.admit(0, Meta(dest=2), 64)
    verdict = model.admit(0, Meta(mcast=True, dest=1), 64)
    assert verdict.admitted == [0]
    assert verdict.copies[2].reason == Drop.QUEUE_CELLS


def test_descriptor_reserve_applies_unless_every_copy_is_lossless():
    model = small_model()
    lossless = QCfg(lossless=True)
    model.commit(q_cfg=[QCfg(min=1 << 20, desc_min=1 << 20)] * 4 + [lossless],
                 pg_cfg=[PgCfg(min=1 << 20)] * 4,
                 glb=GlbCfg(shared_size=0, desc_reserve=model.desc_cap))
    model.commit(q_profile=[4 if q // 4 in (0, 1) else q % 4 for q in range(16)])
    model.write_group(1, 0x3)
    model.write_group(2, 0x6)
    assert model.admit(0, Meta(mcast=True, dest=1), 64).admitted == [0, 1]
    assert model.admit(0, Meta(mcast=True, dest=2), 64).reason == Drop.DESC_POOL


def test_pending_reserve_above_depth_drops_lossy_entries():
    model = mcast_model()
    model.commit(glb=GlbCfg(shared_size=0, pend_reserve=PEND_DEPTH + 5))
    model.write_group(1, 0x1)
    assert model.admit(0, Meta(mcast=True, dest=1), 64).reason == Drop.PENDING_FULL
    assert model.admit(0, Meta(dest=1), 64).admit


def test_shaper_codes_and_bucket():
    from tn_model import (RATE_ONE, ShaperCfg, TokenBucket, min_burst, rate_code,
                          shaped_bytes_bound)

    assert rate_code(25e9) == 481882
    assert rate_code(1e12) == (1 << 20) - 1
    bucket = TokenBucket(ShaperCfg(rate=rate_code(25e9) // 100, burst=min_burst(4818)))
    assert bucket.allows() and bucket.tokens == bucket.cfg.burst * RATE_ONE
    bucket.take(9216)
    assert bucket.allows()
    bucket.take(64)
    assert not bucket.allows()

    # a backlogged queue sends at the programmed rate in the long run
    sent = 0
    cycles = 400000
    for _ in range(cycles):
        bucket.tick()
        if bucket.allows():
            bucket.take(64)
            sent += 84
    low, high = shaped_bytes_bound(bucket.cfg.rate, cycles, bucket.cfg.burst)
    assert low <= sent <= high

    # a zero rate holds the bucket full, and a smaller burst trims the tokens
    bucket.configure(ShaperCfg(rate=0, burst=2000))
    bucket.tick()
    assert bucket.tokens == 2000 * RATE_ONE
    bucket.configure(ShaperCfg(rate=100, burst=100))
    assert bucket.tokens == 100 * RATE_ONE


def test_watchdog_window():
    from tn_model import watchdog_safe_length, watchdog_window

    # windows of the specification's PFC watchdog section, queues visited one per cycle
    assert watchdog_window(1000, 0, 99, 16) == (1001, 1016)
    assert watchdog_window(1000, 1, 0, 16) == (1002, 1032)
    first, last = watchdog_window(1000, 4, 99, 16)
    assert (first, last) == (1302, 1431)
    assert watchdog_window(1000, 4, 99, 128) == (1302, 1655)
    assert watchdog_safe_length(4, 99) + 1000 < first
