"""Capture functions: loaded rows in, captured rows out.

A capture function takes values and X flags, both (rows, 256) bool arrays with
row j holding slice j, and returns the captured values and X flags of every
chain. The session applies it once per capture cycle and keeps the result only
for the domains that pulse in that cycle. The pattern's test-point vector comes
as the keyword enables, and these stand-ins ignore it.
"""

import numpy as np

CHAINS = 256
CHAIN = np.arange(CHAINS)
LEFT = (CHAIN * 5 + 1) % CHAINS
RIGHT = (CHAIN + 67) % CHAINS


def standin_capture(values, unknown, enables=0):
    out = values ^ (values[:, LEFT] & values[:, RIGHT])
    return out, unknown | unknown[:, LEFT] | unknown[:, RIGHT]


class XSourceCapture:
    """Stand-in with chains whose captured value is always unknown."""

    def __init__(self, x_chains, seed=1):
        self.x_chains = sorted(x_chains)
        self.rng = np.random.default_rng(seed)

    def __call__(self, values, unknown, enables=0):
        out, out_unknown = standin_capture(values, unknown)
        out = out.copy()
        out_unknown = out_unknown.copy()
        out[:, self.x_chains] = self.rng.integers(0, 2, (len(values), len(self.x_chains))).astype(bool)
        out_unknown[:, self.x_chains] = True
        return out, out_unknown
