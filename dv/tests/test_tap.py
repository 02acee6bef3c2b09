"""JTAG TAP tests: the TAP with the register file, and the whole tester build behind its pins."""

from dv import sim


def test_tap():
    binary = sim.build("access_tap", "tb_tap", sim.file_list("dv/unit/tap/files.f"))
    sim.run(binary)


def test_tap_top():
    sources = (sim.file_list("rtl/lnl_tester.f") + sim.file_list("rtl/chk/lnl_chk.f")
               + [str(sim.ROOT / "dv/unit/tap/tb_tap.sv")])
    binary = sim.build("access_tap_top", "tb_tap", sources, defines=("LNL_TB_TOP",))
    sim.run(binary)
