#!/usr/bin/env python3
"""Highest voltage-loop KI of a stack from its start in RUN.

Every die integrates its own error sample, so the dies' on-times drift apart
by KI x (difference of their errors) per sample until the share loop takes
over. A die requests its first SHARE 2,048 cycles after it enters RUN, and
its share error starts once the table holds another die's entry. The stack
model runs that start from an empty table, with the first frames queued on
the bus, and reports the largest phase current and its distance from the
mean. The former start, with the first SHARE one interval after RUN and the
share error waiting for the die's own frame, is kept for comparison.
"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import share_loop as model  # noqa: E402

LOAD_AMPS = 10.0  # a phase, as in the stack testbench
OC_CODES = 960  # PROT reset value
SHARE_RANGE_CODES = model.DIFF_LIMIT
FIRST_SHARE_CYCLES = 2048
AFTER_SAMPLES = 3000  # share loop on, about 110 us
KI_MAX = 1024


def start_samples(interval, first_share):
    start = first_share if first_share is not None else interval * 256
    return min(start, interval * 256) // model.SAMPLE_CYCLES


def start_run(dies, phases, ki, interval, offset_lsb=1.0, former=False, kp=None, kd=None):
    """Largest phase current and largest distance from the mean, both in codes,
    the output's peak to peak over the last half of the run in mV, and the
    cycle from RUN at which every die's share error is on (None if never).

    Alternate dies read the output offset_lsb above and below it.
    """
    offsets = [offset_lsb if d % 2 == 0 else -offset_lsb for d in range(dies)]
    first_share = None if former else FIRST_SHARE_CYCLES
    stack = model.Stack(dies=dies, phases=phases, kp=kp, ki=ki, kd=kd, interval=interval,
                        offsets=offsets, load_amps=LOAD_AMPS, cold=True,
                        first_share=first_share, wait_own=former)
    # the queue of first frames takes one frame a die
    queue = dies * model.FRAME_BUS_CYCLES // model.SAMPLE_CYCLES
    samples = start_samples(interval, first_share) + queue + AFTER_SAMPLES
    peak = 0.0
    distance = 0.0
    low, high = np.inf, -np.inf
    on_cycle = None
    for k in range(samples):
        stack.step(k)
        peak = max(peak, np.abs(stack.current).max())
        distance = max(distance, np.abs(stack.current - stack.current.mean()).max())
        if on_cycle is None and stack.share_on.all():
            on_cycle = k * model.SAMPLE_CYCLES
        if k >= samples // 2:
            low, high = min(low, stack.vout()), max(high, stack.vout())
    return (peak / model.AMPS_PER_CODE, distance / model.AMPS_PER_CODE, (high - low) * 1e3,
            on_cycle)


def start_peak(dies, phases, ki, interval, offset_lsb=1.0, former=False, kp=None, kd=None):
    """Largest phase current and largest distance from the mean, both in codes."""
    peak, distance, _, _ = start_run(dies, phases, ki, interval, offset_lsb, former, kp, kd)
    return peak, distance


def highest_ki(dies, phases, interval, limit_codes, distance=True, former=False):
    """Largest KI whose peak stays within limit_codes, by bisection."""
    def within(ki):
        peak, spread = start_peak(dies, phases, ki, interval, former=former)
        return (spread if distance else peak) <= limit_codes

    if not within(1):
        return 0
    low, high = 1, KI_MAX
    if within(high):
        return high
    while high - low > 1:
        middle = (low + high) // 2
        if within(middle):
            low = middle
        else:
            high = middle
    return low


STACKS = [(2, 4), (4, 2), (8, 1), (4, 4), (8, 4)]
INTERVALS = [32, 128, 512]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stacks", default=",".join("%dx%d" % s for s in STACKS),
                        help="dies x phases, comma separated")
    parser.add_argument("--intervals", default=",".join(str(i) for i in INTERVALS))
    parser.add_argument("--ki", type=int, help="print the peaks at this KI instead")
    parser.add_argument("--kp", type=int, help="KP of every die, the testbench's unless given")
    parser.add_argument("--kd", type=int, help="KD of every die, the testbench's unless given")
    parser.add_argument("--former", action="store_true",
                        help="first SHARE one interval after RUN, share waits for its own frame")
    args = parser.parse_args()
    stacks = [tuple(int(v) for v in s.split("x")) for s in args.stacks.split(",")]
    intervals = [int(v) for v in args.intervals.split(",")]
    if args.ki is not None:
        print("dies phases interval ki peak_codes distance_codes swing_mv share_on_cycle")
        for dies, phases in stacks:
            for interval in intervals:
                peak, spread, swing, on_cycle = start_run(dies, phases, args.ki, interval,
                                                          former=args.former, kp=args.kp,
                                                          kd=args.kd)
                print("%d %d %d %d %.0f %.0f %.1f %s" % (dies, phases, interval, args.ki, peak,
                                                         spread, swing, on_cycle), flush=True)
        return
    print("dies phases interval ki_share_range ki_oc")
    for dies, phases in stacks:
        for interval in intervals:
            share = highest_ki(dies, phases, interval, SHARE_RANGE_CODES, former=args.former)
            oc = highest_ki(dies, phases, interval, OC_CODES, distance=False, former=args.former)
            print("%d %d %d %d %d" % (dies, phases, interval, share, oc), flush=True)


if __name__ == "__main__":
    main()
