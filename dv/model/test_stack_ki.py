import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import stack_ki  # noqa: E402

# FIGURES OF THE VOLTAGE LOOP SPECIFICATION, SHARE_INTERVAL 128
KI_RULE = 8
KI_RESET = 0x40


def test_rule_keeps_the_dies_in_the_share_range():
    _, distance = stack_ki.start_gap_peak(4, 2, KI_RULE, 128)
    assert distance <= stack_ki.SHARE_RANGE_CODES


def test_reset_ki_passes_the_oc_limit():
    peak, _ = stack_ki.start_gap_peak(4, 2, KI_RESET, 128)
    assert peak > stack_ki.OC_CODES


def test_short_interval_holds_the_reset_ki():
    _, distance = stack_ki.start_gap_peak(4, 2, KI_RESET, 32)
    assert distance <= stack_ki.SHARE_RANGE_CODES
