#!/usr/bin/env python3
"""Voltage loop PID: fixed-point sample model and floating-point reference."""
import argparse
import os
import random

import numpy as np
from scipy import signal

ERR_MIN = -256
ERR_MAX = 255
INTEG_SHIFT = 4
GAIN_SCALE = 4096.0  # products are in 2^-12 count
ONTIME_SCALE = 256.0  # on-time LSB is 2^-8 count
VECTOR_SEED = 20251
VECTOR_COUNT = 4000
VECTOR_PATH = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests",
                           "cases", "vloop_vectors.txt")


def sat9(value):
    return max(ERR_MIN, min(ERR_MAX, value))


class PidFixed:
    """Sample-level fixed-point PID, soft-start and anti-windup."""

    def __init__(self, softstart_step=0, integ=0):
        self.integ = integ
        self.e_prev = 0
        self.ss = 0
        self.ss_pending = False
        self.softstart_step = softstart_step

    def softstart(self):
        self.ss_pending = True

    def error(self, verr):
        e = sat9(verr - (self.ss >> 8))
        if self.ss_pending:
            self.ss = verr << 8
            self.ss_pending = False
            e = 0
        elif self.ss > 0:
            self.ss = max(self.ss - self.softstart_step, 0)
        elif self.ss < 0:
            self.ss = min(self.ss + self.softstart_step, 0)
        return e

    def sample(self, verr, kp, ki, kd, period, share_err=0, run=True, hold=False,
               allon=False):
        if not run:
            # not taken, the loop is cleared and a pending request kept
            self.integ = 0
            self.e_prev = 0
            self.ss = 0
            return dict(e=0, u=0, ontime=0, frozen=True, integ=0)
        e = self.error(verr)
        p = e * kp
        i = e * ki
        d = (e - self.e_prev) * kd
        self.e_prev = e
        step = i + share_err
        total = step + p + d
        u = self.integ + total
        limit = period << INTEG_SHIFT
        ontime = 0 if u < 0 else period if u > limit else u >> INTEG_SHIFT
        frozen = hold or allon or (u > limit and step > 0) or (u < 0 and step < 0)
        if not frozen:
            self.integ += step
        return dict(e=e, u=u, ontime=ontime, frozen=frozen, integ=self.integ)


def pid_float(errors, kp, ki, kd, share_err=None, integ0=0):
    """PID output u in counts from C(z) = Kp + Ki / (1 - z^-1) + Kd (1 - z^-1)."""
    gain_p = kp / GAIN_SCALE
    gain_i = ki / GAIN_SCALE
    gain_d = kd / GAIN_SCALE
    numerator = [gain_p + gain_i + gain_d, -(gain_p + 2.0 * gain_d), gain_d]
    u = signal.lfilter(numerator, [1.0, -1.0], np.asarray(errors, dtype=float))
    if share_err is not None:
        u += np.cumsum(np.asarray(share_err, dtype=float)) / GAIN_SCALE
    return u + integ0 / GAIN_SCALE


def closed_loop(seed, samples, kp, ki, kd, period, plant_gain, noise, share_range):
    """Run the fixed-point loop against a proportional plant and log its errors."""
    rng = np.random.default_rng(seed)
    target = period * 8  # mid-range on-time in 2^-12 count
    pid = PidFixed(integ=target)
    u = target
    errors = np.zeros(samples, dtype=np.int64)
    shares = rng.integers(-share_range, share_range + 1, samples)
    fixed = np.zeros(samples, dtype=np.int64)
    unclamped = np.zeros(samples, dtype=np.int64)
    for n in range(samples):
        e = int(round(plant_gain * (target - u) / GAIN_SCALE + rng.normal(0.0, noise)))
        e = sat9(e)
        out = pid.sample(e, kp, ki, kd, period, share_err=int(shares[n]))
        u = out["u"]
        errors[n] = e
        fixed[n] = out["ontime"]
        unclamped[n] = u
    return errors, shares, fixed, unclamped


def float_error_lsb(errors, shares, fixed, kp, ki, kd, integ0):
    """Float on-time minus fixed on-time, in on-time LSB (2^-8 count)."""
    ontime_float = pid_float(errors, kp, ki, kd, shares, integ0) * ONTIME_SCALE
    return ontime_float - fixed.astype(float)


# VECTORS FOR THE SYSTEMVERILOG MODEL AND THE UNIT TESTBENCH
def make_vectors(seed=VECTOR_SEED, count=VECTOR_COUNT):
    rng = random.Random(seed)
    rows = []
    pid = PidFixed()
    kp, ki, kd = 0x800, 0x40, 0x400
    period = 0x21340
    run = True
    for n in range(count):
        if n % 250 == 0:
            if rng.random() < 0.5:
                kp, ki, kd = (rng.randrange(0, 0x2000), rng.randrange(0, 0x200),
                              rng.randrange(0, 0x1000))
            else:
                kp, ki, kd = (rng.randrange(0, 0x10000) for _ in range(3))
            period = rng.randrange(0x11b55, 0x2c456)
        if n % 500 == 499:
            run = not run if rng.random() < 0.3 else True
        softstart_step = 0
        ss_load = 0
        if n % 400 == 1 and run:
            ss_load = 1
            softstart_step = rng.choice([1, 16, 64, 300])
            pid.softstart_step = softstart_step
            pid.softstart()
        mode = rng.random()
        if mode < 0.6:
            verr = rng.randrange(-24, 25)
        elif mode < 0.9:
            verr = rng.randrange(-256, 256)
        else:
            verr = rng.choice([-256, 255, -255, 254, 0, 1, -1])
        share = rng.randrange(-2048, 2048) if rng.random() < 0.8 else rng.randrange(-32768, 32768)
        hold = 1 if rng.random() < 0.05 else 0
        out = pid.sample(verr, kp, ki, kd, period, share_err=share, run=run, hold=bool(hold))
        rows.append((kp, ki, kd, period, pid.softstart_step, ss_load, int(run), hold, verr,
                     share, out["ontime"], out["integ"]))
    return rows


VECTOR_COMMAND = "# python3 dv/model/pid_float.py --write dv/tests/cases/vloop_vectors.txt"
VECTOR_HEADER = ("# kp ki kd period softstart_step softstart run integ_hold verr share_err "
                 "ontime integ")


def format_vectors(rows):
    lines = [VECTOR_COMMAND, VECTOR_HEADER]
    lines += [" ".join(str(v) for v in row) for row in rows]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--write", metavar="PATH", help="write the vector file")
    parser.add_argument("--report", action="store_true", help="print the float check")
    args = parser.parse_args()
    if args.write:
        with open(args.write, "w") as handle:
            handle.write(format_vectors(make_vectors()))
    if args.report:
        errors, shares, fixed, _ = closed_loop(1, 50000, 0x800, 0x40, 0x400, 0x21340,
                                               0.05, 3.0, 64)
        delta = float_error_lsb(errors, shares, fixed, 0x800, 0x40, 0x400, 0x21340 * 8)
        print("float minus fixed, on-time LSB: min %.6f max %.6f" % (delta.min(), delta.max()))


if __name__ == "__main__":
    main()
