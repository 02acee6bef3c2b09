"""JTAG TAP unit test with the register file behind it."""

from dv import sim


def test_tap():
    binary = sim.build("access_tap", "tb_tap", sim.file_list("dv/unit/tap/files.f"))
    sim.run(binary)
