import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pid_float as model  # noqa: E402

PERIOD = 0x21340  # 531.25 counts
LIMIT = PERIOD << model.INTEG_SHIFT


# HAND-WORKED SAMPLES
def test_first_sample_default_gains():
    pid = model.PidFixed()
    out = pid.sample(10, 0x800, 0x40, 0x400, PERIOD)
    # p = 20480, i = 640, d = 10240, u = 31360, on-time = 1960 LSB = 7.65625 counts
    assert out["u"] == 31360
    assert out["ontime"] == 1960
    assert out["integ"] == 640


def test_derivative_uses_previous_error():
    pid = model.PidFixed()
    pid.sample(10, 0x800, 0x40, 0x400, PERIOD)
    out = pid.sample(4, 0x800, 0x40, 0x400, PERIOD)
    # p = 8192, i = 256, d = -6144, u = 640 + 2304
    assert out["u"] == 2944
    assert out["ontime"] == 184
    assert out["integ"] == 896


def test_negative_output_clamps_and_freezes():
    pid = model.PidFixed()
    out = pid.sample(-3, 0x800, 0x40, 0, PERIOD)
    assert out["u"] == -6336
    assert out["ontime"] == 0
    assert out["frozen"]
    assert out["integ"] == 0


def test_upper_clamp_freezes_only_a_positive_step():
    pid = model.PidFixed(integ=LIMIT)
    out = pid.sample(1, 0, 0x40, 0, PERIOD)
    assert out["ontime"] == PERIOD
    assert out["integ"] == LIMIT
    out = pid.sample(-1, 0, 0x40, 0, PERIOD)
    assert out["ontime"] == PERIOD - 4
    assert out["integ"] == LIMIT - 0x40


def test_share_error_counts_as_integrator_step():
    pid = model.PidFixed()
    out = pid.sample(0, 0x800, 0x40, 0x400, PERIOD, share_err=-100)
    assert out["u"] == -100
    assert out["frozen"]
    out = pid.sample(0, 0x800, 0x40, 0x400, PERIOD, share_err=300)
    assert out["u"] == 300
    assert out["integ"] == 300


def test_softstart_offset_uses_value_before_update():
    pid = model.PidFixed(softstart_step=0x80)
    pid.softstart()
    assert pid.error(100) == 0
    assert pid.ss == 100 * 256
    assert pid.error(100) == 0
    assert pid.ss == 100 * 256 - 0x80
    assert pid.error(100) == 1
    pid.ss = 0x40
    assert pid.error(0) == 0
    assert pid.ss == 0


def test_softstart_offset_floor_for_negative():
    pid = model.PidFixed(softstart_step=1)
    pid.ss = -1
    assert pid.error(0) == 1
    assert pid.ss == 0


def test_error_saturates_to_nine_bits():
    pid = model.PidFixed()
    pid.ss = -200 * 256
    assert pid.error(200) == 255
    pid.ss = 200 * 256
    assert pid.error(-200) == -256


def test_not_running_clears_state():
    pid = model.PidFixed(integ=5000)
    pid.sample(50, 0x800, 0x40, 0x400, PERIOD)
    pid.ss = 300
    pid.softstart()
    out = pid.sample(50, 0x800, 0x40, 0x400, PERIOD, run=False)
    assert out["ontime"] == 0
    assert out["integ"] == 0
    assert pid.e_prev == 0
    assert pid.ss == 0
    assert pid.ss_pending


def test_loading_sample_has_zero_error():
    pid = model.PidFixed(softstart_step=0x100, integ=640)
    pid.softstart()
    out = pid.sample(-40, 0x800, 0x40, 0x400, PERIOD)
    assert out["e"] == 0
    assert out["u"] == 640
    assert pid.ss == -40 * 256
    out = pid.sample(-40, 0x800, 0x40, 0x400, PERIOD)
    assert out["e"] == 0
    assert pid.ss == -39 * 256
    out = pid.sample(-40, 0x800, 0x40, 0x400, PERIOD)
    assert out["e"] == -1


# FLOAT MODEL
def test_fixed_point_within_one_lsb_of_float():
    rng = np.random.default_rng(7)
    total = 0
    worst = 0.0
    for stream in range(20):
        kp = int(rng.integers(0, 0x2000))
        ki = int(rng.integers(0, 0x200))
        kd = int(rng.integers(0, 0x1000))
        period = int(rng.integers(0x11b55, 0x2c456))
        errors, shares, fixed, unclamped = model.closed_loop(
            stream, 10000, kp, ki, kd, period, 0.05, 3.0, 64)
        assert np.all(unclamped >= 0), "stream %d left the range below" % stream
        assert np.all(unclamped <= period << model.INTEG_SHIFT), "stream %d saturated" % stream
        delta = model.float_error_lsb(errors, shares, fixed, kp, ki, kd, period * 8)
        assert delta.min() >= 0.0
        assert delta.max() < 1.0
        worst = max(worst, float(delta.max()))
        total += len(errors)
    print("samples %d, worst float minus fixed %.4f on-time LSB" % (total, worst))
    assert total == 200000


def test_float_model_matches_direct_sum():
    rng = np.random.default_rng(3)
    errors = rng.integers(-40, 41, 500)
    u = model.pid_float(errors, 0x800, 0x40, 0x400)
    direct = (0x800 * errors + 0x40 * np.cumsum(errors) +
              0x400 * np.diff(errors, prepend=0)) / model.GAIN_SCALE
    assert np.allclose(u, direct, rtol=0, atol=1e-9)


# VECTOR FILE READ BY THE UNIT TESTBENCH
def test_vector_file_is_current():
    path = os.path.normpath(model.VECTOR_PATH)
    assert os.path.exists(path), "missing %s" % path
    with open(path) as handle:
        assert handle.read() == model.format_vectors(model.make_vectors())
