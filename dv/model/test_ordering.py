import os
import random
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ordering as model  # noqa: E402

TARGET_RATIO = 1.1
TARGET_DRAWS = 50
TARGET_SEEDS = (1, 2, 3)
RANDOM_SEED = 25
RANDOM_GROUPS = 200  # of TARGET_DRAWS each


# CHARGE TIME
def test_charge_time_follows_square_root_of_inductance():
    low = model.charge_cycles(0.8 * model.L_NOMINAL, quantize=False)
    high = model.charge_cycles(1.2 * model.L_NOMINAL, quantize=False)
    assert abs(high / low - (1.2 / 0.8) ** 0.5) < 1.0e-3


def test_charge_time_on_sample_grid():
    cycles = model.charge_cycles(model.L_NOMINAL)
    assert cycles % model.ADC_SAMPLE_CYCLES == 0
    assert 0 < cycles < model.CHARGE_ABSENT


def test_weights_scale_with_inverse_square():
    assert model.weights([100, 200, 100]) == [4096, 1024, 4096]
    assert model.weights([3, 5]) == [4096, 4096 * 9 // 25]


# COST ARITHMETIC
@pytest.mark.parametrize("phases", [1, 2, 3, 8, 31, 32])
@pytest.mark.parametrize("duty", [1, 15, 100, 128, 200, 255])
def test_integer_cost_matches_float(phases, duty):
    rng = random.Random(phases * 1000 + duty)
    slot_weights = [rng.randint(0, 4096) for _ in range(phases)]
    integer = model.cost_int(slot_weights, duty) / model.int_scale(phases)
    real = float(model.cost_float(slot_weights, duty / 256.0))
    assert integer == pytest.approx(real, rel=1.0e-12, abs=1.0e-9)


def test_cost_fits_widths_at_extremes():
    for duty in (1, 128, 255):
        model.cost_int([4096] * 32, duty)
        model.cost_int([4096] + [0] * 31, duty)


def test_cost_is_rotation_invariant():
    slot_weights = [4096, 3000, 2800, 4000, 3500, 2900, 3100, 3900]
    costs = {model.cost_int(slot_weights[k:] + slot_weights[:k]) for k in range(8)}
    assert len(costs) == 1


def test_equal_weights_interleave_perfectly():
    # D N = 1 exactly cancels the ripple
    assert model.cost_int([4096] * 8, 32) == 0


# PAIRED ORDER
def test_pairs_sit_half_a_period_apart():
    times = [10, 10, 5, 6]
    assert model.ranking(times) == [2, 3, 0, 1]
    assert model.paired_order(times) == [2, 0, 3, 1]


def test_odd_count_puts_last_rank_in_last_slot():
    times = [30, 10, 20]
    assert model.paired_order(times) == [1, 2, 0]


# ZIGZAG ORDER
def test_zigzag_alternates_short_and_long():
    times = [50, 10, 40, 20, 30, 60]
    assert model.zigzag_order(times) == [1, 5, 3, 0, 4, 2]
    assert model.zigzag_order(times[:5]) == [1, 0, 3, 2, 4]


@pytest.mark.parametrize("phases", [1, 2, 3, 8, 31, 32])
def test_zigzag_slots_form_a_bijection(phases):
    slots = [model.zigzag_slot(rank, phases) for rank in range(phases)]
    assert sorted(slots) == list(range(phases))


def test_descent_starts_from_the_cheaper_order():
    rng = np.random.default_rng(7)
    starts = set()
    for _ in range(40):
        times = [model.charge_cycles(value) for value in model.draw_inductances(rng, 8)]
        weights = model.weights(times)
        paired = model.cost_int(model.slot_weights_of(model.paired_order(times), weights))
        zigzag = model.cost_int(model.slot_weights_of(model.zigzag_order(times), weights))
        trace = {}
        model.search(times, trace=trace)
        assert trace["start"] == ("zigzag" if zigzag < paired else "paired")
        starts.add(trace["start"])
    assert starts == {"paired", "zigzag"}


# ORDERING TARGET
@pytest.mark.parametrize("seed", TARGET_SEEDS)
def test_ordering_target(seed):
    result = model.study(seed, TARGET_DRAWS)
    assert result["ratio"] <= TARGET_RATIO
    assert result["worse_than_natural"] == 0


def test_ordering_target_on_random_draws():
    worst, misses = 0.0, []
    for group in range(RANDOM_GROUPS):
        result = model.study((RANDOM_SEED, group), TARGET_DRAWS)
        worst = max(worst, result["ratio"])
        misses += [(group,) + miss for miss in result["misses"]
                   if miss[1] > TARGET_RATIO or miss[2] > 1.0e-12]
    print(f"{RANDOM_GROUPS * TARGET_DRAWS} draws, worst ratio {worst:.4f}, "
          f"{len(misses)} draws missing the target")
    assert not misses, misses


def test_search_never_costs_more_than_natural_order():
    rng = np.random.default_rng(11)
    for _ in range(50):
        times = [model.charge_cycles(value)
                 for value in model.draw_inductances(rng, 8)]
        trace = {}
        model.search(times, trace=trace)
        assert trace["cost"] <= trace["natural_cost"]


def test_natural_order_stays_unless_beaten_by_margin():
    rng = np.random.default_rng(11)
    kinds = set()
    for _ in range(200):
        times = [model.charge_cycles(value) for value in model.draw_inductances(rng, 8)]
        trace = {}
        model.search(times, trace=trace)
        natural = trace["natural_cost"]
        guard = natural - (natural >> model.NATURAL_MARGIN)
        assert (trace["chosen"] == "natural") == (trace["found"] >= guard)
        if trace["chosen"] == "natural":
            kinds.add("margin" if trace["found"] < natural else "natural")
        else:
            kinds.add("descent")
    assert kinds == {"natural", "margin", "descent"}


# BIJECTION
@pytest.mark.parametrize("phases", [1, 2, 3, 4, 7, 8, 31, 32])
def test_slots_form_a_bijection(phases):
    rng = np.random.default_rng(phases)
    times = [model.charge_cycles(value)
             for value in model.draw_inductances(rng, phases)]
    order = model.search(times)
    assert sorted(order) == list(range(phases))
    assert sorted(model.slots_of(order)) == list(range(phases))


def test_absent_phases_get_no_slot():
    table = [4200, model.CHARGE_ABSENT, 3900, 4400, model.CHARGE_ABSENT]
    slots = model.search_table(table)
    assert slots[1] is None and slots[4] is None
    assert sorted(slot for slot in slots if slot is not None) == [0, 1, 2]


def test_no_present_phase():
    assert model.search_table([model.CHARGE_ABSENT] * 4) == [None] * 4


# TIES
@pytest.mark.parametrize("phases", [1, 3, 8, 31, 32])
def test_equal_charge_times_keep_natural_order(phases):
    trace = {}
    order = model.search([4192] * phases, trace=trace)
    assert order == list(range(phases))
    assert trace["chosen"] == "natural"


def test_equal_times_rank_by_index():
    times = [4000, 3900, 4000, 3900, 4000]
    assert model.ranking(times) == [1, 3, 0, 2, 4]
    assert model.paired_order(times) == [1, 0, 3, 2, 4]


def test_search_is_deterministic():
    rng = np.random.default_rng(5)
    times = [model.charge_cycles(value) for value in model.draw_inductances(rng, 8)]
    assert model.search(list(times)) == model.search(list(times))


# CYCLE COUNT
def test_cycle_counts():
    assert model.walk_cycles(8) == 7 + 16 + 4
    assert model.search_cycles(8) == (3 + 3 * 28) * 27
    assert model.search_cycles(32) == (3 + 3 * 496) * 99


# ACTIVE SET
def stack_table(live_counts, time=4192):
    """Table of dies whose live phases take consecutive global numbers."""
    table, owners = [], []
    for die, count in enumerate(live_counts):
        table += [time + 16 * len(table) for _ in range(count)]
        owners += [die] * count
    return table, owners


def test_shed_order_takes_highest_local_index_first():
    table, owners = stack_table([4, 2, 3])
    # local 3 of die 0, local 2 of dies 2 and 0, then local 1 with the leader first
    order = model.shed_order(table, owners, {0, 1, 2}, leader=1)
    assert order[:6] == [3, 8, 2, 5, 7, 1]
    assert [owners[phase] for phase in order[6:]] == [1, 2, 0]


def test_active_count_zero_and_above_live_keep_every_phase():
    table, owners = stack_table([4, 4])
    assert model.active_set(table, owners, {0, 1}, 0, 0) == set(range(8))
    assert model.active_set(table, owners, {0, 1}, 0, 9) == set(range(8))


@pytest.mark.parametrize("leader", [0, 3])
def test_active_sets_nest_and_spread_over_dies(leader):
    table, owners = stack_table([4, 4, 4, 4])
    members = {0, 1, 2, 3}
    previous = set()
    for active in range(1, 17):
        kept = model.active_set(table, owners, members, leader, active)
        assert len(kept) == active and previous < kept
        previous = kept
    # four active phases are the first phase of every die
    assert model.active_set(table, owners, members, leader, 4) == {0, 4, 8, 12}
    # the leader's first phase is the first to go at three
    assert 4 * leader not in model.active_set(table, owners, members, leader, 3)


def test_active_set_skips_absent_phases_and_other_dies():
    table, owners = stack_table([3, 3])
    table[1] = model.CHARGE_ABSENT
    # die 0 keeps local indices 0 and 1 on global phases 0 and 2
    assert model.local_indices(table, owners, {0, 1}) == [0, None, 1, 0, 1, 2]
    assert model.active_set(table, owners, {0}, 0, 1) == {0}
    slots = model.search_table(table, active=model.active_set(table, owners, {0, 1}, 1, 3))
    assert sorted(slot for slot in slots if slot is not None) == [0, 1, 2]
    assert slots[1] is None and slots[5] is None


@pytest.mark.parametrize("table, median", [
    ([500, 300, 400], 400),
    ([500, 300, 400, 600], 400),
    ([500, model.CHARGE_ABSENT, 300], 300),
    ([model.CHARGE_ABSENT], model.CHARGE_ABSENT),
])
def test_median_is_the_lower_middle(table, median):
    assert model.median_time(table) == median
