"""Sample-rate model of a stack's current share loop.

Each die runs its own voltage loop in the fixed-point arithmetic of the
voltage loop specification, on its own ADC reading of the shared output.
The stages are averaged (duty times the input voltage), one inductor per
phase into one output capacitor, so the model has no ripple. The share unit is modelled at the level of
its frame means, SHARE frames and stack table.
"""

import numpy as np

# PLANT, as in the stack testbench
CLK_S = 2.353e-9
SAMPLE_CYCLES = 16
FRAME_CYCLES = 532
PERIOD_FIXED = 0x21340  # 531.25 counts in 2^-8
PERIOD_COUNTS = PERIOD_FIXED / 256.0
VIN = 12.0
L_H = 150e-9
DCR_OHM = 0.5e-3
C_F = 1.0e-3
ESR_OHM = 4.0e-3
VREF = 0.7
ADC_LSB = 4.0e-3
AMPS_PER_CODE = 0.1

# VOLTAGE LOOP FORMATS
INTEG_SHIFT = 4
ERR_MIN, ERR_MAX = -256, 255
SHARE_ERR_MAX = (1 << 15) - 1

# SHARE LAW
FRACTION_BITS = 4  # share difference in 2^-4 current code
INTEGRAL_SHIFT = 9  # GAIN x KI / 512 per 2^-4 code, GAIN x KI / 32 per code and sample
PROPORTIONAL_SHIFT = 7  # proportional gain GAIN x 128 integrator LSB per code
DIFF_LIMIT = 255  # codes, just under 256 as in the unit
DITHER_BITS = 9
TRIM_LIMIT = 512
TRIM_SHIFT = 8  # TRIM_GAIN / 16 LSB per code and frame, with d in 2^-4 code
TRIM_LEAD = 64  # proportional term in frames of the integral term

# BUS, for a cold start
FRAME_BUS_CYCLES = 1224  # one SHARE frame with its gap


def bit_reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


DITHER = [bit_reverse(k, DITHER_BITS) for k in range(1 << DITHER_BITS)]


def sat(value, low, high):
    return low if value < low else high if value > high else value


