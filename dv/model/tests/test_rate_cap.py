import pytest

from ith_model import rate_cap


@pytest.mark.parametrize('width,bands', rate_cap.SHAPES)
@pytest.mark.parametrize('rate', sorted(rate_cap.RULE))
def test_rule_cap_fills_budget(rate, width, bands):
    """Target 3 at the rule's bin cap: every segment within budget and at least 97%."""
    cap = rate_cap.rule_cap(rate)
    for source in rate_cap.CUBES:
        fill = rate_cap.fill(width, bands, rate, cap, source)
        assert rate_cap.TARGET_FILL <= fill <= 1.0, (source, fill)


def test_rule_lookup():
    assert rate_cap.rule_cap(2.0) == rate_cap.RULE[2.0]
    assert rate_cap.rule_cap(1.5) == rate_cap.RULE[2.0]
    assert rate_cap.rule_cap(0.25) == rate_cap.RULE[0.5]
    assert rate_cap.rule_cap(6.0) == rate_cap.LARGEST_CAP


def test_rule_rate_cap_is_the_budget():
    """The rate cap of each row is the row's own budget in bits a coefficient."""
    for rate, cap in rate_cap.RULE.items():
        assert cap == int(16 * rate)
