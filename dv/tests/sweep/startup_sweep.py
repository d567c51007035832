#!/usr/bin/env python3
"""Write startup_sweep.list, start-ups with the clocks close together."""
import os

HERE = os.path.dirname(os.path.abspath(__file__))
LINE = ("{name} tb_stack {seed} dv/tests/tb_stack.f DIES={dies} PHASES_PER_DIE={phases} "
        "DITHER_BITS={dither} +scenario=startup +periods=4 {plusargs} @event")


def main():
    lines = ["# Written by dv/tests/sweep/startup_sweep.py, do not edit.",
             "# name top seed filelist [PARAM=VALUE ...] [+plusarg ...]"]

    # clocks within 10 ppm of each other
    seed = 3000
    for number in range(160):
        seed += 1
        phases = (1, 2)[number % 2]
        lines.append(LINE.format(name="sweep_startup_close_d4_p%d_%d" % (phases, seed), seed=seed, dies=4,
                                 phases=phases, dither=4, plusargs="+ppm_spread=10"))
    for number in range(40):
        seed += 1
        phases = (1, 2)[number % 2]
        lines.append(LINE.format(name="sweep_startup_close_d8_p%d_%d" % (phases, seed), seed=seed, dies=8,
                                 phases=phases, dither=4, plusargs="+ppm_spread=10"))

    # the 8-die lines again with noiseless converters, so that the nonces
    # owe nothing to the sense and error samples' noise
    seed = 3160
    for number in range(40):
        seed += 1
        phases = (1, 2)[number % 2]
        lines.append(LINE.format(name="sweep_startup_noiseless_d8_p%d_%d" % (phases, seed), seed=seed, dies=8,
                                 phases=phases, dither=4, plusargs="+ppm_spread=10 +noiseless"))

    # three dies within 4 ppm and one far off
    seed = 3500
    for number in range(60):
        seed += 1
        lines.append(LINE.format(name="sweep_startup_8_7_4_77_%d" % seed, seed=seed, dies=4, phases=2,
                                 dither=4, plusargs="+ppm0=8 +ppm1=7 +ppm2=4 +ppm3=77"))

    with open(os.path.join(HERE, "startup_sweep.list"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
