"""Count model rules, checked without the design."""

from tb import regs
from tb.counts import COUNT_MAX, CROSS, RANDOM, CountEvent, CountModel
from tb.messages import Tier


def event(agent=2, cls=1, core_valid=1 << 9, tier=Tier.RANDOM, slice_index=0):
    return CountEvent(agent=agent, cls=cls, core_valid=core_valid, tier=tier,
                      slice_index=slice_index)


def test_second_worked_example():
    model = CountModel()
    model.cycle(10, [event()])
    assert model.counts[RANDOM][1] == model.counts[CROSS][1] == 1
    assert model.caused[2] == 1 and model.received[9] == 1 and model.received[2] == 0


def test_own_line_and_io_agent():
    model = CountModel()
    model.cycle(5, [event(agent=3, core_valid=1 << 3, tier=Tier.OWN)])
    assert model.counts[CROSS][1] == 0 and model.caused[3] == 0
    model.cycle(6, [event(agent=16, core_valid=1 << 3, tier=Tier.UNHELD)])
    assert model.counts[CROSS][1] == 1 and model.caused[16] == 1 and model.received[3] == 1


def test_threshold_crossing_in_slice_order():
    model = CountModel()
    model.cycle(1, writes=[(regs.per_class(regs.XCORE_THRESH, 1), 2)])
    model.cycle(2, [event(agent=7, slice_index=3), event(agent=4, slice_index=1)])
    assert model.alarms[CROSS] == 1 << 1
    assert model.irq_status == 1 << 7
    model.cycle(3, [event(agent=5)])
    assert model.irq_status == 1 << 7


def test_threshold_zero_and_max():
    model = CountModel()
    model.cycle(1, [event()] * 3)
    assert model.alarms == [0, 0]
    model.cycle(2, writes=[(regs.per_class(regs.RAND_THRESH, 1), COUNT_MAX),
                           (regs.per_class(regs.RAND_COUNT, 1), COUNT_MAX - 1)])
    model.cycle(3, [event()])
    assert model.counts[RANDOM][1] == COUNT_MAX and model.alarms[RANDOM] == 1 << 1
    model.cycle(4, writes=[(regs.RAND_ALARM, 0xFFFF)])
    model.cycle(5, [event()])
    assert model.counts[RANDOM][1] == COUNT_MAX and model.alarms[RANDOM] == 0


def test_window_close_on_crossing():
    model = CountModel()
    model.cycle(0, writes=[(regs.WINDOW_LENGTH, 9), (regs.per_class(regs.XCORE_THRESH, 1), 1)])
    assert model.window_seq == 1 and model.window_last() == 10
    model.cycle(10, [event()])
    assert model.alarms[CROSS] == 1 << 1 and model.counts[CROSS][1] == 0
    assert model.window_seq == 2
    model.advance(45)
    assert model.window_seq == 5 and model.window_start == 41


def test_plain_write_drops_same_cycle_events():
    model = CountModel()
    model.cycle(1, writes=[(regs.per_class(regs.XCORE_THRESH, 1), 3)])
    model.cycle(2, [event()], writes=[(regs.per_class(regs.XCORE_COUNT, 1), 10),
                                      (regs.per_agent(regs.CAUSED_COUNT, 2), 4)])
    assert model.counts[CROSS][1] == 10 and model.caused[2] == 4
    assert model.counts[RANDOM][1] == 1 and model.alarms[CROSS] == 0


def test_swap_keeps_every_event():
    model = CountModel()
    model.cycle(1, [event()], writes=[(regs.SWAP_SELECT, (1 << 4) | 1)])
    model.cycle(2, [event()], writes=[(regs.SWAP_DATA, 50)])
    assert model.swap_data == 2 and model.counts[CROSS][1] == 50
    model.cycle(3, [event()])
    assert model.counts[CROSS][1] == 51


def test_swap_in_closing_cycle():
    model = CountModel()
    model.cycle(0, writes=[(regs.WINDOW_LENGTH, 4), (regs.SWAP_SELECT, 1)])
    model.cycle(5, [event()], writes=[(regs.SWAP_DATA, 7)])
    assert model.swap_data == 1 and model.counts[RANDOM][1] == 7 and model.window_seq == 2
