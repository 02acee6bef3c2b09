"""Capture function backed by the logic cloud netlist of the top-level testbench."""

import pathlib
import sys

import numpy as np

CLOUD = pathlib.Path(__file__).resolve().parents[2] / "cloud"
CHAINS = 256


def cloud_module():
    if str(CLOUD) not in sys.path:
        sys.path.insert(0, str(CLOUD))
    import lnl_cloud
    return lnl_cloud


class CloudCapture:
    """Good-machine values from kyupy, X flags from the cones of the netlist.

    X sources are simulated as zero. Their chains are flagged unknown, so the
    value never reaches a compared output. enables is the tp_enable vector of
    the pattern (16 bits, the same for every row). The control points take
    their cells from cones the outputs already have, so the X flags do not
    depend on it.
    """

    def __init__(self):
        self.cloud = cloud_module()
        netlist = self.cloud.Netlist(self.cloud.ensure_built() / "cloud_netlist.json")
        support = netlist.support()
        self.x_source = np.array([any(n[0] == "x" for n in names) for names in support])
        self.inputs = [sorted(int(n[1:]) for n in names if n[0] == "c") for names in support]
        self.x_chains = netlist.x_chains()

    def __call__(self, values, unknown, enables=0):
        out = self.cloud.responses(values.astype(np.uint8), enables=enables).astype(bool)
        out_unknown = np.repeat(self.x_source[None, :], len(values), axis=0)
        if unknown.any():
            for chain in range(CHAINS):
                if self.inputs[chain]:
                    out_unknown[:, chain] |= unknown[:, self.inputs[chain]].any(axis=1)
        return out, out_unknown


def x_chains_of(descriptors, chain_count=CHAINS):
    """Chains that can hold an X after any of the capture descriptors."""
    cloud = cloud_module()
    chains = set()
    for word in descriptors:
        chains |= set(cloud.x_chains_after(cloud.capture_steps(word), chain_count))
    return sorted(chains)


_SHARED = []


def cloud_capture(values, unknown, enables=0):
    if not _SHARED:
        _SHARED.append(CloudCapture())
    return _SHARED[0](values, unknown, enables=enables)


WARM_UP_BENCH = """INPUT(a)
INPUT(b)
OUTPUT(y)
n = NAND(a, b)
m = XOR(a, n)
k = NOR(m, b)
j = XNOR(k, a)
i = AND(j, b)
h = OR(i, a)
g = NOT(h)
y = BUF(g)
"""


def warm_up_kyupy():
    """Compile kyupy's logic simulation before galois is imported.

    Once galois is loaded, numba can no longer compile kyupy's kernels and the
    simulation fails with an AttributeError. Every process that uses both must
    call this before its first galois import.
    """
    from kyupy import bench
    from kyupy.logic_sim import LogicSim

    sim = LogicSim(bench.parse(WARM_UP_BENCH), sims=8, m=2)
    sim.s[0] = 0
    sim.s_to_c()
    sim.c_prop()
    sim.c_to_s()
