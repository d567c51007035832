#!/usr/bin/env python3
import argparse
import itertools
import math

import numpy as np

# CLOCK AND PLANT
CLOCK_HZ = 425.0e6
PERIOD_COUNTS = 531.25  # 800 kHz
VIN = 12.0
VOUT = 0.7
L_NOMINAL = 150.0e-9
C_OUT = 1.0e-3
ADC_LSB = 4.0e-3
ADC_SAMPLE_CYCLES = 16
CHARGE_ONTIME = 64  # counts
CHARGE_THRESHOLD = 64  # error LSB

# WIDTHS
CHARGE_W = 18
CHARGE_ABSENT = (1 << CHARGE_W) - 1
WEIGHT_FRAC = 12  # the shortest charge time has weight 4096
WEIGHT_W = WEIGHT_FRAC + 1
DUTY_FRAC = 8
DUTY_NOMINAL = round(VOUT / VIN * (1 << DUTY_FRAC))  # 15, 0.0586
SUM_W = 18  # sum of up to 32 weights
SLOPE_W = 31  # signed
STEP_W = 40  # signed, slope times interval length
VALUE_W = 43  # signed running value, maximum and minimum

# SEARCH
PASS_LIMIT = 3
NATURAL_MARGIN = 6  # natural cost less 1/64 of itself
WALK_LATENCY = 4  # multiply, accumulate, extremes, compare


# CHARGE TIME
def charge_time_seconds(inductance, capacitance=C_OUT, vin=VIN,
                        ontime=CHARGE_ONTIME, period=PERIOD_COUNTS,
                        threshold=CHARGE_THRESHOLD):
    drive = vin * ontime / period
    target = VOUT - threshold * ADC_LSB
    if target >= 2.0 * drive:
        return math.inf
    return math.sqrt(inductance * capacitance) * math.acos(1.0 - target / drive)


def charge_cycles(inductance, quantize=True, **plant):
    seconds = charge_time_seconds(inductance, **plant)
    if not math.isfinite(seconds):
        return CHARGE_ABSENT
    cycles = seconds * CLOCK_HZ
    if quantize:
        # The threshold is seen at the first error sample past the crossing.
        cycles = math.ceil(cycles / ADC_SAMPLE_CYCLES) * ADC_SAMPLE_CYCLES
    else:
        cycles = math.ceil(cycles)
    return min(max(int(cycles), 1), CHARGE_ABSENT - 1)


