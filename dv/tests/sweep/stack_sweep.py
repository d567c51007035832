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

    # faults from mid-run, joins and long share runs
    faults = [("sync_stuck_low", 2, 4, "+scenario=sync_stuck +stuck=low +ppm_step=400 +fault_periods=2000"),
              ("sync_open", 2, 4, "+scenario=sync_stuck +stuck=high +ppm_step=400 +fault_periods=2000"),
              ("sync_stuck_low", 4, 4, "+scenario=sync_stuck +stuck=low +fault_periods=2000"),
              ("sync_open", 8, 2, "+scenario=sync_stuck +stuck=high +fault_periods=2000"),
              ("data_open", 4, 4, "+scenario=data_open"),
              ("data_open", 8, 2, "+scenario=data_open"),
              ("follower_reset", 4, 4, "+scenario=follower_reset"),
              ("follower_reset", 8, 2, "+scenario=follower_reset"),
              ("stuck_join_high", 4, 4, "+scenario=stuck_rin +stuck=high +stuck_at=0 +expect_join"),
              ("stuck_join_low", 8, 2, "+scenario=stuck_rin +stuck=low +stuck_at=3 +expect_join"),
              ("share_offsets", 2, 4, "+scenario=share_offsets +share_interval=32 +fault_periods=2000"),
              ("share_offsets_gain1", 2, 4,
               "+scenario=share_offsets +share_interval=32 +fault_periods=2000 +share_gain=1"),
              ("share_offsets", 8, 1, "+scenario=share_offsets +share_interval=64 +fault_periods=2000")]
    for first in range(5):
        faults.append(("commit_glitch_%d" % first, 3, 2, "+scenario=commit_glitch +glitch_first=%d" % first))
    for name, dies, phases, plusargs in faults:
        seed += 1
        lines.append(LINE.format(name="sweep_%s_d%d_p%d" % (name, dies, phases), seed=seed, dies=dies,
                                 phases=phases, dither=4, plusargs=plusargs + " +periods=20"))

    # frame starts that meet, at the bit time that is both the minimum and the
    # default for a 10 ns line, and at the minimum and the default for 5 ns
    for dies in range(2, 9):
        seed += 1
        lines.append(LINE.format(name="sweep_simultaneous_d%d" % dies, seed=seed, dies=dies, phases=1,
                                 dither=0, plusargs="+scenario=simultaneous +periods=20"))
    for dies in (4, 8):
        for bit_cycles in (16, 24):
            seed += 1
            lines.append(LINE.format(name="sweep_simultaneous_d%d_5ns_b%d" % (dies, bit_cycles), seed=seed,
                                     dies=dies, phases=1, dither=0,
                                     plusargs="+scenario=simultaneous +periods=20 +bit_cycles=%d"
                                     % bit_cycles).replace("DITHER_BITS=0", "DITHER_BITS=0 DATA_LINE_PS=5000"))

    with open(os.path.join(HERE, "stack_sweep.list"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
