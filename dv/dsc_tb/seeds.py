"""Fixed seeds of the random tests: the first ones run in make test, the rest only in make test-slow."""

import pytest

TEST = (1, 2)
SLOW = (3, 4, 5, 6)


def seeds(test=TEST, slow=SLOW):
    """Seeds for pytest.mark.parametrize, those of `slow` marked slow."""
    return [*test, *(pytest.param(seed, marks=pytest.mark.slow) for seed in slow)]
