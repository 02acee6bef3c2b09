"""JTAG TAP tests: the TAP with the register file, and the whole tester build behind its pins."""

import json

import pytest

from dv import sim

TRST_TIED = json.loads((sim.ROOT / "dv/tests/cases/tap_trst_tied.json").read_text())


def unit_bench():
    return sim.build("access_tap", "tb_tap", sim.file_list("dv/unit/tap/files.f"))


def test_tap():
    sim.run(unit_bench())


# trst_n tied high from power-up: a core reset with tck running or stopped,
# Test-Logic-Reset by tms alone, IDCODE and register reads, from several random
# power-up states
@pytest.mark.parametrize("tck", ["running", "idle"])
def test_tap_trst_tied_high(tck):
    binary = unit_bench()
    args = ("+trst_tied",) + (("+tck_idle",) if tck == "idle" else ())
    for seed in TRST_TIED["seeds"]:
        sim.run(binary, args=args, seed=seed)


def test_tap_top():
    sources = (sim.file_list("rtl/lnl_tester.f") + sim.file_list("rtl/chk/lnl_chk.f")
               + [str(sim.ROOT / "dv/unit/tap/tb_tap.sv")])
    binary = sim.build("access_tap_top", "tb_tap", sources, defines=("LNL_TB_TOP",))
    sim.run(binary)