# WEIGHTS
def weights(charge_times):
    shortest = min(charge_times)
    numerator = shortest * shortest << WEIGHT_FRAC
    result = [numerator // (time * time) for time in charge_times]
    assert all(0 <= weight < 1 << WEIGHT_W for weight in result)
    return result


def duty_split(phases, duty=DUTY_NOMINAL):
    assert 0 < duty < 1 << DUTY_FRAC
    span = phases * duty
    return span >> DUTY_FRAC, span & ((1 << DUTY_FRAC) - 1), span


# RIPPLE COST, INTEGER
def edge_walk(slot_weights, duty=DUTY_NOMINAL):
    """Running value after each of the 2N intervals of one period."""
    count = len(slot_weights)
    whole, fraction, span = duty_split(count, duty)
    total = sum(slot_weights)
    assert total < 1 << SUM_W
    offset = span * total
    lengths = (fraction, (1 << DUTY_FRAC) - fraction)

    # phases still on from the previous period
    active = sum(slot_weights[count - k] for k in range(1, whole + 1))

    value = 0
    values = [0]
    for slot in range(count):
        for edge in range(2):
            if edge == 0:
                active += slot_weights[slot]
            else:
                active -= slot_weights[(slot - whole) % count]
            slope = ((count * active) << DUTY_FRAC) - offset
            assert -(1 << (SLOPE_W - 1)) <= slope < 1 << (SLOPE_W - 1)
            step = slope * lengths[edge]
            assert -(1 << (STEP_W - 1)) <= step < 1 << (STEP_W - 1)
            value += step
            assert -(1 << (VALUE_W - 1)) <= value < 1 << (VALUE_W - 1)
            values.append(value)
    assert value == 0
    return values


def cost_int(slot_weights, duty=DUTY_NOMINAL):
    values = edge_walk(slot_weights, duty)
    return max(values) - min(values)


def int_scale(phases):
    return phases << (2 * DUTY_FRAC)


# RIPPLE COST, FLOATING POINT
def cost_float(slot_weights, duty):
    """Peak-to-peak of the summed ripple in weight times slot length.

    slot_weights is (..., N); every row is one ordering.
    """
    weight = np.asarray(slot_weights, dtype=float)
    count = weight.shape[-1]
    span = duty * count
    whole = int(math.floor(span))
    fraction = span - whole
    total = weight.sum(axis=-1)
    active = np.zeros(weight.shape[:-1])
    for k in range(1, whole + 1):
        active = active + weight[..., count - k]
    value = np.zeros(weight.shape[:-1])
    high = value.copy()
    low = value.copy()
    for slot in range(count):
        active = active + weight[..., slot]
        value = value + fraction * (active - duty * total)
        high = np.maximum(high, value)
        low = np.minimum(low, value)
        active = active - weight[..., (slot - whole) % count]
        value = value + (1.0 - fraction) * (active - duty * total)
        high = np.maximum(high, value)
        low = np.minimum(low, value)
    return high - low


def slot_weights_of(order, phase_weights):
    return [phase_weights[phase] for phase in order]


# EXHAUSTIVE BEST
def all_orders(phases):
    """Every order with phase 0 in slot 0, since a rotation costs the same."""
    rest = np.array(list(itertools.permutations(range(1, phases))), dtype=np.int64)
    return np.hstack([np.zeros((len(rest), 1), dtype=np.int64), rest])


def best_float(phase_weights, duty, orders=None):
    weight = np.asarray(phase_weights, dtype=float)
    if orders is None:
        orders = all_orders(len(weight))
    costs = cost_float(weight[orders], duty)
    index = int(np.argmin(costs))
    return orders[index].tolist(), float(costs[index])


# PAIRED ORDER
def ranking(charge_times):
    return sorted(range(len(charge_times)), key=lambda phase: (charge_times[phase], phase))


def paired_order(charge_times):
    count = len(charge_times)
    pairs = count // 2
    order = [None] * count
    for rank, phase in enumerate(ranking(charge_times)):
        if rank % 2:
            slot = rank // 2 + pairs
        elif rank // 2 == pairs:
            slot = count - 1
        else:
            slot = rank // 2
        order[slot] = phase
    return order


def zigzag_order(charge_times):
    """Shortest, longest, second shortest, second longest and so on."""
    count = len(charge_times)
    order = [None] * count
    for rank, phase in enumerate(ranking(charge_times)):
        order[zigzag_slot(rank, count)] = phase
    return order


def zigzag_slot(rank, count):
    upper = (count + 1) // 2
    return 2 * rank if rank < upper else 2 * (count - 1 - rank) + 1


def swap_pairs(phases):
    return [(first, second) for first in range(phases - 1)
            for second in range(first + 1, phases)]


# SEARCH
def search(charge_times, duty=DUTY_NOMINAL, pass_limit=PASS_LIMIT, trace=None):
    """Order (slot to global index) chosen from the charge times."""
    count = len(charge_times)
    assert count >= 1
    assert all(0 < time < CHARGE_ABSENT for time in charge_times)
    phase_weights = weights(charge_times)

    def cost(order):
        return cost_int(slot_weights_of(order, phase_weights), duty)

    natural = list(range(count))
    natural_cost = cost(natural)
    order = paired_order(charge_times)
    best = cost(order)
    candidates = 2
    start = "paired"
    if count > 1:
        zigzag = zigzag_order(charge_times)
        zigzag_cost = cost(zigzag)
        candidates += 1
        if zigzag_cost < best:
            order, best, start = zigzag, zigzag_cost, "zigzag"

    passes = 0
    for _ in range(pass_limit):
        passes += 1
        swapped = False
        for first, second in swap_pairs(count):
            order[first], order[second] = order[second], order[first]
            trial = cost(order)
            candidates += 1
            if trial < best:
                best = trial
                swapped = True
            else:
                order[first], order[second] = order[second], order[first]
        if not swapped:
            break

    # Keep the natural order unless the search beats it by 1/64. Orders that
    # are that close on the measured charge times can be the other way round
    # in true ripple.
    chosen = "descent"
    found = best
    if natural_cost - (natural_cost >> NATURAL_MARGIN) <= best:
        order, best, chosen = natural, natural_cost, "natural"

    if trace is not None:
        trace.update(candidates=candidates, passes=passes, cost=best, found=found, start=start,
                     natural_cost=natural_cost, chosen=chosen, weights=phase_weights)
    return order


def slots_of(order):
    slots = [None] * len(order)
    for slot, phase in enumerate(order):
        slots[phase] = slot
    return slots


def search_table(table, duty=DUTY_NOMINAL, pass_limit=PASS_LIMIT, active=None):
    """Slot of every global phase, None for an absent or shed one."""
    present = [phase for phase, time in enumerate(table)
               if time != CHARGE_ABSENT and (active is None or phase in active)]
    slots = [None] * len(table)
    if not present:
        return slots
    order = search([table[phase] for phase in present], duty, pass_limit)
    for slot, local in enumerate(order):
        slots[present[local]] = slot
    return slots


# ACTIVE SET
def local_indices(table, owners, members):
    """Position of each live phase among the live phases of its die."""
    seen = {}
    local = [None] * len(table)
    for phase, (time, owner) in enumerate(zip(table, owners)):
        if time != CHARGE_ABSENT and owner in members:
            local[phase] = seen.get(owner, 0)
            seen[owner] = local[phase] + 1
    return local


def shed_order(table, owners, members, leader):
    """Live phases of the members, first shed first."""
    local = local_indices(table, owners, members)
    live = [phase for phase in range(len(table)) if local[phase] is not None]
    return sorted(live, key=lambda phase: (local[phase], owners[phase] == leader, owners[phase]),
                  reverse=True)


def active_set(table, owners, members, leader, active):
    """Phases that stay active for the active count (0 keeps every live phase)."""
    order = shed_order(table, owners, members, leader)
    shed = 0 if active == 0 or active >= len(order) else len(order) - active
    return set(order[shed:])


def median_time(table):
    """Lower median of the present charge times, the absent code without one."""
    present = sorted((time, phase) for phase, time in enumerate(table) if time != CHARGE_ABSENT)
    if not present:
        return CHARGE_ABSENT
    return present[(len(present) - 1) // 2][0]


# CYCLE COUNT
def walk_cycles(phases, duty=None):
    whole = phases - 1 if duty is None else duty_split(phases, duty)[0]
    return whole + 2 * phases + WALK_LATENCY


def search_cycles(phases, pass_limit=PASS_LIMIT, duty=None):
    candidates = 3 + pass_limit * len(swap_pairs(phases))
    return candidates * walk_cycles(phases, duty)


def rank_cycles(phases):
    return phases * (phases + 3)


def shed_cycles(phases, max_phases=32):
    return 2 * phases + max_phases + 4


# STUDY
TARGET_RATIO = 1.1
def draw_inductances(rng, phases, spread=0.2):
    return L_NOMINAL * rng.uniform(1.0 - spread, 1.0 + spread, phases)


def study(seed, draws, phases=8, pass_limit=PASS_LIMIT, duty=DUTY_NOMINAL,
          quantize=True):
    """Ratios to the exhaustive best under the true ripple (weights 1/L).

    misses lists every draw over the target ratio or worse than the natural
    order as (draw, ratio, excess over natural).
    """
    rng = np.random.default_rng(seed)
    orders = all_orders(phases)
    true_duty = VOUT / VIN if duty == DUTY_NOMINAL else duty / (1 << DUTY_FRAC)
    result = {"ratio": 0.0, "paired_ratio": 0.0, "over_natural": 0.0,
              "worse_than_natural": 0, "natural_wins": 0, "passes": 0,
              "misses": []}
    ratios = []
    for draw in range(draws):
        inductance = draw_inductances(rng, phases)
        times = [charge_cycles(value, quantize=quantize) for value in inductance]
        trace = {}
        order = search(times, duty, pass_limit, trace)
        true_weight = L_NOMINAL / inductance
        _, best = best_float(true_weight, true_duty, orders)
        chosen = float(cost_float(true_weight[order], true_duty))
        paired = float(cost_float(true_weight[paired_order(times)], true_duty))
        natural = float(cost_float(true_weight, true_duty))
        ratios.append(chosen / best)
        result["ratio"] = max(result["ratio"], chosen / best)
        result["paired_ratio"] = max(result["paired_ratio"], paired / best)

        # equal orders may differ in the last bits of the float cost
        excess = chosen / natural - 1.0
        if excess > 1.0e-12:
            result["worse_than_natural"] += 1
            result["over_natural"] = max(result["over_natural"], excess)
        if excess > 1.0e-12 or chosen / best > TARGET_RATIO:
            result["misses"].append((draw, chosen / best, excess))
        result["natural_wins"] += trace["chosen"] == "natural"
        result["passes"] = max(result["passes"], trace["passes"])
    result["mean_ratio"] = float(np.mean(ratios))
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", type=int, nargs="+", default=list(range(1, 11)))
    parser.add_argument("--draws", type=int, default=50)
    parser.add_argument("--margin-draws", type=int, default=2000)
    parser.add_argument("--phases", type=int, default=8)
    parser.add_argument("--pass-limit", type=int, default=PASS_LIMIT)
    parser.add_argument("--duty", type=int, default=DUTY_NOMINAL, help="in 1/256")
    parser.add_argument("--ideal", action="store_true",
                        help="charge times without the 16-cycle sample grid")
    args = parser.parse_args()

    print(f"phases {args.phases}, pass limit {args.pass_limit}, duty {args.duty}/256, "
          f"charge times {'ideal' if args.ideal else 'on the sample grid'}")
    print(f"nominal charge time {charge_cycles(L_NOMINAL, quantize=not args.ideal)} cycles")
    print("seed  draws  worst   mean    paired  over natural  natural wins  passes")
    runs = [(seed, args.draws) for seed in args.seeds]
    if args.margin_draws:
        runs.append((0, args.margin_draws))
    for seed, draws in runs:
        result = study(seed, draws, args.phases, args.pass_limit, args.duty,
                       quantize=not args.ideal)
        print(f"{seed:4d}  {draws:5d}  {result['ratio']:.4f}  {result['mean_ratio']:.4f}  "
              f"{result['paired_ratio']:.4f}  {result['worse_than_natural']:4d} "
              f"{result['over_natural']:7.1e}  {result['natural_wins']:8d}  {result['passes']:6d}")

    for phases in (8, 32):
        print(f"N {phases}: walk {walk_cycles(phases)} cycles, search "
              f"{search_cycles(phases, args.pass_limit)} cycles worst case, "
              f"{search_cycles(phases, args.pass_limit, args.duty)} at duty {args.duty}/256, "
              f"ranking {rank_cycles(phases)}")


if __name__ == "__main__":
    main()
