"""Register file unit test."""

from dv import sim


def test_regfile():
    binary = sim.build("access_regfile", "tb_regfile", sim.file_list("dv/unit/regfile/files.f"))
    sim.run(binary)
