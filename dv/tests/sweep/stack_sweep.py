#!/usr/bin/env python3
"""Write stack_sweep.list, the stack tests that run outside CI."""
import os

HERE = os.path.dirname(os.path.abspath(__file__))
LINE = "{name} tb_stack {seed} dv/tests/tb_stack.f DIES={dies} PHASES_PER_DIE={phases} DITHER_BITS={dither} {plusargs}"


def main():
    lines = ["# Written by dv/tests/sweep/stack_sweep.py, do not edit.",
             "# name top seed filelist [PARAM=VALUE ...] [+plusarg ...]"]
    seed = 1000

    # start-up over every build
    for dies in range(1, 9):
        for phases in range(1, 5):
            for dither in range(5):
                seed += 1
                lines.append(LINE.format(name="sweep_startup_d%d_p%d_t%d" % (dies, phases, dither),
                                         seed=seed, dies=dies, phases=phases, dither=dither,
                                         plusargs="+scenario=startup"))

    # slot accuracy over 2,000 periods
    for ppm in (50, 200, 314, 400):
        seed += 1
        lines.append(LINE.format(name="sweep_slots_%dppm" % ppm, seed=seed, dies=2, phases=4,
                                 dither=4, plusargs="+scenario=slot_accuracy +ppm_step=%d +periods=2000" % ppm))
    for dies in (4, 8):
        seed += 1
        lines.append(LINE.format(name="sweep_slots_random_d%d" % dies, seed=seed, dies=dies, phases=4,
                                 dither=4, plusargs="+scenario=slot_accuracy +periods=2000"))

    # one die, where lock has no follower
    seed += 1
    lines.append(LINE.format(name="sweep_slots_single", seed=seed, dies=1, phases=4, dither=4,
                             plusargs="+scenario=slot_accuracy +periods=2000"))

    # named scenarios on more builds and seeds
    named = [("stuck_rin", "+stuck=high +stuck_at=0"), ("stuck_rin", "+stuck=low +stuck_at=0"),
             ("stuck_rin", "+stuck=high +stuck_at=1"), ("stuck_rin", "+stuck=low +stuck_at=3"),
             ("load_step", "+adc_offsets +periods=20"), ("leader_reset", "+adc_offsets +periods=20"),
             ("absent_phase", ""), ("equal_charge", ""), ("twins", "")]
    for number, (scenario, extra) in enumerate(named):
        for dies, phases in ((4, 4), (8, 2)):
            seed += 1
            dies = 2 if scenario == "twins" else dies
            lines.append(LINE.format(name="sweep_%s_%d_d%d_p%d" % (scenario, number, dies, phases),
                                     seed=seed, dies=dies, phases=phases, dither=4,
                                     plusargs=("+scenario=%s %s" % (scenario, extra)).strip()))

    with open(os.path.join(HERE, "stack_sweep.list"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
