import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import stack_ki  # noqa: E402

# FIGURES OF THE VOLTAGE LOOP SPECIFICATION
KP_RESET = 0x800
KI_RESET = 0x40
KD_RESET = 0x400
KI_RULE = 256
INTERVAL_RESET = 128


def test_reset_values_keep_the_dies_in_the_share_range():
    peak, distance = stack_ki.start_peak(8, 4, KI_RESET, INTERVAL_RESET, kp=KP_RESET,
                                         kd=KD_RESET)
    assert distance <= stack_ki.SHARE_RANGE_CODES
    assert peak < stack_ki.OC_CODES


def test_rule_keeps_the_dies_in_the_share_range():
    peak, distance = stack_ki.start_peak(4, 2, KI_RULE, INTERVAL_RESET)
    assert distance <= stack_ki.SHARE_RANGE_CODES
    assert peak < stack_ki.OC_CODES


def test_start_does_not_depend_on_the_interval():
    _, short = stack_ki.start_peak(4, 2, KI_RESET, 32)
    _, long = stack_ki.start_peak(4, 2, KI_RESET, 512)
    assert abs(short - long) < 1.0


def test_former_start_passes_the_oc_limit_at_reset_values():
    peak, _ = stack_ki.start_peak(4, 2, KI_RESET, INTERVAL_RESET, former=True)
    assert peak > stack_ki.OC_CODES
