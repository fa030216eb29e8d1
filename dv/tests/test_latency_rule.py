"""Slot-wait rule of the latency monitor"""

import sys
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env.latency import LatencyMonitor, slot_holds, slot_wait_exclusions  # noqa: E402
from env.streams import BE_DEALLOC, BE_READ  # noqa: E402


def length(intervals):
    return sum(hi - lo for lo, hi in intervals)


def test_all_slots_busy():
    # Two slots, both waiting on the back end from cycle 5 on
    holds = [(0, 0, 5, None), (1, 0, 5, None)]
    waits = [(10, 50), (12, 60)]
    excluded = slot_wait_exclusions(waits, holds, slots=2)
    print("all slots busy:", excluded)
    assert excluded == [[(10, 50)], [(12, 60)]]


def test_one_free_slot_three_waiters():
    # Slots 0 to 2 held throughout, slot 3 turns over for each waiter in turn
    holds = [(0, 0, 0, None), (1, 0, 0, None), (2, 0, 0, None),
             (3, 40, 45, 48), (3, 50, 53, 56), (3, 60, 65, None)]
    waits = [(10, 40), (10, 50), (10, 60)]
    excluded = slot_wait_exclusions(waits, holds, slots=4)
    print("one free slot:", excluded)

    # Only rank 0 is charged while F is 1, and nobody while F is 0
    assert excluded == [[], [(10, 40), (45, 48)], [(10, 50), (53, 56)]]
    assert [50 - 10 - length(excluded[1]), 60 - 10 - length(excluded[2])] == [7, 7]


def test_turnover_gap():
    # Every slot on the back end from cycle 5, slots 0 to 2 released in turn
    holds = [(0, 0, 5, 100), (1, 0, 5, 200), (2, 0, 5, 300), (3, 0, 5, None),
             (0, 103, 108, None), (1, 203, 208, None), (2, 303, 308, None)]
    waits = [(10, 103), (10, 203), (10, 303)]
    excluded = slot_wait_exclusions(waits, holds, slots=4)
    print("turnover gap:", excluded)

    # Release to grant goes to the command granted, grant to request to the next in line
    assert excluded == [[(10, 100)], [(10, 103), (108, 200)], [(10, 203), (208, 300)]]
    charged = [granted - rung - length(gaps) for (rung, granted), gaps in zip(waits, excluded)]
    assert charged == [3, 8, 8]


def test_fill_held_slot():
    # Slot 1 holds a fill unit with no back-end request, so it counts as available
    holds = [(0, 0, 2, None), (1, 0, None, 30), (1, 33, 38, None)]
    waits = [(5, 33), (5, 60)]
    excluded = slot_wait_exclusions(waits, holds, slots=2)
    print("fill-held slot:", excluded)
    assert excluded == [[], [(5, 33), (38, 60)]]


def test_holds_from_trace():
    # A deallocate on the fill slot is not a unit request, and a read after the release belongs to the next hold
    trace = [(0, 0, 7, 0), (1, 0, 8, 1), (30, 1, 8, 1), (33, 0, 9, 1), (50, 1, 7, 0)]
    requests = [SimpleNamespace(op=BE_READ, slot=0, accepted=2),
                SimpleNamespace(op=BE_DEALLOC, slot=1, accepted=10),
                SimpleNamespace(op=BE_READ, slot=1, accepted=38)]
    holds = slot_holds(trace, requests)
    print("holds:", holds)
    assert holds == [(0, 0, 2, 50), (1, 1, None, 30), (1, 33, 38, None)]


def test_monitor_matches_grants_by_block():
    # The turnover case through the trace port and the request stream, one block per read
    trace = [(0, 0, 1, 0), (1, 0, 2, 1), (2, 0, 3, 2), (3, 0, 4, 3),
             (100, 1, 1, 0), (103, 0, 5, 0), (200, 1, 2, 1), (203, 0, 6, 1),
             (300, 1, 3, 2), (303, 0, 7, 2)]
    stream = [SimpleNamespace(op=BE_READ, slot=slot, accepted=5, glba=900 + slot, nblocks=1)
              for slot in range(4)]
    stream += [SimpleNamespace(op=BE_READ, slot=slot, accepted=accepted, glba=10 + slot, nblocks=1)
               for slot, accepted in ((0, 108), (1, 208), (2, 308))]
    monitor = SimpleNamespace(trace=trace, ftl=SimpleNamespace(stream=stream))
    exps = [SimpleNamespace(doorbell=10, completed=3000,
                            sqe=SimpleNamespace(opcode=0x02, slba=slba, nlb=0)) for slba in (10, 11, 12)]

    # A command with no back-end request is not matched and keeps its whole wait
    exps.append(SimpleNamespace(doorbell=10, completed=400, sqe=SimpleNamespace(opcode=0x02, slba=50, nlb=0)))
    excluded = LatencyMonitor.slot_wait_intervals(monitor, exps, SimpleNamespace(base=0), slots=4)
    print("from the trace:", excluded)
    assert excluded == [[(10, 100)], [(10, 103), (108, 200)], [(10, 203), (208, 300)], []]
