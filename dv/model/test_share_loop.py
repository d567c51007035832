import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import share_loop as model  # noqa: E402

SAMPLES = 16000  # 600 us, about twice the inductor's L / R
SETTLED = SAMPLES // 2


def spread_and_swing(**settings):
    stack = model.Stack(**settings)
    trace = model.run(stack, SAMPLES)
    return (model.spread_codes(trace, stack.dies, SETTLED),
            model.settled_swing_codes(trace, stack.dies, SETTLED), stack)


KI_RESET = 0x40


def stated_codes(stack):
    # error ADC offsets of +1 and -1 LSB, no current sense error
    return 64.0 / stack.gain


# ACCURACY AT THE RESET GAIN, AT KI'S RESET VALUE AND THE STACK TESTBENCH'S
@pytest.mark.parametrize("dies,phases,interval,ki", [(2, 4, 128, KI_RESET), (2, 4, 32, KI_RESET),
                                                     (8, 1, 64, KI_RESET), (2, 4, 32, None)])
def test_offsets_hold_the_stated_spread(dies, phases, interval, ki):
    spread, swing, stack = spread_and_swing(dies=dies, phases=phases, gain=4, interval=interval,
                                            offsets=[1, -1] * (dies // 2), ki=ki)
    assert abs(spread - stated_codes(stack)) < 2.0
    assert swing < 4.0


def test_spread_does_not_grow_with_the_interval():
    short, _, _ = spread_and_swing(dies=2, phases=4, gain=4, interval=32, offsets=[1, -1],
                                   ki=KI_RESET)
    long, _, _ = spread_and_swing(dies=2, phases=4, gain=4, interval=512, offsets=[1, -1],
                                  ki=KI_RESET)
    assert abs(short - long) < 1.0


def test_fixed_integral_gain_grows_with_ki():
    spread, _, _ = spread_and_swing(dies=2, phases=4, gain=4, interval=32, offsets=[1, -1],
                                    ki=KI_RESET, law="fixed")
    assert spread > 200.0


def test_one_error_sample_a_frame_leaves_the_dies_apart():
    spread, _, _ = spread_and_swing(dies=2, phases=4, gain=4, interval=32, offsets=[1, -1],
                                    law="frame")
    assert spread > 100.0


# STABILITY MARGIN AT KI'S RESET VALUE
def test_gain_16_is_stable():
    _, swing, _ = spread_and_swing(dies=2, phases=4, gain=16, interval=32, offsets=[1, -1],
                                   ki=KI_RESET)
    assert swing < 8.0


def test_gain_32_oscillates():
    _, swing, _ = spread_and_swing(dies=2, phases=4, gain=32, interval=32, offsets=[1, -1],
                                   ki=KI_RESET)
    assert swing > 100.0


def test_gain_mismatch_and_inductance_spread():
    sense = [1.05, 0.95, 1.03, 0.97]
    henry = [1.2 * model.L_H, 0.8 * model.L_H, model.L_H, 1.1 * model.L_H]
    spread, swing, stack = spread_and_swing(dies=2, phases=2, gain=4, interval=128,
                                            offsets=[1, -1], sense_gain=sense, inductance=henry,
                                            ki=KI_RESET)
    load_codes = 10.0 / model.AMPS_PER_CODE
    assert spread < stated_codes(stack) + 4.0 + 2 * 0.05 * load_codes
    assert swing < 4.0


# LOAD STEP WITH A STALE STACK AVERAGE
@pytest.mark.parametrize("ki", [None, KI_RESET])
def test_load_step_droop_stays_small(ki):
    lows = {}
    for law in ("none", "sample"):
        stack = model.Stack(dies=2, phases=4, gain=4, interval=128, law=law, ki=ki)
        trace = model.run(stack, SAMPLES, record_every=16, load_step=(4000, 5.0 * 8))
        late = trace[trace[:, 0] >= 4000 + 2000]
        lows[law] = late[:, 1].min()
    # a step of 5 A a phase, from 75 us after the step on
    assert lows["none"] - lows["sample"] < 0.015


# PER-PHASE TRIMS
def phase_gap_after_kick(law, samples):
    stack = model.Stack(dies=2, phases=4, ki=KI_RESET, gain=4, trim_law=law)
    stack.trim[:2] = [300, -300]
    gap = []
    for k in range(samples):
        stack.step(k)
        gap.append(abs(stack.current[0] - stack.current[1]))
    return np.array(gap)


def test_trim_kick_settles():
    gap = phase_gap_after_kick("pi", 12000)
    assert gap[6000:].max() < 1.0


def test_former_trim_law_rings():
    gap = phase_gap_after_kick("floor", 12000)
    assert gap[6000:].max() > 4.0


def trim_range(law):
    rng = np.random.default_rng(5)
    sense = 1.0 + 0.05 * rng.uniform(-1.0, 1.0, 8)
    henry = model.L_H * (1.0 + 0.2 * rng.uniform(-1.0, 1.0, 8))
    stack = model.Stack(dies=2, phases=4, ki=KI_RESET, gain=4, offsets=[1, -1],
                        sense_gain=sense, inductance=henry, trim_law=law)
    model.run(stack, 40000)
    return stack.trim.min(), stack.trim.max()


def test_trims_stay_centred():
    low, high = trim_range("pi")
    assert -64 < low and high < 64


def test_former_trim_law_winds_down():
    low, high = trim_range("floor")
    assert high < -256