class Stack:
    """Dies x phases with their own voltage loops and one share law.

    law is "none", "frame" (one error sample per sent frame, an early
    design), "fixed" (the per-sample law with an integral gain of GAIN / 8
    per code that does not follow KI, the design before this one) or
    "sample" (the per-sample law with the integral term scaled by KI).
    """

    def __init__(self, dies=2, phases=4, kp=None, ki=None, kd=None, gain=4,
                 interval=128, offsets=None, load_amps=10.0, law="sample",
                 sense_gain=None, inductance=None, diff_limit=DIFF_LIMIT,
                 trim_gain=4, trim_law="pi", seed=1, cold=False, first_share=None,
                 wait_own=True):
        rng = np.random.default_rng(seed)
        self.dies, self.phases = dies, phases
        n = dies * phases
        self.kp = kp if kp is not None else 0x2000 // n
        self.ki = ki if ki is not None else max(0x10 // n, 1)
        self.kd = kd if kd is not None else 0x400 // n
        self.gain = gain
        self.law = law
        self.diff_limit = diff_limit
        self.trim_gain = trim_gain
        self.trim_law = trim_law
        self.interval_cycles = interval * 256
        self.offsets = np.zeros(dies) if offsets is None else np.asarray(offsets, float)
        self.sense_gain = np.ones(n) if sense_gain is None else np.asarray(sense_gain, float)
        self.inductance = np.full(n, L_H) if inductance is None else np.asarray(inductance, float)
        self.load_ohm = VREF / (load_amps * n)
        self.load_amps_extra = 0.0

        # steady start, so the runs need not include soft-start
        duty = (VREF + load_amps * DCR_OHM) / VIN
        start = int(duty * PERIOD_FIXED) << INTEG_SHIFT
        self.integ = np.full(dies, start, dtype=np.int64)
        self.e_prev = np.zeros(dies, dtype=np.int64)
        self.ontime = np.full(dies, start >> INTEG_SHIFT, dtype=np.int64)
        self.trim = np.zeros(n, dtype=np.int64)
        self.trim_step = np.zeros(n, dtype=np.int64)
        self.trim_diff_fx = np.zeros(n, dtype=np.int64)
        self.trim_steady = False  # every phase stays active, so only the first report changes the set
        self.current = np.full(n, load_amps)
        self.vcap = VREF

        # share state
        self.cycle = 0
        self.frame_sum = np.zeros(n)
        self.frame_count = np.zeros(n, dtype=np.int64)
        self.phase_avg = np.full(n, int(load_amps / AMPS_PER_CODE), dtype=np.int64)
        code = int(load_amps / AMPS_PER_CODE)
        self.report_sum = np.full(dies, code * phases, dtype=np.int64)
        self.report_mean_fx = np.full(dies, code << FRACTION_BITS, dtype=np.int64)
        self.table_sum = np.full(dies, code * phases, dtype=np.int64)
        self.table_count = np.full(dies, phases, dtype=np.int64)
        self.sent_mean = np.full(dies, code, dtype=np.int64)
        self.avg_fx = code << FRACTION_BITS
        self.applied_fx = np.zeros(dies, dtype=np.int64)
        self.next_tx = rng.integers(0, self.interval_cycles, dies) + self.interval_cycles
        self.tx_delay = rng.integers(200, 1200, dies)
        self.pending_done = np.full(dies, -1, dtype=np.int64)
        self.pending_sum = np.zeros(dies, dtype=np.int64)
        self.pending_mean = np.zeros(dies, dtype=np.int64)
        self.frame_error_at = np.full(dies, -1, dtype=np.int64)

        # A cold start has every die enter RUN at cycle 0 with an empty
        # table. Requests then meet on the bus, the lowest index first and
        # the leader (die 0) after the others, at its timed point.
        self.cold = cold
        self.sent = np.full(dies, not cold)
        self.bus_free = 0
        self.first_share = first_share
        self.wait_own = wait_own
        if cold:
            self.table_sum[:] = 0
            self.table_count[:] = 0
            self.next_tx[:] = self.interval_cycles
            if first_share is not None and first_share < self.interval_cycles:
                self.next_tx[:] = first_share
        self.share_on = np.full(dies, not cold)

    # STACK AVERAGE
    def _update_average(self):
        total = int(self.table_sum.sum())
        count = int(self.table_count.sum())
        if count:
            self.avg_fx = (total << FRACTION_BITS) // count

    # SHARE ERROR OF EVERY DIE FOR ONE SAMPLE
    def share_error(self, sample_index):
        err = np.zeros(self.dies, dtype=np.int64)
        if self.law == "frame":
            for d in range(self.dies):
                if self.frame_error_at[d] >= 0 and self.cycle >= self.frame_error_at[d]:
                    avg = self.avg_fx >> FRACTION_BITS
                    err[d] = sat((avg - self.sent_mean[d]) * self.gain, -SHARE_ERR_MAX - 1,
                                 SHARE_ERR_MAX)
                    self.frame_error_at[d] = -1
        elif self.law == "fixed":
            limit = self.diff_limit << FRACTION_BITS
            dither = DITHER[sample_index % len(DITHER)] >> (DITHER_BITS - 7)
            diff = np.clip(self.avg_fx - self.report_mean_fx, -limit, limit)
            integral = (diff * self.gain + dither) >> (FRACTION_BITS + 3)
            step = diff - self.applied_fx
            self.applied_fx = diff
            proportional = (step * self.gain) << (6 - FRACTION_BITS)
            err = np.clip(integral + proportional, -SHARE_ERR_MAX - 1, SHARE_ERR_MAX)
        elif self.law == "sample":
            limit = self.diff_limit << FRACTION_BITS
            dither = DITHER[sample_index % len(DITHER)]
            diff = np.clip(self.avg_fx - self.report_mean_fx, -limit, limit)
            integral = (diff * (self.gain * self.ki) + dither) >> INTEGRAL_SHIFT
            step = diff - self.applied_fx
            self.applied_fx = diff
            proportional = (step * self.gain) << (PROPORTIONAL_SHIFT - FRACTION_BITS)
            err = np.clip(integral + proportional, -SHARE_ERR_MAX - 1, SHARE_ERR_MAX)
            if self.cold:
                others = self.table_count.sum() > self.table_count
                self.share_on = (self.sent | (not self.wait_own)) & others
                self.applied_fx = np.where(self.share_on, self.applied_fx, 0)
                err = np.where(self.share_on, err, 0)
        return err

    # ONE ERROR SAMPLE, 16 CYCLES
    def step(self, sample_index):
        dt = SAMPLE_CYCLES * CLK_S
        p = self.phases

        # voltage loop of every die
        vout = self.vout()
        code = (VREF - vout + self.offsets * ADC_LSB) / ADC_LSB
        code = np.where(code < 0, code - 0.5, code + 0.5).astype(np.int64)
        e = np.clip(code, ERR_MIN, ERR_MAX)
        share = self.share_error(sample_index)
        step = e * self.ki + share
        total = self.integ + step + e * self.kp + (e - self.e_prev) * self.kd
        limit = PERIOD_FIXED << INTEG_SHIFT
        windup = ((total > limit) & (step > 0)) | ((total < 0) & (step < 0))
        self.integ = np.where(windup, self.integ, self.integ + step)
        self.ontime = np.clip(total, 0, limit) >> INTEG_SHIFT
        self.e_prev = e

        # averaged stages and output
        ontime = np.repeat(self.ontime, p) + self.trim
        duty = np.clip(ontime / 256.0 / PERIOD_COUNTS, 0.0, 1.0)
        self.current += (duty * VIN - vout - self.current * DCR_OHM) / self.inductance * dt
        load = vout / self.load_ohm + self.load_amps_extra
        self.vcap += (self.current.sum() - load) / C_F * dt

        self._sense_and_share(sample_index)
        self.cycle += SAMPLE_CYCLES

    def vout(self):
        # The resistive load draws on the output, not on the capacitor, as in
        # the testbench plant. Loading it from the capacitor voltage is
        # unstable once ESR exceeds the load resistance (32 phases at 10 A).
        return ((self.vcap + ESR_OHM * (self.current.sum() - self.load_amps_extra)) /
                (1.0 + ESR_OHM / self.load_ohm))

    def _sense_and_share(self, sample_index):
        p = self.phases
        frame_now = self.cycle // FRAME_CYCLES
        frame_next = (self.cycle + SAMPLE_CYCLES) // FRAME_CYCLES

        # phase samples every 32 cycles over the whole frame
        if (self.cycle // SAMPLE_CYCLES) % 2 == 0:
            codes = np.clip(np.rint(self.current * self.sense_gain / AMPS_PER_CODE), 0, 1022)
            self.frame_sum += codes
            self.frame_count += 1

        if frame_next != frame_now:
            # the step of the closing frame's averages applies at this frame start
            self.trim = np.clip(self.trim + self.trim_step, -TRIM_LIMIT, TRIM_LIMIT)

            full = self.frame_count >= 8
            self.phase_avg = np.where(full, (self.frame_sum / np.maximum(self.frame_count, 1)),
                                      self.phase_avg).astype(np.int64)
            self.frame_sum[:] = 0
            self.frame_count[:] = 0
            sums = self.phase_avg.reshape(self.dies, p).sum(axis=1)
            self.report_sum = sums
            self.report_mean_fx = (sums << FRACTION_BITS) // p
            self.trim_step = self._trim_steps()

        # SHARE frames
        if not ((self.cycle >= self.next_tx).any() or (self.pending_done >= 0).any()):
            return
        if self.cold:
            self._cold_bus()
            return
        for d in range(self.dies):
            if self.cycle >= self.next_tx[d] and self.pending_done[d] < 0:
                self.pending_done[d] = self.cycle + self.tx_delay[d]
                self.pending_sum[d] = self.report_sum[d]
                self.pending_mean[d] = self.report_sum[d] // p
                self.next_tx[d] += self.interval_cycles
            if 0 <= self.pending_done[d] <= self.cycle:
                self.pending_done[d] = -1
                self.table_sum[d] = self.pending_sum[d]
                self.sent_mean[d] = self.pending_mean[d]
                self.frame_error_at[d] = self.cycle + 64
                self._update_average()

    def _cold_bus(self):
        p = self.phases
        for d in range(self.dies):
            if self.cycle >= self.next_tx[d] and self.pending_done[d] < 0:
                # a request still waiting swallows the next interval
                self.pending_done[d] = 0
                self.pending_sum[d] = self.report_sum[d]
                if self.next_tx[d] < self.interval_cycles:
                    self.next_tx[d] = self.interval_cycles
                else:
                    self.next_tx[d] += self.interval_cycles
            if self.pending_done[d] > 0 and self.pending_done[d] <= self.cycle:
                self.pending_done[d] = -1
                self.table_sum[d] = self.pending_sum[d]
                self.table_count[d] = p
                self.sent[d] = True
                self._update_average()
        if self.cycle < self.bus_free:
            return
        waiting = [d for d in range(self.dies) if self.pending_done[d] == 0]
        followers = [d for d in waiting if d != 0]
        if followers:
            start = min(followers)
        elif waiting and self.cycle % FRAME_CYCLES < SAMPLE_CYCLES:
            start = 0
        else:
            return
        self.bus_free = self.cycle + FRAME_BUS_CYCLES
        self.pending_done[start] = self.bus_free

    def _trim_steps(self):
        """Trim step of every phase, in 1/256 count, from the latest report.

        "pi" is the law of the specification. "floor" is the former law, a
        floored integer die mean and a floored shift with no proportional
        term, kept for comparison.
        """
        p = self.phases
        if self.trim_law == "floor":
            means = self.report_sum // p
            return ((np.repeat(means, p) - self.phase_avg) * self.trim_gain) >> 4
        diff = np.repeat(self.report_mean_fx, p) - (self.phase_avg << FRACTION_BITS)
        blend = diff + TRIM_LEAD * (diff - self.trim_diff_fx) * self.trim_steady
        self.trim_diff_fx = diff
        self.trim_steady = True
        return (blend * self.trim_gain + (1 << (TRIM_SHIFT - 1))) >> TRIM_SHIFT

    def die_currents(self):
        return self.current.reshape(self.dies, self.phases).mean(axis=1)


def run(stack, samples, record_every=64, load_step=None):
    """Runs a stack for a number of error samples and returns its traces.

    load_step is (sample, extra amps) for a current step of the load.
    """
    rows = []
    for k in range(samples):
        if load_step is not None and k == load_step[0]:
            stack.load_amps_extra = load_step[1]
        stack.step(k)
        if k % record_every == 0:
            rows.append((k, stack.vout(), *stack.die_currents(), *stack.ontime))
    return np.array(rows)


def spread_codes(trace, dies, start):
    """Largest difference between two dies' mean phase currents, in codes."""
    currents = trace[trace[:, 0] >= start][:, 2:2 + dies].mean(axis=0)
    return (currents.max() - currents.min()) / AMPS_PER_CODE


def settled_swing_codes(trace, dies, start):
    """Peak-to-peak of the die current difference after start, in codes."""
    rows = trace[trace[:, 0] >= start]
    diff = rows[:, 2:2 + dies].max(axis=1) - rows[:, 2:2 + dies].min(axis=1)
    return (diff.max() - diff.min()) / AMPS_PER_CODE
