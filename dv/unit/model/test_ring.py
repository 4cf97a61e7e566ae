import btmodel


def test_head_in_one_period():
    ring = btmodel.RingModel(4, irq_count=2)
    ring.enable()
    jobs = [ring.fetch(index) for index in range(4)]
    heads = []
    for job in jobs:
        assert ring.complete(job)
        heads.append(ring.head)
    assert heads == [1, 2, 3, 0]
    assert ring.head_writes == [1, 2, 3, 0]
    assert ring.signals == [2, 0] and ring.pending == 0


def test_earlier_period_left_out():
    ring = btmodel.RingModel(8, irq_count=2)
    ring.enable()
    old = [ring.fetch(index) for index in range(4)]
    ring.enable()
    new = [ring.fetch(index) for index in range(2)]
    for job in old:
        assert not ring.complete(job)
        assert ring.head == 0
    assert ring.head_writes == [] and ring.signals == []
    ring.complete(new[0])
    assert ring.head == 1 and ring.signals == []
    ring.complete(new[1])
    assert ring.head == 2 and ring.head_writes == [1, 2] and ring.signals == [2]


def test_second_enable_and_halt():
    ring = btmodel.RingModel(8, write_back=False)
    ring.enable()
    first = ring.fetch(0)
    ring.enable()
    second = ring.fetch(0)
    ring.enable()
    third = ring.fetch(0)
    assert not ring.complete(first) and not ring.complete(second)
    ring.write_error()
    assert ring.halted and ring.head == 0
    assert ring.complete(third) and ring.head == 1 and ring.head_writes == []
    ring.enable()
    assert not ring.halted and ring.head == 0 and ring.signals == [1]


def test_abort_names_current_period():
    ring = btmodel.RingModel(8)
    ring.enable()
    old = [ring.fetch(index) for index in range(2)]
    assert ring.abort(0) == old[0]
    ring.enable()
    assert ring.abort(0) is None and ring.abort(1) is None
    new = ring.fetch(0)
    assert ring.abort(0) == new and ring.abort(1) is None
    ring.complete(old[0])
    ring.complete(old[1])
    assert ring.abort(0) == new
    ring.complete(new)
    assert ring.abort(0) is None
